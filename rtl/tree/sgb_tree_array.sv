// =============================================================================
// sgb_tree_array.sv : tree issue, lanes and node bank access
// =============================================================================

module sgb_tree_array
  import sgb_pkg::*;
  import sgb_tree_pkg::*;
#(
  parameter int unsigned LANES = 16
) (
  input logic clk_i,
  input logic rst_ni,

  input  eval_item_t eval_i,
  input  logic       eval_valid_i,
  output logic       eval_ready_o,

  input logic [1:0] slot_usable_i,

  output thr_prefetch_t                             prefetch_o,
  output leaf_slot_t                                leaf_slot_o,
  output logic          [LANES-1:0][LEAF_IDX_W-1:0] leaf_idx_o,
  output token_t                                    token_o,
  output logic                                      token_slot_o,
  output logic                                      token_valid_o,
  input  logic                                      token_free_i,

  input  node_bank_req_t node_req_i,
  output logic           node_req_ready_o,
  input  logic           leaf_wait_i,
  output node_bank_rsp_t node_rsp_o,
  output logic           ue_event_o,
  output logic           ue_slot_o,
  output pkt_id_t        ue_pkt_id_o,

  output logic                     busy_o,
  output count_inc_t               count_inc_o,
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

  localparam int unsigned TREES_PER_LANE = TREES / LANES;
  localparam int unsigned SLOT_W = $clog2(TREES_PER_LANE);
  localparam int unsigned LEVELS = DEPTH;
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned MAINT_W = SLOT_W + DEPTH - 2;
  localparam int unsigned CODE_W = NODE_PAIR_W + secded_check_w(NODE_PAIR_W);
  localparam int unsigned LEAF_LATENCY = LEVELS + 2;
  localparam int unsigned QUEUE_PTR_W = $clog2(EVAL_QUEUE_DEPTH);
  localparam int unsigned CREDIT_W = $clog2(LEAF_TOKEN_DEPTH + 1);

  localparam logic [SLOT_W-1:0] LAST_SLOT = SLOT_W'(TREES_PER_LANE - 1);

  typedef struct packed {
    logic              valid;
    logic              model_slot;
    logic              vector;
    logic [SLOT_W-1:0] slot;
    logic              last;
    logic              node_ue;
  } stage_t;

  // ===========================================================================
  // Evaluation queue
  // ===========================================================================

  logic                                  head_valid;
  logic                                  head_after_token;
  eval_tag_t                             head_etag;
  logic      [   FEATURES-1:0]           head_missing;
  logic      [   FEATURES-1:0][FP_W-1:0] head_feature;
  logic                                  head_model_slot;
  logic                                  head_ce;
  logic                                  head_ue;
  logic      [QUEUE_PTR_W-1:0]           head_entry;
  logic                                  head_pop;
  logic                                  queue_token_valid;
  token_t                                queue_token;
  logic                                  queue_token_slot;
  logic                                  token_pop;
  logic                                  drop;
  instr_t                                drop_instrument;
  pkt_id_t                               drop_pkt_id;
  logic                                  queue_busy;
  logic                                  queue_inject_done;

  sgb_eval_queue u_queue (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .eval_i            (eval_i),
    .eval_valid_i      (eval_valid_i),
    .eval_ready_o      (eval_ready_o),
    .head_valid_o      (head_valid),
    .head_after_token_o(head_after_token),
    .head_etag_o       (head_etag),
    .head_missing_o    (head_missing),
    .head_feature_o    (head_feature),
    .head_ce_o         (head_ce),
    .head_ue_o         (head_ue),
    .head_entry_o      (head_entry),
    .head_pop_i        (head_pop),
    .token_valid_o     (queue_token_valid),
    .token_o           (queue_token),
    .token_slot_o      (queue_token_slot),
    .token_pop_i       (token_pop),
    .drop_o            (drop),
    .drop_instrument_o (drop_instrument),
    .drop_pkt_id_o     (drop_pkt_id),
    .busy_o            (queue_busy),
    .ecc_inject_i      (ecc_inject_i),
    .inject_done_o     (queue_inject_done)
  );

  assign head_model_slot = head_etag.tag.model_slot;

  // ===========================================================================
  // Issue
  // ===========================================================================

  logic                                                  init_active;
  logic                                                  cur_active_q;
  logic         [    SLOT_W-1:0]                         cur_slot_q;
  logic                                                  cur_vector_q;
  logic                                                  cur_model_slot_q;
  logic                                                  next_vector_q;
  logic                                                  bubble_due;
  logic                                                  bubble_taken;
  logic                                                  want_start;
  logic                                                  launch_token;
  logic                                                  token_room;
  logic         [  CREDIT_W-1:0]                         tokens_out_q;
  logic                                                  may_start;
  logic                                                  start;
  logic                                                  suppress;
  logic                                                  unusable;
  stage_t                                                issue;
  stage_t       [LEAF_LATENCY:0]                         pipe_q;
  token_stage_t [LEAF_LATENCY:0]                         token_pipe_q;
  logic         [           1:0][FEATURES-1:0][FP_W-1:0] vector_feature_q;
  logic         [           1:0][FEATURES-1:0]           vector_missing_q;
  eval_tag_t    [           1:0]                         vector_etag_q;
  logic         [    LEVELS-1:0]                         eval_ue_any;

  // A token rides with the first issue cycle after the evaluations ahead of
  // it, and an evaluation may start beside it, so it costs no issue slot.
  // token_i of the leaf unit has no ready, so a token leaves only while the
  // leaf unit's FIFO has room for it and every token still in the pipe, and
  // the evaluations behind it wait in the queue.
  assign token_room = tokens_out_q < CREDIT_W'(LEAF_TOKEN_DEPTH);
  assign launch_token = queue_token_valid && token_room && !cur_active_q && !init_active;
  assign want_start   = (head_valid || (head_after_token && launch_token))
                        && !cur_active_q && !init_active;
  assign may_start = want_start && !bubble_due;
  assign unusable = head_ue || !slot_usable_i[head_model_slot];
  assign start = may_start && !unusable;
  assign suppress = may_start && unusable;
  assign head_pop = may_start;
  assign token_pop = launch_token;

  always_comb begin
    issue = '0;
    if (start) begin
      issue.valid      = 1'b1;
      issue.model_slot = head_model_slot;
      issue.vector     = next_vector_q;
      issue.slot       = '0;
    end else if (cur_active_q) begin
      issue.valid      = 1'b1;
      issue.model_slot = cur_model_slot_q;
      issue.vector     = cur_vector_q;
      issue.slot       = cur_slot_q;
      issue.last       = (cur_slot_q == LAST_SLOT);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_active_q     <= 1'b0;
      cur_slot_q       <= '0;
      cur_vector_q     <= 1'b0;
      cur_model_slot_q <= 1'b0;
      next_vector_q    <= 1'b0;
      pipe_q           <= '0;
      token_pipe_q     <= '0;
    end else begin
      if (start) begin
        cur_active_q     <= 1'b1;
        cur_slot_q       <= SLOT_W'(1);
        cur_vector_q     <= next_vector_q;
        cur_model_slot_q <= head_model_slot;
        next_vector_q    <= !next_vector_q;
      end else if (cur_active_q) begin
        cur_slot_q <= cur_slot_q + 1'b1;
        if (cur_slot_q == LAST_SLOT) begin
          cur_active_q <= 1'b0;
        end
      end

      pipe_q[0] <= issue;
      for (int j = 0; j < LEAF_LATENCY; j++) begin
        pipe_q[j+1] <= pipe_q[j];
      end
      // Uncorrectable checks of level k join the tree in stage k+2
      for (int k = 0; k < LEVELS; k++) begin
        pipe_q[k+2].node_ue <= pipe_q[k+1].node_ue || eval_ue_any[k];
      end

      token_pipe_q[0] <= '{
        valid: launch_token,
        model_slot: queue_token_slot,
        token: queue_token
      };
      for (int j = 0; j < LEAF_LATENCY; j++) begin
        token_pipe_q[j+1] <= token_pipe_q[j];
      end
    end
  end

  // Tokens launched and not yet freed by the leaf unit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tokens_out_q <= '0;
    end else begin
      tokens_out_q <= tokens_out_q + CREDIT_W'(launch_token) - CREDIT_W'(token_free_i);
    end
  end

  // Two vectors suffice. A vector is reloaded two starts later, and with at
  // least 8 trees per lane every compare of its evaluation is done by then.
  always_ff @(posedge clk_i) begin
    if (start) begin
      vector_feature_q[next_vector_q] <= head_feature;
      vector_missing_q[next_vector_q] <= head_missing;
      vector_etag_q[next_vector_q]    <= head_etag;
    end
  end

  // ===========================================================================
  // Outputs toward leaves and decision
  // ===========================================================================

  thr_prefetch_t prefetch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefetch_q <= '0;
    end else begin
      prefetch_q.valid      <= start;
      prefetch_q.instrument <= head_etag.instrument;
      prefetch_q.pkt_id     <= head_etag.tag.pkt_id;
    end
  end

  assign prefetch_o = prefetch_q;

  always_comb begin
    leaf_slot_o = '0;
    if (pipe_q[LEAF_LATENCY].valid) begin
      leaf_slot_o.valid      = 1'b1;
      leaf_slot_o.last_slot  = pipe_q[LEAF_LATENCY].last;
      leaf_slot_o.slot_idx   = ISSUE_SLOT_W'(pipe_q[LEAF_LATENCY].slot);
      leaf_slot_o.model_slot = pipe_q[LEAF_LATENCY].model_slot;
      leaf_slot_o.node_ue    = pipe_q[LEAF_LATENCY].node_ue;
      leaf_slot_o.etag       = vector_etag_q[pipe_q[LEAF_LATENCY].vector];
    end
  end

  assign token_valid_o = token_pipe_q[LEAF_LATENCY].valid;
  assign token_o       = token_pipe_q[LEAF_LATENCY].token;
  assign token_slot_o  = token_pipe_q[LEAF_LATENCY].model_slot;

  // ===========================================================================
  // Lanes
  // ===========================================================================

  logic    [ LEVELS-1:0]                               read_valid;
  logic    [ LEVELS-1:0]                               read_slot;
  logic    [ LEVELS-1:0][     SLOT_W-1:0]              read_issue;
  logic    [ LEVELS-1:0]                               compare_vector;
  logic    [ LEVELS-1:0]                               check_slot;
  pkt_id_t [ LEVELS-1:0]                               check_pkt_id;
  logic    [  LANES-1:0][NODE_PAIR_W-1:0]              lane_rdata;
  logic    [  LANES-1:0]                               lane_ce;
  logic    [  LANES-1:0]                               lane_ue;
  logic    [  LANES-1:0][     LEVELS-1:0]              eval_ce;
  logic    [  LANES-1:0][     LEVELS-1:0]              eval_ue;
  logic    [  LANES-1:0][     LEVELS-1:0][MAINT_W-1:0] eval_addr;

  logic    [  LANES-1:0]                               maint_lane_req;
  logic                                                maint_we;
  logic                                                maint_init;
  logic                                                maint_writeback;
  logic                                                maint_slot;
  logic    [LEVEL_W-1:0]                               maint_level;
  logic    [MAINT_W-1:0]                               maint_addr;
  logic    [ CODE_W-1:0]                               maint_wdata;
  logic    [  LANES-1:0][     CODE_W-1:0]              maint_flip;
  logic    [  LANES-1:0]                               writeback_load;
  logic    [  LANES-1:0]                               writeback_eval;

  logic                                                eval_fault_ue;
  logic                                                eval_fault_ce;
  logic                                                eval_fault_slot;
  logic    [LEVEL_W-1:0]                               eval_fault_level;
  logic    [ LANE_W-1:0]                               eval_fault_lane;
  logic    [MAINT_W-1:0]                               eval_fault_addr;

  // The check of level k lands while its tree sits in stage k+1
  always_comb begin
    for (int k = 0; k < LEVELS; k++) begin
      read_valid[k]     = pipe_q[k].valid;
      read_slot[k]      = pipe_q[k].model_slot;
      read_issue[k]     = pipe_q[k].slot;
      compare_vector[k] = pipe_q[k+2].vector;
      check_slot[k]     = pipe_q[k+1].model_slot;
      check_pkt_id[k]   = vector_etag_q[pipe_q[k+1].vector].tag.pkt_id;
    end
  end

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    sgb_tree_lane #(
      .TREES_PER_LANE(TREES_PER_LANE)
    ) u_lane (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .read_valid_i     (read_valid),
      .read_slot_i      (read_slot),
      .read_issue_i     (read_issue),
      .compare_vector_i (compare_vector),
      .feature_i        (vector_feature_q),
      .missing_i        (vector_missing_q),
      .maint_req_i      (maint_lane_req[l]),
      .maint_we_i       (maint_we),
      .maint_init_i     (maint_init),
      .maint_writeback_i(maint_writeback),
      .maint_slot_i     (maint_slot),
      .maint_level_i    (maint_level),
      .maint_addr_i     (maint_addr),
      .maint_wdata_i    (maint_wdata),
      .maint_flip_i     (maint_flip[l]),
      .writeback_load_i (writeback_load[l]),
      .writeback_eval_i (writeback_eval[l]),
      .writeback_level_i(eval_fault_level),
      .maint_rdata_o    (lane_rdata[l]),
      .maint_ce_o       (lane_ce[l]),
      .maint_ue_o       (lane_ue[l]),
      .eval_ce_o        (eval_ce[l]),
      .eval_ue_o        (eval_ue[l]),
      .eval_addr_o      (eval_addr[l]),
      .leaf_idx_o       (leaf_idx_o[l])
    );
  end

  always_comb begin
    eval_ue_any = '0;
    for (int l = 0; l < LANES; l++) begin
      eval_ue_any = eval_ue_any | eval_ue[l];
    end
  end

  // ===========================================================================
  // Maintenance port
  // ===========================================================================

  logic               result_slot;
  logic [LEVEL_W-1:0] result_level;
  logic [MAINT_W-1:0] result_addr;
  logic               node_write;
  logic               node_inject_done;
  logic               node_scrub_wrap;

  sgb_tree_maint #(
    .LANES(LANES)
  ) u_maint (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .read_valid_i      (read_valid),
    .read_slot_i       (read_slot),
    .node_req_i        (node_req_i),
    .node_req_ready_o  (node_req_ready_o),
    .node_rsp_o        (node_rsp_o),
    .maint_req_o       (maint_lane_req),
    .maint_we_o        (maint_we),
    .maint_init_o      (maint_init),
    .maint_writeback_o (maint_writeback),
    .maint_slot_o      (maint_slot),
    .maint_level_o     (maint_level),
    .maint_addr_o      (maint_addr),
    .maint_wdata_o     (maint_wdata),
    .maint_flip_o      (maint_flip),
    .writeback_load_o  (writeback_load),
    .writeback_eval_o  (writeback_eval),
    .lane_rdata_i      (lane_rdata),
    .lane_ce_i         (lane_ce),
    .lane_ue_i         (lane_ue),
    .eval_ce_i         (eval_ce),
    .eval_ue_i         (eval_ue),
    .eval_addr_i       (eval_addr),
    .check_slot_i      (check_slot),
    .eval_fault_ue_o   (eval_fault_ue),
    .eval_fault_ce_o   (eval_fault_ce),
    .eval_fault_slot_o (eval_fault_slot),
    .eval_fault_level_o(eval_fault_level),
    .eval_fault_lane_o (eval_fault_lane),
    .eval_fault_addr_o (eval_fault_addr),
    .result_slot_o     (result_slot),
    .result_level_o    (result_level),
    .result_addr_o     (result_addr),
    .node_write_o      (node_write),
    .issue_free_i      (want_start),
    .leaf_wait_i       (leaf_wait_i),
    .bubble_due_o      (bubble_due),
    .bubble_taken_o    (bubble_taken),
    .init_active_o     (init_active),
    .scrub_cfg_i       (scrub_cfg_i),
    .ecc_inject_i      (ecc_inject_i),
    .inject_done_o     (node_inject_done),
    .init_done_o       (init_done_o),
    .scrub_wrap_o      (node_scrub_wrap)
  );

  assign inject_done_o = queue_inject_done || node_inject_done;

  // Registered, so that a unit's port arbitration does not reach the error manager
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_wrap_o <= '0;
    end else begin
      scrub_wrap_o <= ARRAYS'(node_scrub_wrap) << ARR_NODE;
    end
  end

  // ===========================================================================
  // Faults, events and counters
  // ===========================================================================

  sgb_tree_faults #(
    .LANES(LANES)
  ) u_faults (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .drop_i            (drop),
    .drop_instrument_i (drop_instrument),
    .drop_pkt_id_i     (drop_pkt_id),
    .suppress_i        (suppress),
    .bubble_i          (bubble_taken),
    .queue_ce_i        (head_pop && head_ce),
    .queue_ue_i        (head_pop && head_ue),
    .queue_entry_i     (head_entry),
    .queue_pkt_id_i    (head_etag.tag.pkt_id),
    .eval_ce_i         (eval_ce),
    .eval_ue_i         (eval_ue),
    .check_slot_i      (check_slot),
    .check_pkt_id_i    (check_pkt_id),
    .eval_fault_ue_i   (eval_fault_ue),
    .eval_fault_ce_i   (eval_fault_ce),
    .eval_fault_slot_i (eval_fault_slot),
    .eval_fault_level_i(eval_fault_level),
    .eval_fault_lane_i (eval_fault_lane),
    .eval_fault_addr_i (eval_fault_addr),
    .maint_ce_i        (lane_ce),
    .maint_ue_i        (lane_ue),
    .result_slot_i     (result_slot),
    .result_level_i    (result_level),
    .result_addr_i     (result_addr),
    .node_write_i      (node_write),
    .fault_o           (fault_o),
    .ue_event_o        (ue_event_o),
    .ue_slot_o         (ue_slot_o),
    .ue_pkt_id_o       (ue_pkt_id_o),
    .count_inc_o       (count_inc_o),
    .ecc_count_o       (ecc_count_o)
  );

  always_comb begin
    busy_o = queue_busy || cur_active_q;
    for (int j = 0; j <= LEAF_LATENCY; j++) begin
      busy_o = busy_o || pipe_q[j].valid || token_pipe_q[j].valid;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  if (TREES_PER_LANE < 8 || TREES_PER_LANE * LANES != TREES) begin : g_lanes_check
    $error("LANES must divide 128 and leave at least 8 trees per lane");
  end

  `SGB_ASSERT(slots_contiguous,
              pipe_q[0].valid && !pipe_q[0].last |=> pipe_q[0].valid && (pipe_q[0].slot == $past
              (pipe_q[0].slot) + 1'b1))
  `SGB_ASSERT(no_start_while_issuing, start |-> !cur_active_q)

