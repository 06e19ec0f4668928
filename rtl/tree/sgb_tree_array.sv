// =============================================================================
// sgb_tree_array.sv : tree issue, lanes and node bank access
// =============================================================================

module sgb_tree_array
  import sgb_pkg::*;
#(
  parameter int unsigned LANES = 16
) (
  input logic clk_i,
  input logic rst_ni,

  input  eval_item_t eval_i,
  input  logic       eval_valid_i,
  output logic       eval_ready_o,

  input model_state_t model_state_i,

  output thr_prefetch_t                             prefetch_o,
  output leaf_slot_t                                leaf_slot_o,
  output logic          [LANES-1:0][LEAF_IDX_W-1:0] leaf_idx_o,
  output token_t                                    token_o,
  output logic                                      token_valid_o,

  input  node_bank_req_t       node_req_i,
  output logic                 node_req_ready_o,
  output node_bank_rsp_t       node_rsp_o,
  output logic           [1:0] slot_inflight_o,
  output logic                 ue_event_o,
  output logic                 ue_slot_o,

  output logic                     busy_o,
  output count_inc_t               count_inc_o,
  output fault_t                   fault_o,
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
  localparam int unsigned SCRUB_WORDS = 2 * 32 * TREES_PER_LANE;
  localparam int unsigned SCRUB_W = $clog2(SCRUB_WORDS);
  localparam int unsigned INIT_WORDS = 16 * TREES_PER_LANE;
  localparam int unsigned STARVE_CYCLES = 4096;
  localparam int unsigned INFLIGHT_W = 4;

  localparam logic [SLOT_W-1:0] LAST_SLOT = SLOT_W'(TREES_PER_LANE - 1);

  typedef struct packed {
    logic              valid;
    logic              model_slot;
    logic              vector;
    logic [SLOT_W-1:0] slot;
    logic              last;
    logic              node_ue;
  } stage_t;

  typedef struct packed {
    logic   valid;
    token_t token;
  } token_stage_t;

  function automatic int unsigned level_depth(int unsigned level);
    return (level == 0) ? TREES_PER_LANE : (TREES_PER_LANE << (level - 1));
  endfunction

  // ===========================================================================
  // Evaluation queue
  // ===========================================================================

  logic                               head_valid;
  logic                               head_after_token;
  eval_tag_t                          head_etag;
  logic      [FEATURES-1:0]           head_missing;
  logic      [FEATURES-1:0][FP_W-1:0] head_feature;
  logic                               head_model_slot;
  logic                               head_ce;
  logic                               head_ue;
  logic                               head_pop;
  logic                               queue_token_valid;
  token_t                             queue_token;
  logic                               token_pop;
  logic                               accept;
  logic                               accept_slot;
  logic                               drop;
  instr_t                             drop_instrument;
  pkt_id_t                            drop_pkt_id;
  logic                               queue_busy;
  logic                               queue_inject_done;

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
    .head_model_slot_o (head_model_slot),
    .head_ce_o         (head_ce),
    .head_ue_o         (head_ue),
    .head_pop_i        (head_pop),
    .token_valid_o     (queue_token_valid),
    .token_o           (queue_token),
    .token_pop_i       (token_pop),
    .accept_o          (accept),
    .accept_slot_o     (accept_slot),
    .drop_o            (drop),
    .drop_instrument_o (drop_instrument),
    .drop_pkt_id_o     (drop_pkt_id),
    .busy_o            (queue_busy),
    .ecc_inject_i      (ecc_inject_i),
    .inject_done_o     (queue_inject_done)
  );

  // ===========================================================================
  // Issue
  // ===========================================================================

  logic                                                  init_active_q;
  logic                                                  cur_active_q;
  logic         [    SLOT_W-1:0]                         cur_slot_q;
  logic                                                  cur_vector_q;
  logic                                                  cur_model_slot_q;
  logic                                                  next_vector_q;
  logic                                                  bubble_due_q;
  logic                                                  launch_token;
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
  assign launch_token = queue_token_valid && !cur_active_q && !init_active_q;
  assign may_start    = (head_valid || (head_after_token && launch_token))
                        && !cur_active_q && !init_active_q && !bubble_due_q;
  assign unusable = head_ue || !model_state_i.usable[head_model_slot];
  assign start = may_start && !unusable;
  assign suppress = may_start && unusable;
  assign head_pop = may_start;
  assign token_pop = launch_token;

  // Bank use is tracked per cycle, so the active slot number is not needed here
  logic unused_active_slot;
  assign unused_active_slot = model_state_i.active_slot;

  always_comb begin
    issue = '0;
    if (start) begin
      issue.valid      = 1'b1;
      issue.model_slot = head_model_slot;
      issue.vector     = next_vector_q;
      issue.slot       = '0;
      issue.last       = (TREES_PER_LANE == 1);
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
        cur_active_q     <= (TREES_PER_LANE > 1);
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
      // The check of level k lands while its tree sits in stage k+1
      for (int k = 0; k < LEVELS; k++) begin
        pipe_q[k+2].node_ue <= pipe_q[k+1].node_ue || eval_ue_any[k];
      end

      token_pipe_q[0] <= '{valid: launch_token, token: queue_token};
      for (int j = 0; j < LEAF_LATENCY; j++) begin
        token_pipe_q[j+1] <= token_pipe_q[j];
      end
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

  // ===========================================================================
  // Maintenance arbitration
  // ===========================================================================

  // One access per cycle goes to the maintenance port of every lane:
  // initialization, then scrub write-back, then host, then scrub read. A bank
  // is free when no tree reads its level of the same slot in this cycle.
  function automatic logic bank_busy(stage_t [LEAF_LATENCY:0] pipe, logic slot, logic [2:0] level);
    logic busy;
    busy = 1'b0;
    for (int k = 0; k < LEVELS; k++) begin
      if ((32'(level) == k) && pipe[k].valid && (pipe[k].model_slot == slot)) begin
        busy = 1'b1;
      end
    end
    return busy;
  endfunction

  logic [$clog2(INIT_WORDS)-1:0]             init_addr_q;
  logic                                      init_done_q;

  logic                                      writeback_pending_q;
  logic [             LANES-1:0]             writeback_mask_q;
  logic                                      writeback_slot_q;
  logic [                   2:0]             writeback_level_q;
  logic [           MAINT_W-1:0]             writeback_addr_q;

  logic                                      host_grant;
  logic                                      host_write;
  logic                                      writeback_grant;
  logic                                      scrub_req;
  logic                                      scrub_idle;
  logic [           SCRUB_W-1:0]             scrub_index;
  logic                                      scrub_wrap;
  logic                                      scrub_slot;
  logic [                   2:0]             scrub_level;
  logic [           MAINT_W-1:0]             scrub_addr;
  logic [                   1:0]             scrub_read_q;
  logic                                      scrub_slot_q         [2];
  logic [                   2:0]             scrub_level_q        [2];
  logic [           MAINT_W-1:0]             scrub_addr_q         [2];
  logic [             LANES-1:0]             scrub_cancel_q;
  logic [                   1:0]             host_read_q;
  logic [            LANE_W-1:0]             host_lane_q          [2];
  logic                                      host_slot_q          [2];
  logic [                   2:0]             host_level_q         [2];
  logic [           MAINT_W-1:0]             host_addr_q          [2];

  logic [             LANES-1:0]             maint_lane_req;
  logic                                      maint_we;
  logic                                      maint_init;
  logic                                      maint_writeback;
  logic                                      maint_slot;
  logic [                   2:0]             maint_level;
  logic [           MAINT_W-1:0]             maint_addr;
  logic [            CODE_W-1:0]             host_code;
  logic [            CODE_W-1:0]             host_code_injected;
  logic                                      node_inject_done;
  logic [             LANES-1:0]             host_write_lanes;
  logic                                      eval_fault_ue;
  logic                                      eval_fault_ce;
  logic [                   2:0]             eval_fault_level;
  logic [            LANE_W-1:0]             eval_fault_lane;
  logic [           MAINT_W-1:0]             eval_fault_addr;
  logic                                      eval_fault_slot;
  logic [             LANES-1:0]             writeback_load;
  logic [             LANES-1:0]             host_ce_lanes;
  logic [            CODE_W-1:0]             inject_flip;
  logic [             LANES-1:0]             writeback_first;
  logic [             LANES-1:0][CODE_W-1:0] writeback_flip;
  logic [             LANES-1:0]             eval_writeback_lanes;
  logic                                      eval_writeback;
  logic                                      eval_ce_repeat;
  logic                                      last_ce_valid_q;
  logic [                  15:0]             last_ce_index_q;

  assign writeback_grant = !init_active_q && writeback_pending_q && !bank_busy(
    pipe_q, writeback_slot_q, writeback_level_q
  );
  assign host_grant = !init_active_q && !writeback_grant && node_req_i.valid && !bank_busy(
    pipe_q, node_req_i.slot, node_req_i.level
  );
  assign host_write = host_grant && node_req_i.write;

  // Scrub word index: slot, then level, then pair word
  always_comb begin
    logic [SCRUB_W-2:0] word;
    logic [        4:0] group;
    word        = scrub_index[SCRUB_W-2:0];
    group       = 5'(word >> SLOT_W);
    scrub_slot  = scrub_index[SCRUB_W-1];
    scrub_level = 3'd0;
    scrub_addr  = MAINT_W'(word);
    for (int b = 0; b < 5; b++) begin
      if (group[b]) begin
        scrub_level = 3'(b + 1);
        scrub_addr  = MAINT_W'(word) & ~(MAINT_W'(TREES_PER_LANE) << b);
      end
    end
  end

  assign scrub_idle = !init_active_q && !writeback_pending_q && !host_grant
                      && (scrub_read_q == '0) && (host_read_q == '0) && !bank_busy(
    pipe_q, scrub_slot, scrub_level
  );

  sgb_scrub_walker #(
    .DEPTH(SCRUB_WORDS)
  ) u_scrub (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .cfg_i (scrub_cfg_i),
    .idle_i(scrub_idle),
    .req_o (scrub_req),
    .addr_o(scrub_index),
    .wrap_o(scrub_wrap)
  );

  always_comb begin
    maint_lane_req  = '0;
    maint_we        = 1'b0;
    maint_init      = 1'b0;
    maint_writeback = 1'b0;
    maint_slot      = 1'b0;
    maint_level     = 3'd0;
    maint_addr      = '0;
    if (init_active_q) begin
      maint_lane_req = '1;
      maint_init     = 1'b1;
      maint_addr     = MAINT_W'(init_addr_q);
    end else if (writeback_grant) begin
      maint_lane_req  = writeback_mask_q;
      maint_we        = 1'b1;
      maint_writeback = 1'b1;
      maint_slot      = writeback_slot_q;
      maint_level     = writeback_level_q;
      maint_addr      = writeback_addr_q;
    end else if (host_grant) begin
      maint_lane_req = LANES'(1) << node_req_i.lane[LANE_W-1:0];
      maint_we       = node_req_i.write;
      maint_slot     = node_req_i.slot;
      maint_level    = node_req_i.level;
      maint_addr     = MAINT_W'(node_req_i.addr);
    end else if (scrub_req) begin
      maint_lane_req = '1;
      maint_slot     = scrub_slot;
      maint_level    = scrub_level;
      maint_addr     = scrub_addr;
    end
  end

  assign node_req_ready_o = host_grant;
  assign host_write_lanes = host_write ? (LANES'(1) << node_req_i.lane[LANE_W-1:0]) : '0;

  sgb_secded_enc #(
    .DATA_W(NODE_PAIR_W)
  ) u_host_enc (
    .data_i(node_req_i.wdata),
    .code_o(host_code)
  );

  sgb_ecc_inject #(
    .CODE_W(CODE_W),
    .ARRAY (ARR_NODE)
  ) u_inject (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .inject_i(ecc_inject_i),
    .write_i (host_write || writeback_grant),
    .code_i  (host_code),
    .code_o  (host_code_injected),
    .done_o  (node_inject_done)
  );

  // An armed flip also lands on a write-back, in its lowest lane only
  assign inject_flip     = host_code_injected ^ host_code;
  assign writeback_first = writeback_mask_q & ~(writeback_mask_q - LANES'(1));

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      writeback_flip[l] = writeback_first[l] ? inject_flip : '0;
    end
  end

  assign inject_done_o = queue_inject_done || node_inject_done;

  // ===========================================================================
  // Lanes
  // ===========================================================================

  logic [LEVELS-1:0]                               read_valid;
  logic [LEVELS-1:0]                               read_slot;
  logic [LEVELS-1:0][     SLOT_W-1:0]              read_issue;
  logic [LEVELS-1:0]                               compare_vector;
  logic [ LANES-1:0][NODE_PAIR_W-1:0]              lane_rdata;
  logic [ LANES-1:0]                               lane_ce;
  logic [ LANES-1:0]                               lane_ue;
  logic [ LANES-1:0][     LEVELS-1:0]              eval_ce;
  logic [ LANES-1:0][     LEVELS-1:0]              eval_ue;
  logic [ LANES-1:0][     LEVELS-1:0][MAINT_W-1:0] eval_addr;

  always_comb begin
    for (int k = 0; k < LEVELS; k++) begin
      read_valid[k]     = pipe_q[k].valid;
      read_slot[k]      = pipe_q[k].model_slot;
      read_issue[k]     = pipe_q[k].slot;
      compare_vector[k] = pipe_q[k+2].vector;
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
      .maint_wdata_i    (host_code_injected),
      .writeback_load_i (writeback_load[l]),
      .writeback_flip_i (writeback_flip[l]),
      .writeback_eval_i (eval_writeback_lanes[l]),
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
  // Maintenance results
  // ===========================================================================

  logic [LANES-1:0] scrub_ce_lanes;
  logic [LANES-1:0] scrub_write_hit;
  logic [LANES-1:0] pending_write_hit;
  logic             scrub_result;
  logic             host_result;

  assign scrub_result = scrub_read_q[1];
  assign host_result  = host_read_q[1];

  // A host write that reaches the scrubbed word cancels that lane's write-back
  always_comb begin
    scrub_write_hit   = '0;
    pending_write_hit = '0;
    for (int i = 0; i < 2; i++) begin
      if (scrub_read_q[i] && (node_req_i.slot == scrub_slot_q[i])
          && (node_req_i.level == scrub_level_q[i])
          && (MAINT_W'(node_req_i.addr) == scrub_addr_q[i])) begin
        scrub_write_hit = scrub_write_hit | host_write_lanes;
      end
    end
    if (writeback_pending_q && (node_req_i.slot == writeback_slot_q)
        && (node_req_i.level == writeback_level_q)
        && (MAINT_W'(node_req_i.addr) == writeback_addr_q)) begin
      pending_write_hit = host_write_lanes;
    end
  end

  assign scrub_ce_lanes = scrub_result ? (lane_ce & ~scrub_cancel_q & ~scrub_write_hit) : '0;

  // A corrected word found by a host read or a verify walk is written back too,
  // unless an earlier write-back still holds the register.
  assign host_ce_lanes = (host_result && (!writeback_pending_q || writeback_grant))
                         ? (lane_ce & (LANES'(1) << host_lane_q[1])) : '0;
  assign writeback_load = scrub_ce_lanes | host_ce_lanes;

  // A corrected word on the evaluation path is written back the same way, when
  // the write-back register is free and no scrub result can claim it. A host
  // write in this cycle to the same word cancels it.
  assign eval_writeback = eval_fault_ce && !eval_fault_ue && !writeback_pending_q
                          && (scrub_read_q == '0) && (host_ce_lanes == '0);

  always_comb begin
    eval_writeback_lanes = '0;
    if (eval_writeback) begin
      eval_writeback_lanes = LANES'(1) << eval_fault_lane;
      if ((node_req_i.slot == eval_fault_slot) && (node_req_i.level == eval_fault_level)
          && (MAINT_W'(node_req_i.addr) == eval_fault_addr)) begin
        eval_writeback_lanes = eval_writeback_lanes & ~host_write_lanes;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_active_q       <= 1'b1;
      init_addr_q         <= '0;
      init_done_q         <= 1'b0;
      scrub_read_q        <= '0;
      host_read_q         <= '0;
      scrub_cancel_q      <= '0;
      writeback_pending_q <= 1'b0;
      writeback_mask_q    <= '0;
    end else begin
      if (init_active_q) begin
        init_addr_q <= init_addr_q + 1'b1;
        if (32'(init_addr_q) == INIT_WORDS - 1) begin
          init_active_q <= 1'b0;
          init_done_q   <= 1'b1;
        end
      end

      scrub_read_q <= {scrub_read_q[0], scrub_req && !host_grant};
      host_read_q  <= {host_read_q[0], host_grant && !node_req_i.write};

      if (scrub_req && !host_grant) begin
        scrub_cancel_q <= '0;
      end else begin
        scrub_cancel_q <= scrub_cancel_q | scrub_write_hit;
      end

      if (scrub_ce_lanes != '0) begin
        writeback_pending_q <= 1'b1;
        writeback_mask_q    <= scrub_ce_lanes;
      end else if (host_ce_lanes != '0) begin
        writeback_pending_q <= 1'b1;
        writeback_mask_q    <= host_ce_lanes;
      end else if (eval_writeback_lanes != '0) begin
        writeback_pending_q <= 1'b1;
        writeback_mask_q    <= eval_writeback_lanes;
      end else if (writeback_grant) begin
        writeback_pending_q <= 1'b0;
        writeback_mask_q    <= '0;
      end else if (writeback_pending_q) begin
        writeback_mask_q    <= writeback_mask_q & ~pending_write_hit;
        writeback_pending_q <= (writeback_mask_q & ~pending_write_hit) != '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    scrub_slot_q[0]  <= scrub_slot;
    scrub_level_q[0] <= scrub_level;
    scrub_addr_q[0]  <= scrub_addr;
    scrub_slot_q[1]  <= scrub_slot_q[0];
    scrub_level_q[1] <= scrub_level_q[0];
    scrub_addr_q[1]  <= scrub_addr_q[0];
    host_lane_q[0]   <= node_req_i.lane[LANE_W-1:0];
    host_lane_q[1]   <= host_lane_q[0];
    host_slot_q[0]   <= node_req_i.slot;
    host_slot_q[1]   <= host_slot_q[0];
    host_level_q[0]  <= node_req_i.level;
    host_level_q[1]  <= host_level_q[0];
    host_addr_q[0]   <= MAINT_W'(node_req_i.addr);
    host_addr_q[1]   <= host_addr_q[0];
    if (scrub_ce_lanes != '0) begin
      writeback_slot_q  <= scrub_slot_q[1];
      writeback_level_q <= scrub_level_q[1];
      writeback_addr_q  <= scrub_addr_q[1];
    end else if (host_ce_lanes != '0) begin
      writeback_slot_q  <= host_slot_q[1];
      writeback_level_q <= host_level_q[1];
      writeback_addr_q  <= host_addr_q[1];
    end else if (eval_writeback_lanes != '0) begin
      writeback_slot_q  <= eval_fault_slot;
      writeback_level_q <= eval_fault_level;
      writeback_addr_q  <= eval_fault_addr;
    end
  end

  assign init_done_o = init_done_q;

  always_comb begin
    scrub_wrap_o = ARRAYS'(scrub_wrap && !host_grant) << ARR_NODE;
  end

  always_comb begin
    node_rsp_o       = '0;
    node_rsp_o.valid = host_result;
    node_rsp_o.ue    = host_result && lane_ue[host_lane_q[1]];
    node_rsp_o.rdata = lane_rdata[host_lane_q[1]];
  end

  // ===========================================================================
  // Starvation bubble
  // ===========================================================================

  logic [$clog2(STARVE_CYCLES)-1:0] wait_q;
  logic [                     16:0] scrub_age_q;
  logic                             scrub_late;
  logic                             waiting;

  assign scrub_late = scrub_cfg_i.enable && (scrub_age_q > {1'b0, scrub_cfg_i.interval});
  assign waiting    = (node_req_i.valid && !host_grant)
                      || (writeback_pending_q && !writeback_grant)
                      || (scrub_late && !scrub_req);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q       <= '0;
      bubble_due_q <= 1'b0;
      scrub_age_q  <= '0;
    end else begin
      if (scrub_req && !host_grant) begin
        scrub_age_q <= '0;
      end else if (scrub_age_q != '1) begin
        scrub_age_q <= scrub_age_q + 1'b1;
      end

      // The bubble is spent at the next evaluation start
      if (bubble_due_q) begin
        if (head_valid && !cur_active_q && !init_active_q) begin
          bubble_due_q <= 1'b0;
        end
      end else if (!waiting) begin
        wait_q <= '0;
      end else if (wait_q == '1) begin
        wait_q       <= '0;
        bubble_due_q <= 1'b1;
      end else begin
        wait_q <= wait_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Slot occupancy
  // ===========================================================================

  logic [1:0][INFLIGHT_W-1:0] inflight_q;
  logic                       retire;

  assign retire = pipe_q[LEAF_LATENCY].valid && pipe_q[LEAF_LATENCY].last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= '0;
    end else begin
      for (int m = 0; m < 2; m++) begin
        inflight_q[m] <= inflight_q[m]
                         + INFLIGHT_W'(accept && (accept_slot == 1'(m)))
                         - INFLIGHT_W'(suppress && (head_model_slot == 1'(m)))
                         - INFLIGHT_W'(retire && (pipe_q[LEAF_LATENCY].model_slot == 1'(m)));
      end
    end
  end

  always_comb begin
    for (int m = 0; m < 2; m++) begin
      slot_inflight_o[m] = inflight_q[m] != '0;
    end
  end

  // ===========================================================================
  // Faults, events and counters
  // ===========================================================================

  logic       [LANE_W-1:0] scrub_fault_lane;
  logic                    scrub_fault_ue;
  logic                    scrub_fault_ce;
  fault_t                  fault_d;
  fault_t                  fault_q;
  logic                    ue_event_q;
  logic                    ue_slot_q;
  logic       [       1:0] ue_new;
  logic       [       1:0] ue_all;
  logic       [       1:0] ue_pending_q;
  count_inc_t              count_q;

  // First uncorrectable word on the evaluation path, else the first corrected
  always_comb begin
    eval_fault_ue    = 1'b0;
    eval_fault_ce    = 1'b0;
    eval_fault_level = '0;
    eval_fault_lane  = '0;
    eval_fault_addr  = '0;
    eval_fault_slot  = 1'b0;
    for (int k = LEVELS - 1; k >= 0; k--) begin
      for (int l = LANES - 1; l >= 0; l--) begin
        if (eval_ce[l][k] && !eval_fault_ue) begin
          eval_fault_ce    = 1'b1;
          eval_fault_level = 3'(k);
          eval_fault_lane  = LANE_W'(l);
          eval_fault_addr  = eval_addr[l][k];
          eval_fault_slot  = pipe_q[k+1].model_slot;
        end
      end
    end
    for (int k = LEVELS - 1; k >= 0; k--) begin
      for (int l = LANES - 1; l >= 0; l--) begin
        if (eval_ue[l][k]) begin
          eval_fault_ue    = 1'b1;
          eval_fault_level = 3'(k);
          eval_fault_lane  = LANE_W'(l);
          eval_fault_addr  = eval_addr[l][k];
          eval_fault_slot  = pipe_q[k+1].model_slot;
        end
      end
    end
  end

  always_comb begin
    scrub_fault_ue   = 1'b0;
    scrub_fault_ce   = 1'b0;
    scrub_fault_lane = '0;
    for (int l = LANES - 1; l >= 0; l--) begin
      if (scrub_result && lane_ce[l] && !scrub_fault_ue) begin
        scrub_fault_ce   = 1'b1;
        scrub_fault_lane = LANE_W'(l);
      end
    end
    for (int l = LANES - 1; l >= 0; l--) begin
      if (scrub_result && lane_ue[l]) begin
        scrub_fault_ue   = 1'b1;
        scrub_fault_lane = LANE_W'(l);
      end
    end
  end

  function automatic logic [15:0] node_index(logic slot, logic [2:0] level, logic [LANE_W-1:0] lane,
                                             logic [MAINT_W-1:0] addr);
    logic [10:0] word;
    word = 11'((32'(lane) << MAINT_W) | 32'(addr));
    return {slot, level, 1'b0, word};
  endfunction

  // Every tree of an evaluation reads the same upper words, so a corrected word
  // is reported once until a write reaches it, to avoid flooding the fault queue.
  assign eval_ce_repeat = last_ce_valid_q && (last_ce_index_q == node_index(
    eval_fault_slot, eval_fault_level, eval_fault_lane, eval_fault_addr
  ));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_ce_valid_q <= 1'b0;
      last_ce_index_q <= '0;
    end else if (host_write || writeback_grant) begin
      last_ce_valid_q <= 1'b0;
    end else if (eval_fault_ce && !eval_fault_ue) begin
      last_ce_valid_q <= 1'b1;
      last_ce_index_q <= node_index(
        eval_fault_slot, eval_fault_level, eval_fault_lane, eval_fault_addr
      );
    end
  end

  // Slot events from every read path, slot 0 first when both slots report
  always_comb begin
    ue_new = '0;
    if (eval_fault_ue) begin
      ue_new[eval_fault_slot] = 1'b1;
    end
    if (scrub_fault_ue) begin
      ue_new[scrub_slot_q[1]] = 1'b1;
    end
    if (host_result && lane_ue[host_lane_q[1]]) begin
      ue_new[host_slot_q[1]] = 1'b1;
    end
  end

  assign ue_all = ue_pending_q | ue_new;

  // One fault per cycle, by severity
  always_comb begin
    fault_d = '0;
    if (drop) begin
      fault_d = '{
        valid: 1'b1,
        code: FAULT_EVAL_QUEUE_FULL,
        array: 8'(ARR_EVAL_QUEUE),
        index: 16'(drop_instrument),
        pkt_id: drop_pkt_id
      };
    end else if (head_pop && head_ue) begin
      fault_d = '{
        valid: 1'b1,
        code: FAULT_ECC_UNCORRECTED,
        array: 8'(ARR_EVAL_QUEUE),
        index: '0,
        pkt_id: '0
      };
    end else if (eval_fault_ue) begin
      fault_d = '{
        valid: 1'b1,
        code: FAULT_ECC_UNCORRECTED,
        array: 8'(ARR_NODE),
        index: node_index(eval_fault_slot, eval_fault_level, eval_fault_lane, eval_fault_addr),
        pkt_id: '0
      };
    end else if (scrub_fault_ue) begin
      fault_d = '{
        valid: 1'b1,
        code: FAULT_ECC_UNCORRECTED,
        array: 8'(ARR_NODE),
        index: node_index(scrub_slot_q[1], scrub_level_q[1], scrub_fault_lane, scrub_addr_q[1]),
        pkt_id: '0
      };
    end else if (host_result && lane_ue[host_lane_q[1]]) begin
      fault_d = '{
        valid: 1'b1,
        code: FAULT_ECC_UNCORRECTED,
        array: 8'(ARR_NODE),
        index: node_index(host_slot_q[1], host_level_q[1], host_lane_q[1], host_addr_q[1]),
        pkt_id: '0
      };
    end else if (head_pop && head_ce) begin
      fault_d = '{
        valid: 1'b1,
        code: FAULT_ECC_CORRECTED,
        array: 8'(ARR_EVAL_QUEUE),
        index: '0,
        pkt_id: '0
      };
    end else if (eval_fault_ce && !eval_ce_repeat) begin
      fault_d = '{
        valid: 1'b1,
        code: FAULT_ECC_CORRECTED,
        array: 8'(ARR_NODE),
        index: node_index(eval_fault_slot, eval_fault_level, eval_fault_lane, eval_fault_addr),
        pkt_id: '0
      };
    end else if (scrub_fault_ce) begin
      fault_d = '{
        valid: 1'b1,
        code: FAULT_ECC_CORRECTED,
        array: 8'(ARR_NODE),
        index: node_index(scrub_slot_q[1], scrub_level_q[1], scrub_fault_lane, scrub_addr_q[1]),
        pkt_id: '0
      };
    end else if (host_result && lane_ce[host_lane_q[1]]) begin
      fault_d = '{
        valid: 1'b1,
        code: FAULT_ECC_CORRECTED,
        array: 8'(ARR_NODE),
        index: node_index(host_slot_q[1], host_level_q[1], host_lane_q[1], host_addr_q[1]),
        pkt_id: '0
      };
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_q      <= '0;
      ue_event_q   <= 1'b0;
      ue_slot_q    <= 1'b0;
      ue_pending_q <= '0;
      count_q      <= '0;
    end else begin
      fault_q                            <= fault_d;
      ue_event_q                         <= |ue_all;
      ue_slot_q                          <= !ue_all[0];
      ue_pending_q                       <= ue_all & ~(ue_all[0] ? 2'b01 : 2'b10);
      count_q                            <= '0;
      count_q[CNT_EVAL_DROPPED]          <= drop;
      count_q[CNT_EVAL_SUPPRESSED_MODEL] <= suppress;
    end
  end

  assign fault_o     = fault_q;
  assign ue_event_o  = ue_event_q;
  assign ue_slot_o   = ue_slot_q;
  assign count_inc_o = count_q;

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

  always_comb begin
    for (int j = 1; j < LEAF_LATENCY; j++) begin
      vector_in_use[j] = pipe_q[j].valid && (pipe_q[j].vector == next_vector_q);
    end
  end

  `SGB_ASSERT(vector_free_at_start, start |-> vector_in_use == '0)
`endif
  `SGB_ASSERT(
    token_after_last_slot,
    token_valid_o |-> !(pipe_q[LEAF_LATENCY].valid && !pipe_q[LEAF_LATENCY].last && pipe_q[LEAF_LATENCY].slot != '0))
  `SGB_ASSERT(host_request_held,
              node_req_i.valid && !node_req_ready_o |=> node_req_i.valid && $stable(node_req_i))
  `SGB_ASSERT(host_lane_in_range, node_req_i.valid |-> 32'(node_req_i.lane) < LANES)
  `SGB_ASSERT(host_level_in_range, node_req_i.valid |-> 32'(node_req_i.level) < LEVELS)
  `SGB_ASSERT(host_addr_in_range, node_req_i.valid |-> 32'(node_req_i.addr) < level_depth(
                                  32'(node_req_i.level)))
  `SGB_ASSERT(no_host_during_init, init_active_q |-> !node_req_ready_o)
  `SGB_ASSERT(writeback_mask_nonzero, writeback_pending_q |-> writeback_mask_q != '0)
  `SGB_ASSERT(writeback_not_overwritten,
              writeback_load != '0 |-> !writeback_pending_q || writeback_grant)
  `SGB_ASSERT(host_writeback_one_lane, $onehot0(host_ce_lanes))
  `SGB_ASSERT(inflight_no_underflow, inflight_q[0] != '1 && inflight_q[1] != '1)
  `SGB_ASSERT_KNOWN(leaf_valid_known, leaf_slot_o.valid)
  `SGB_ASSERT_KNOWN(token_valid_known, token_valid_o)
  `SGB_ASSERT_KNOWN(ready_known, node_req_ready_o)

endmodule
