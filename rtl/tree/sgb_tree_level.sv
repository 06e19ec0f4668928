// =============================================================================
// sgb_tree_level.sv : node banks and compare of one level
// =============================================================================

module sgb_tree_level
  import sgb_pkg::*;
#(
  parameter  int unsigned TREES_PER_LANE = 8,
  parameter  int unsigned LEVEL          = 0,
  localparam int unsigned SLOT_W         = $clog2(TREES_PER_LANE),
  localparam int unsigned MAINT_W        = SLOT_W + DEPTH - 2,
  localparam int unsigned CODE_W         = NODE_PAIR_W + secded_check_w(NODE_PAIR_W)
) (
  input logic clk_i,
  input logic rst_ni,

  // Evaluation read
  input logic               read_valid_i,
  input logic               read_slot_i,
  input logic [MAINT_W-1:0] read_addr_i,

  // Compare
  input  logic                                     compare_vector_i,
  input  logic [      1:0][FEATURES-1:0][FP_W-1:0] feature_i,
  input  logic [      1:0][FEATURES-1:0]           missing_i,
  input  logic [DEPTH-1:0]                         position_i,
  output logic [DEPTH-1:0]                         next_position_o,

  // Host, scrub, write-back and initialization port
  input  logic                           maint_req_i,
  input  logic                           maint_we_i,
  input  logic                           maint_init_i,
  input  logic                           maint_writeback_i,
  input  logic                           maint_slot_i,
  input  logic [LEVEL_W-1:0]             maint_level_i,
  input  logic [MAINT_W-1:0]             maint_addr_i,
  input  logic [ CODE_W-1:0]             maint_wdata_i,
  input  logic [ CODE_W-1:0]             maint_flip_i,
  input  logic [ CODE_W-1:0]             writeback_code_i,
  output logic [        1:0][CODE_W-1:0] bank_rdata_o,

  // Evaluation read check, in the cycle after the read
  output logic                   eval_ce_o,
  output logic                   eval_ue_o,
  output logic [    MAINT_W-1:0] eval_addr_o,
  output logic [NODE_PAIR_W-1:0] eval_corrected_o
);

  `include "sgb_assert.svh"

  function automatic int unsigned level_depth(int unsigned level);
    return (level == 0) ? TREES_PER_LANE : (TREES_PER_LANE << (level - 1));
  endfunction

  localparam int unsigned BANK_DEPTH = level_depth(LEVEL);
  localparam int unsigned BANK_AW = $clog2(BANK_DEPTH);

  // ===========================================================================
  // Node banks
  // ===========================================================================

  for (genvar m = 0; m < 2; m++) begin : g_slot
    // Every initialization address reaches the deepest level, so an armed
    // flip during initialization lands in its slot 0 bank
    localparam bit INIT_FLIP = (m == 0) && (LEVEL == DEPTH - 1);

    logic               eval_hit;
    logic               maint_hit;
    logic               req;
    logic               we;
    logic [BANK_AW-1:0] addr;
    logic [ CODE_W-1:0] wdata;

    assign eval_hit = read_valid_i && (read_slot_i == 1'(m));
    assign maint_hit = maint_req_i
                       && (maint_init_i
                           ? (32'(maint_addr_i) < BANK_DEPTH)
                           : ((maint_slot_i == 1'(m)) && (32'(maint_level_i) == LEVEL)));
    assign req = eval_hit || maint_hit;
    assign we = maint_hit && (maint_we_i || maint_init_i);
    assign addr = maint_hit ? BANK_AW'(maint_addr_i) : BANK_AW'(read_addr_i);
    assign wdata = maint_init_i ? (INIT_FLIP ? maint_flip_i : '0)
                                : (maint_writeback_i ? (writeback_code_i ^ maint_flip_i)
                                                     : maint_wdata_i);

    sgb_ram_1rw #(
      .WIDTH(CODE_W),
      .DEPTH(BANK_DEPTH)
    ) u_bank (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (req),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
      .rdata_o(bank_rdata_o[m])
    );

    `SGB_ASSERT(one_user_per_cycle, !(eval_hit && maint_hit))
  end

  // ===========================================================================
  // Read and correct
  // ===========================================================================

  logic                   read_valid_q;
  logic                   read_slot_q;
  logic [    MAINT_W-1:0] read_addr_q;
  logic [NODE_PAIR_W-1:0] corrected;
  logic                   ce;
  logic                   ue;
  logic [NODE_PAIR_W-1:0] pair_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= read_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    read_slot_q <= read_slot_i;
    read_addr_q <= read_addr_i;
  end

  sgb_secded_dec #(
    .DATA_W(NODE_PAIR_W)
  ) u_dec (
    .code_i(bank_rdata_o[read_slot_q]),
    .data_o(corrected),
    .ce_o  (ce),
    .ue_o  (ue)
  );

  always_ff @(posedge clk_i) begin
    pair_q <= corrected;
  end

  assign eval_corrected_o = corrected;
  assign eval_ce_o        = read_valid_q && ce;
  assign eval_ue_o        = read_valid_q && ue;
  assign eval_addr_o      = read_addr_q;

  // ===========================================================================
  // Select and compare
  // ===========================================================================

  node_t node;
  logic  half;
  fp32_t value;
  logic  value_missing;
  logic  value_nan;
  logic  below;
  logic  go_right;

  // The root pair holds one node, and an inner level takes the half that the
  // path so far points at
  if (LEVEL == 0) begin : g_root
    logic unused_position;

    assign unused_position = ^position_i;
    assign half            = 1'b0;
    assign next_position_o = DEPTH'(go_right);
  end else begin : g_inner
    logic [LEVEL-1:0] position_q;
    logic             unused_position;

    // The level above decides the path one cycle ahead of this compare. Its
    // result is registered here, so position_i does not reach next_position_o
    // in the same cycle.
    always_ff @(posedge clk_i) begin
      position_q <= position_i[LEVEL-1:0];
    end

    assign unused_position = ^position_i[DEPTH-1:LEVEL];
    assign half            = position_q[0];
    assign next_position_o = DEPTH'({position_q, go_right});
  end

  assign node          = half ? node_t'(pair_q[NODE_PAIR_W-1:NODE_W]) : node_t'(pair_q[NODE_W-1:0]);
  assign value         = feature_i[compare_vector_i][node.feature];
  assign value_missing = missing_i[compare_vector_i][node.feature];
  assign value_nan     = (value[30:23] == 8'hFF) && (value[22:0] != '0);

  sgb_fp_lt_total u_lt (
    .a_i (value),
    .b_i (node.threshold),
    .lt_o(below)
  );

  assign go_right = (value_missing || value_nan) ? node.default_right : !below;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  if (LEVEL >= DEPTH) begin : g_level_check
    $error("LEVEL must be below DEPTH");
  end

  `SGB_ASSERT(read_addr_in_bank, read_valid_i |-> 32'(read_addr_i) < BANK_DEPTH)
  `SGB_ASSERT_KNOWN(read_valid_known, read_valid_i)
  `SGB_ASSERT_KNOWN(read_slot_known, read_valid_i ? read_slot_i : 1'b0)

endmodule