`ifndef SYNTHESIS
  // A vector is rewritten only when no tree still compares against it
  logic [LEAF_LATENCY-1:1] vector_in_use;
  logic                    leaf_mid_evaluation;

  always_comb begin
    for (int j = 1; j < LEAF_LATENCY; j++) begin
      vector_in_use[j] = pipe_q[j].valid && (pipe_q[j].vector == next_vector_q);
    end
  end

  `SGB_ASSERT(vector_free_at_start, start |-> vector_in_use == '0)

  // A token never leaves between the slots of one evaluation
  assign leaf_mid_evaluation = pipe_q[LEAF_LATENCY].valid && !pipe_q[LEAF_LATENCY].last
                               && (pipe_q[LEAF_LATENCY].slot != '0);

  `SGB_ASSERT(token_after_last_slot, token_valid_o |-> !leaf_mid_evaluation)

  // The model store counts a packet's slot in flight until its token leaves
  // here, so the last slot of the evaluation ahead must have left before. Only
  // an evaluation that started beside the token can sit in the leaf stage.
  `SGB_ASSERT(token_after_evaluations,
              token_valid_o && pipe_q[LEAF_LATENCY].valid |-> pipe_q[LEAF_LATENCY].slot == '0)

  // Tokens between launch and the leaf unit, all covered by credit
  logic [CREDIT_W-1:0] tokens_in_pipe;

  always_comb begin
    tokens_in_pipe = '0;
    for (int j = 0; j <= LEAF_LATENCY; j++) begin
      tokens_in_pipe = tokens_in_pipe + CREDIT_W'(token_pipe_q[j].valid);
    end
  end

  `SGB_ASSERT(tokens_in_pipe_counted, tokens_in_pipe <= tokens_out_q)
`endif
  `SGB_ASSERT_KNOWN(leaf_valid_known, leaf_slot_o.valid)
  `SGB_ASSERT_KNOWN(token_valid_known, token_valid_o)
  `SGB_ASSERT(no_issue_during_init, init_active |-> !issue.valid && !launch_token)
  `SGB_ASSERT(token_credit_bound, tokens_out_q <= CREDIT_W'(LEAF_TOKEN_DEPTH))
  `SGB_ASSERT(token_free_owed, token_free_i |-> tokens_out_q != '0)
  `SGB_COVER(token_waits_for_credit,
             queue_token_valid && !token_room && !cur_active_q && !init_active)

endmodule
