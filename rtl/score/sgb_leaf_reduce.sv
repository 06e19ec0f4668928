// =============================================================================
// sgb_leaf_reduce.sv : leaf fetch and ordered FP32 reduction
// =============================================================================

module sgb_leaf_reduce
  import sgb_pkg::*;
#(
  parameter int unsigned LANES = 16
) (
  input logic clk_i,
  input logic rst_ni,

  input  leaf_slot_t                             leaf_slot_i,
  input  logic       [LANES-1:0][LEAF_IDX_W-1:0] leaf_idx_i,
  input  token_t                                 token_i,
  input  logic                                   token_valid_i,
  output logic                                   token_free_o,
  output score_t                                 score_o,

  input  leaf_bank_req_t leaf_req_i,
  output logic           leaf_req_ready_o,
  output leaf_bank_rsp_t leaf_rsp_o,
  output logic           leaf_wait_o,
  output logic           ue_event_o,
  output logic           ue_slot_o,
  output pkt_id_t        ue_pkt_id_o,

  output logic                     busy_o,
  output fault_t                   fault_o,
  output ecc_counts_t              ecc_count_o,
  input  scrub_cfg_t               scrub_cfg_i,
  input  ecc_inject_t              ecc_inject_i,
  output logic                     inject_done_o,
  output logic                     init_done_o,
  output logic        [ARRAYS-1:0] scrub_wrap_o
);

  `include "sgb_assert.svh"

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned SLOTS = TREES / LANES;
  localparam int unsigned SPATIAL = $clog2(LANES);
  localparam int unsigned TEMPORAL = $clog2(SLOTS);
  localparam int unsigned TAG_W = 4;
  localparam int unsigned TOKEN_DEPTH = LEAF_TOKEN_DEPTH;
  localparam int unsigned TOKEN_W = TAG_W + $bits(token_t);

  localparam logic [ISSUE_SLOT_W-1:0] LAST_SLOT = ISSUE_SLOT_W'(SLOTS - 1);

  if ((LANES < 2) || (SLOTS < 2) || ((1 << SPATIAL) != LANES)) begin : g_bad_lanes
    $error("LANES must be a power of two from 2 to 64");
  end

  // ===========================================================================
  // Leaf banks
  // ===========================================================================

  leaf_slot_t                       fetch_slot;
  logic       [LANES-1:0][FP_W-1:0] fetch_leaf;
  logic                             scrub_wrap;

  sgb_leaf_banks #(
    .LANES(LANES)
  ) u_banks (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .leaf_slot_i     (leaf_slot_i),
    .leaf_idx_i      (leaf_idx_i),
    .fetch_slot_o    (fetch_slot),
    .fetch_leaf_o    (fetch_leaf),
    .leaf_req_i      (leaf_req_i),
    .leaf_req_ready_o(leaf_req_ready_o),
    .leaf_rsp_o      (leaf_rsp_o),
    .leaf_wait_o     (leaf_wait_o),
    .ue_event_o      (ue_event_o),
    .ue_slot_o       (ue_slot_o),
    .ue_pkt_id_o     (ue_pkt_id_o),
    .fault_o         (fault_o),
    .ecc_count_o     (ecc_count_o),
    .scrub_cfg_i     (scrub_cfg_i),
    .ecc_inject_i    (ecc_inject_i),
    .inject_done_o   (inject_done_o),
    .init_done_o     (init_done_o),
    .scrub_wrap_o    (scrub_wrap)
  );

  // Registered, so that a unit's port arbitration does not reach the error manager
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_wrap_o <= '0;
    end else begin
      scrub_wrap_o <= ARRAYS'(scrub_wrap) << ARR_LEAF;
    end
  end

  // ===========================================================================
  // Spatial levels
  // ===========================================================================

  // Heap numbering: node n adds nodes 2n and 2n+1, and lane l is leaf node
  // LANES+l, so every sum keeps tree-index order.
  logic      [2*LANES-1:1] node_valid;
  fp32_t     [2*LANES-1:1] node_value;
  fp_flags_t [2*LANES-1:1] node_flags;

  for (genvar l = 0; l < LANES; l++) begin : g_leaf
    assign node_valid[LANES+l] = fetch_slot.valid;
    assign node_value[LANES+l] = fetch_leaf[l];
    assign node_flags[LANES+l] = '0;
  end

  for (genvar n = 1; n < LANES; n++) begin : g_node
    sgb_reduce_add u_add (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (node_valid[2*n] && node_valid[2*n+1]),
      .a_i      (node_value[2*n]),
      .b_i      (node_value[2*n+1]),
      .flags_a_i(node_flags[2*n]),
      .flags_b_i(node_flags[2*n+1]),
      .valid_o  (node_valid[n]),
      .sum_o    (node_value[n]),
      .flags_o  (node_flags[n])
    );
  end

  leaf_slot_t [2*SPATIAL:0] spatial_meta;

  assign spatial_meta[0] = fetch_slot;

  for (genvar d = 1; d <= 2 * SPATIAL; d++) begin : g_spatial_meta
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        spatial_meta[d] <= '0;
      end else begin
        spatial_meta[d] <= spatial_meta[d-1];
      end
    end
  end

  // ===========================================================================
  // Temporal levels
  // ===========================================================================

  // One adder per level, reused over the issue slots. The even element waits
  // in a hold register until its odd partner arrives.
  logic       [TEMPORAL:0] level_valid;
  fp32_t      [TEMPORAL:0] level_value;
  fp_flags_t  [TEMPORAL:0] level_flags;
  leaf_slot_t [TEMPORAL:0] level_meta;

  assign level_valid[0] = node_valid[1];
  assign level_value[0] = node_value[1];
  assign level_flags[0] = node_flags[1];
  assign level_meta[0]  = spatial_meta[2*SPATIAL];

  for (genvar k = 0; k < TEMPORAL; k++) begin : g_temporal
    logic       hold_valid_q;
    fp32_t      hold_value_q;
    fp_flags_t  hold_flags_q;
    logic       hold_ue_q;
    logic       odd;
    logic       pair_go;
    leaf_slot_t pair_meta;
    leaf_slot_t meta_q1;
    leaf_slot_t meta_q2;

    assign odd     = level_meta[k].slot_idx[k];
    assign pair_go = level_valid[k] && odd;

    always_comb begin
      pair_meta         = level_meta[k];
      pair_meta.valid   = pair_go;
      pair_meta.node_ue = level_meta[k].node_ue || hold_ue_q;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        hold_valid_q <= 1'b0;
        hold_ue_q    <= 1'b0;
        meta_q1      <= '0;
        meta_q2      <= '0;
      end else begin
        if (level_valid[k] && !odd) begin
          hold_valid_q <= 1'b1;
          hold_ue_q    <= level_meta[k].node_ue;
        end else if (pair_go) begin
          hold_valid_q <= 1'b0;
        end
        meta_q1 <= pair_meta;
        meta_q2 <= meta_q1;
      end
    end

    always_ff @(posedge clk_i) begin
      if (level_valid[k] && !odd) begin
        hold_value_q <= level_value[k];
        hold_flags_q <= level_flags[k];
      end
    end

    sgb_reduce_add u_add (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (pair_go),
      .a_i      (hold_value_q),
      .b_i      (level_value[k]),
      .flags_a_i(hold_flags_q),
      .flags_b_i(level_flags[k]),
      .valid_o  (level_valid[k+1]),
      .sum_o    (level_value[k+1]),
      .flags_o  (level_flags[k+1])
    );

    assign level_meta[k+1] = meta_q2;

    `SGB_ASSERT(odd_has_partner, pair_go |-> hold_valid_q)
    `SGB_ASSERT(even_finds_room, level_valid[k] && !odd |-> !hold_valid_q)
    `SGB_ASSERT(meta_aligned, level_valid[k+1] == meta_q2.valid)
  end

  logic score_valid;

  assign score_valid = level_valid[TEMPORAL];

  // ===========================================================================
  // Token ordering
  // ===========================================================================

  // A token follows every evaluation whose last slot arrived before it. It is
  // tagged with that count and leaves once as many scores have left.
  logic [                TAG_W-1:0] evals_in_q;
  logic [                TAG_W-1:0] scores_out_q;
  logic                             open_eval_q;

  logic [              TOKEN_W-1:0] token_head;
  logic                             token_head_valid;
  logic                             token_in_ready;
  logic                             token_due;
  logic                             token_go;
  logic [$clog2(TOKEN_DEPTH+1)-1:0] token_count;

  sgb_fifo #(
    .WIDTH(TOKEN_W),
    .DEPTH(TOKEN_DEPTH)
  ) u_token_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_i       ({evals_in_q, token_i}),
    .in_valid_i (token_valid_i),
    .in_ready_o (token_in_ready),
    .out_o      (token_head),
    .out_valid_o(token_head_valid),
    .out_ready_i(token_go),
    .count_o    (token_count)
  );

  assign token_due = token_head_valid && (token_head[TOKEN_W-1-:TAG_W] == scores_out_q);
  assign token_go  = token_due && !score_valid;

  // Credit back to the tree array, which launches a token only into free room
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      token_free_o <= 1'b0;
    end else begin
      token_free_o <= token_go;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evals_in_q   <= '0;
      scores_out_q <= '0;
      open_eval_q  <= 1'b0;
    end else begin
      if (leaf_slot_i.valid) begin
        open_eval_q <= !leaf_slot_i.last_slot;
        if (leaf_slot_i.last_slot) begin
          evals_in_q <= evals_in_q + 1'b1;
        end
      end
      if (score_valid) begin
        scores_out_q <= scores_out_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Score
  // ===========================================================================

  always_comb begin
    score_o = '0;
    if (score_valid) begin
      score_o.valid = 1'b1;
      score_o.etag  = level_meta[TEMPORAL].etag;
      score_o.score = level_value[TEMPORAL];
      score_o.flags = level_flags[TEMPORAL];
      score_o.ue    = level_meta[TEMPORAL].node_ue;
    end else if (token_go) begin
      score_o.valid    = 1'b1;
      score_o.is_token = 1'b1;
      score_o.token    = token_head[$bits(token_t)-1:0];
    end
  end

  assign busy_o = leaf_slot_i.valid || open_eval_q || (evals_in_q != scores_out_q)
                  || (token_count != '0);

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SGB_ASSERT(token_room, token_valid_i |-> token_in_ready)
  `SGB_ASSERT(token_not_overtaken, score_valid |-> !token_due)
  `SGB_ASSERT(last_slot_matches,
              leaf_slot_i.valid |-> leaf_slot_i.last_slot == (leaf_slot_i.slot_idx == LAST_SLOT))
  `SGB_ASSERT(spatial_aligned, node_valid[1] == spatial_meta[2*SPATIAL].valid)
  `SGB_ASSERT(score_on_last_slot, score_valid |-> level_meta[TEMPORAL].last_slot)
  `SGB_ASSERT(in_flight_bounded, TAG_W'(evals_in_q - scores_out_q) < TAG_W'(1 << (TAG_W - 1)))
  `SGB_ASSERT_KNOWN(token_valid_known, token_valid_i)
  `SGB_ASSERT_KNOWN(score_valid_known, score_o.valid)

`ifndef SYNTHESIS
  // Issue slot that the next leaf fetch must carry
  logic [ISSUE_SLOT_W-1:0] expected_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected_slot_q <= '0;
    end else if (leaf_slot_i.valid) begin
      expected_slot_q <= leaf_slot_i.last_slot ? '0 : expected_slot_q + 1'b1;
    end
  end

  `SGB_ASSERT(slots_in_order, leaf_slot_i.valid |-> leaf_slot_i.slot_idx == expected_slot_q)
`endif

endmodule
