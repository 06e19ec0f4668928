// =============================================================================
// sgb_tree_lane.sv : six node levels of one lane
// =============================================================================

module sgb_tree_lane
  import sgb_pkg::*;
#(
  parameter  int unsigned TREES_PER_LANE = 8,
  localparam int unsigned SLOT_W         = $clog2(TREES_PER_LANE),
  localparam int unsigned MAINT_W        = SLOT_W + DEPTH - 2,
  localparam int unsigned CODE_W         = NODE_PAIR_W + secded_check_w(NODE_PAIR_W)
) (
  input logic clk_i,
  input logic rst_ni,

  // Evaluation reads, per level
  input logic [DEPTH-1:0]             read_valid_i,
  input logic [DEPTH-1:0]             read_slot_i,
  input logic [DEPTH-1:0][SLOT_W-1:0] read_issue_i,

  // Compares, per level
  input logic [DEPTH-1:0]                         compare_vector_i,
  input logic [      1:0][FEATURES-1:0][FP_W-1:0] feature_i,
  input logic [      1:0][FEATURES-1:0]           missing_i,

  // Host, scrub, write-back and initialization port
  input  logic                   maint_req_i,
  input  logic                   maint_we_i,
  input  logic                   maint_init_i,
  input  logic                   maint_writeback_i,
  input  logic                   maint_slot_i,
  input  logic [    LEVEL_W-1:0] maint_level_i,
  input  logic [    MAINT_W-1:0] maint_addr_i,
  input  logic [     CODE_W-1:0] maint_wdata_i,
  input  logic [     CODE_W-1:0] maint_flip_i,
  input  logic                   writeback_load_i,
  input  logic                   writeback_eval_i,
  input  logic [    LEVEL_W-1:0] writeback_level_i,
  output logic [NODE_PAIR_W-1:0] maint_rdata_o,
  output logic                   maint_ce_o,
  output logic                   maint_ue_o,

  // Evaluation read checks, in the cycle after each read
  output logic [DEPTH-1:0]              eval_ce_o,
  output logic [DEPTH-1:0]              eval_ue_o,
  output logic [DEPTH-1:0][MAINT_W-1:0] eval_addr_o,

  output logic [LEAF_IDX_W-1:0] leaf_idx_o
);

  `include "sgb_assert.svh"

  localparam int unsigned LEVELS = DEPTH;

  // ===========================================================================
  // Levels
  // ===========================================================================

  logic [     LEVELS-1:0][    MAINT_W-1:0]             eval_addr;
  logic [     LEVELS-1:0][            1:0][CODE_W-1:0] bank_rdata;
  logic [     LEVELS-1:0][NODE_PAIR_W-1:0]             eval_corrected;
  logic [     LEVELS-1:0][     LEVELS-1:0]             next_position;
  logic [ LEAF_IDX_W-1:0]                              leaf_q;
  logic [     CODE_W-1:0]                              writeback_code;
  logic [NODE_PAIR_W-1:0]                              writeback_data_q;

  sgb_secded_enc #(
    .DATA_W(NODE_PAIR_W)
  ) u_writeback_enc (
    .data_i(writeback_data_q),
    .code_o(writeback_code)
  );

  for (genvar k = 0; k < LEVELS; k++) begin : g_level
    logic [LEVELS-1:0] position;

    if (k == 0) begin : g_root
      assign position = '0;
    end else begin : g_inner
      assign position = next_position[k-1];
    end

    sgb_tree_level #(
      .TREES_PER_LANE(TREES_PER_LANE),
      .LEVEL         (k)
    ) u_level (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .read_valid_i     (read_valid_i[k]),
      .read_slot_i      (read_slot_i[k]),
      .read_addr_i      (eval_addr[k]),
      .compare_vector_i (compare_vector_i[k]),
      .feature_i        (feature_i),
      .missing_i        (missing_i),
      .position_i       (position),
      .next_position_o  (next_position[k]),
      .maint_req_i      (maint_req_i),
      .maint_we_i       (maint_we_i),
      .maint_init_i     (maint_init_i),
      .maint_writeback_i(maint_writeback_i),
      .maint_slot_i     (maint_slot_i),
      .maint_level_i    (maint_level_i),
      .maint_addr_i     (maint_addr_i),
      .maint_wdata_i    (maint_wdata_i),
      .maint_flip_i     (maint_flip_i),
      .writeback_code_i (writeback_code),
      .bank_rdata_o     (bank_rdata[k]),
      .eval_ce_o        (eval_ce_o[k]),
      .eval_ue_o        (eval_ue_o[k]),
      .eval_addr_o      (eval_addr_o[k]),
      .eval_corrected_o (eval_corrected[k])
    );
  end

  // The last compare gives the leaf index
  always_ff @(posedge clk_i) begin
    leaf_q <= next_position[LEVELS-1];
  end

  // Read addresses. The pair of level k+2 is the pair of the level k+1 node
  // that the level k compare picks in this same cycle.
  assign eval_addr[0] = MAINT_W'(read_issue_i[0]);
  assign eval_addr[1] = MAINT_W'(read_issue_i[1]);

  for (genvar k = 2; k < LEVELS; k++) begin : g_addr
    assign eval_addr[k] = MAINT_W'({read_issue_i[k], next_position[k-2][k-2:0]});
  end

  assign leaf_idx_o = leaf_q;

  // ===========================================================================
  // Maintenance reads
  // ===========================================================================

  logic                   maint_read_q;
  logic                   maint_slot_q;
  logic [    LEVEL_W-1:0] maint_level_q;
  logic [NODE_PAIR_W-1:0] maint_corrected;
  logic                   maint_ce;
  logic                   maint_ue;
  logic [NODE_PAIR_W-1:0] maint_rdata_q;
  logic                   maint_ce_q;
  logic                   maint_ue_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      maint_read_q <= 1'b0;
      maint_ce_q   <= 1'b0;
      maint_ue_q   <= 1'b0;
    end else begin
      maint_read_q <= maint_req_i && !maint_we_i && !maint_init_i && !maint_writeback_i;
      maint_ce_q   <= maint_read_q && maint_ce;
      maint_ue_q   <= maint_read_q && maint_ue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (maint_req_i) begin
      maint_slot_q  <= maint_slot_i;
      maint_level_q <= maint_level_i;
    end
    if (maint_read_q) begin
      maint_rdata_q <= maint_corrected;
    end
    if (writeback_load_i) begin
      writeback_data_q <= maint_rdata_q;
    end else if (writeback_eval_i) begin
      writeback_data_q <= eval_corrected[writeback_level_i];
    end
  end

  sgb_secded_dec #(
    .DATA_W(NODE_PAIR_W)
  ) u_maint_dec (
    .code_i(bank_rdata[maint_level_q][maint_slot_q]),
    .data_o(maint_corrected),
    .ce_o  (maint_ce),
    .ue_o  (maint_ue)
  );

  assign maint_rdata_o = maint_rdata_q;
  assign maint_ce_o    = maint_ce_q;
  assign maint_ue_o    = maint_ue_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SGB_ASSERT(maint_level_in_range,
              maint_req_i && !maint_init_i |-> maint_level_i < LEVEL_W'(LEVELS))
  `SGB_ASSERT(one_writeback_source, !(writeback_load_i && writeback_eval_i))
  `SGB_ASSERT(writeback_level_in_range, writeback_eval_i |-> writeback_level_i < LEVEL_W'(LEVELS))
  `SGB_ASSERT_KNOWN(read_valid_known, read_valid_i)
  `SGB_ASSERT_KNOWN(maint_req_known, maint_req_i)

endmodule
