// =============================================================================
// sgb_tree_maint.sv : node bank maintenance port, scrub and write-back
// =============================================================================

module sgb_tree_maint
  import sgb_pkg::*;
#(
  parameter  int unsigned LANES          = 16,
  localparam int unsigned TREES_PER_LANE = TREES / LANES,
  localparam int unsigned SLOT_W         = $clog2(TREES_PER_LANE),
  localparam int unsigned LANE_W         = $clog2(LANES),
  localparam int unsigned MAINT_W        = SLOT_W + DEPTH - 2,
  localparam int unsigned CODE_W         = NODE_PAIR_W + secded_check_w(NODE_PAIR_W)
) (
  input logic clk_i,
  input logic rst_ni,

  // Bank use by evaluation reads, per level
  input logic [DEPTH-1:0] read_valid_i,
  input logic [DEPTH-1:0] read_slot_i,

  // Host and CRC walk
  input  node_bank_req_t node_req_i,
  output logic           node_req_ready_o,
  output node_bank_rsp_t node_rsp_o,

  // Maintenance port of every lane
  output logic [  LANES-1:0]                  maint_req_o,
  output logic                                maint_we_o,
  output logic                                maint_init_o,
  output logic                                maint_writeback_o,
  output logic                                maint_slot_o,
  output logic [LEVEL_W-1:0]                  maint_level_o,
  output logic [MAINT_W-1:0]                  maint_addr_o,
  output logic [ CODE_W-1:0]                  maint_wdata_o,
  output logic [  LANES-1:0][     CODE_W-1:0] maint_flip_o,
  output logic [  LANES-1:0]                  writeback_load_o,
  output logic [  LANES-1:0]                  writeback_eval_o,
  input  logic [  LANES-1:0][NODE_PAIR_W-1:0] lane_rdata_i,
  input  logic [  LANES-1:0]                  lane_ce_i,
  input  logic [  LANES-1:0]                  lane_ue_i,

  // Evaluation read checks, in the cycle after each read
  input logic [LANES-1:0][DEPTH-1:0]              eval_ce_i,
  input logic [LANES-1:0][DEPTH-1:0]              eval_ue_i,
  input logic [LANES-1:0][DEPTH-1:0][MAINT_W-1:0] eval_addr_i,
  input logic [DEPTH-1:0]                         check_slot_i,

  // First word of the evaluation path and maintenance result, for faults
  output logic               eval_fault_ue_o,
  output logic               eval_fault_ce_o,
  output logic               eval_fault_slot_o,
  output logic [LEVEL_W-1:0] eval_fault_level_o,
  output logic [ LANE_W-1:0] eval_fault_lane_o,
  output logic [MAINT_W-1:0] eval_fault_addr_o,
  output logic               result_slot_o,
  output logic [LEVEL_W-1:0] result_level_o,
  output logic [MAINT_W-1:0] result_addr_o,
  output logic               node_write_o,

  // Issue side
  input  logic issue_free_i,
  input  logic leaf_wait_i,
  output logic bubble_due_o,
  output logic bubble_taken_o,
  output logic init_active_o,

  input  scrub_cfg_t  scrub_cfg_i,
  input  ecc_inject_t ecc_inject_i,
  output logic        inject_done_o,
  output logic        init_done_o,
  output logic        scrub_wrap_o
);

  `include "sgb_assert.svh"

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned LEVELS = DEPTH;
  localparam int unsigned INIT_WORDS = 16 * TREES_PER_LANE;
  localparam int unsigned SCRUB_WORDS = 2 * INIT_WORDS;
  localparam int unsigned SCRUB_W = $clog2(SCRUB_WORDS);
  localparam int unsigned STARVE_CYCLES = 512;

  function automatic int unsigned level_depth(int unsigned level);
    return (level == 0) ? TREES_PER_LANE : (TREES_PER_LANE << (level - 1));
  endfunction

  // A bank is free when no tree reads its level of the same slot in this cycle
  function automatic logic bank_busy(logic [LEVELS-1:0] valid, logic [LEVELS-1:0] slots, logic slot,
                                     logic [LEVEL_W-1:0] level);
    logic busy;
    busy = 1'b0;
    for (int k = 0; k < LEVELS; k++) begin
      if ((32'(level) == k) && valid[k] && (slots[k] == slot)) begin
        busy = 1'b1;
      end
    end
    return busy;
  endfunction

  // ===========================================================================
  // Arbitration
  // ===========================================================================

  // One access per cycle goes to the maintenance port of every lane:
  // initialization, then a scrub step, then write-back, then host.
  logic                          init_active_q;
  logic [$clog2(INIT_WORDS)-1:0] init_addr_q;
  logic                          init_done_q;

  logic                          writeback_pending_q;
  logic [             LANES-1:0] writeback_mask_q;
  logic                          writeback_slot_q;
  logic [           LEVEL_W-1:0] writeback_level_q;
  logic [           MAINT_W-1:0] writeback_addr_q;

  logic                          host_grant;
  logic                          host_write;
  logic                          writeback_grant;
  logic                          scrub_req;
  logic                          scrub_idle;
  logic [           SCRUB_W-1:0] scrub_index;
  logic                          scrub_wrap;
  logic [            LEVELS-1:1] step_run_q;
  logic                          step_slot_q;
  logic [           MAINT_W-1:0] step_word_q;
  logic                          step_busy;
  logic                          scrub_read;
  logic                          scrub_slot;
  logic [           LEVEL_W-1:0] scrub_level;
  logic [           MAINT_W-1:0] scrub_addr;
  logic [                   1:0] scrub_read_q;
  logic                          scrub_slot_q         [2];
  logic [           LEVEL_W-1:0] scrub_level_q        [2];
  logic [           MAINT_W-1:0] scrub_addr_q         [2];
  logic [             LANES-1:0] scrub_cancel_q;
  logic [                   1:0] host_read_q;
  logic [            LANE_W-1:0] host_lane_q          [2];
  logic                          host_slot_q          [2];
  logic [           LEVEL_W-1:0] host_level_q         [2];
  logic [           MAINT_W-1:0] host_addr_q          [2];

  logic [            CODE_W-1:0] host_code;
  logic [            CODE_W-1:0] host_code_injected;
  logic [             LANES-1:0] host_write_lanes;
  logic [            CODE_W-1:0] inject_flip;
  logic [             LANES-1:0] writeback_first;
  logic [             LANES-1:0] flip_lanes;

  logic                          eval_fault_ue;
  logic                          eval_fault_ce;
  logic [           LEVEL_W-1:0] eval_fault_level;
  logic [            LANE_W-1:0] eval_fault_lane;
  logic [           MAINT_W-1:0] eval_fault_addr;
  logic                          eval_fault_slot;
  logic [             LANES-1:0] eval_writeback_lanes;
  logic                          eval_writeback;

  assign step_busy = scrub_req || (step_run_q != '0);

  assign writeback_grant = !init_active_q && !step_busy && writeback_pending_q && !bank_busy(
    read_valid_i, read_slot_i, writeback_slot_q, writeback_level_q
  );
  assign host_grant = !init_active_q && !step_busy && !writeback_grant && node_req_i.valid
                      && !bank_busy(
    read_valid_i, read_slot_i, node_req_i.slot, node_req_i.level
  );
  assign host_write = host_grant && node_req_i.write;

  // A scrub step reads one pair word of every level of one slot, level k in
  // its k-th cycle, so it trails the tree issued beside it and meets no
  // evaluation read. Levels that hold fewer words are skipped.
  always_comb begin
    if (scrub_req) begin
      scrub_slot  = scrub_index[SCRUB_W-1];
      scrub_addr  = scrub_index[SCRUB_W-2:0];
      scrub_level = '0;
    end else begin
      scrub_slot  = step_slot_q;
      scrub_addr  = step_word_q;
      scrub_level = '0;
      for (int k = 1; k < LEVELS; k++) begin
        if (step_run_q[k]) begin
          scrub_level = LEVEL_W'(k);
        end
      end
    end
    scrub_read = 1'b0;
    for (int k = 0; k < LEVELS; k++) begin
      if ((32'(scrub_level) == k) && (32'(scrub_addr) < level_depth(k))) begin
        scrub_read = step_busy;
      end
    end
  end

  // A waiting host request or write-back goes first, so that a bubble left
  // for it in the issue is not taken by the scrub.
  assign scrub_idle = !init_active_q && !writeback_pending_q && !node_req_i.valid
                      && (step_run_q == '0) && (scrub_read_q == '0) && (host_read_q == '0)
                      && !bank_busy(
    read_valid_i, read_slot_i, scrub_index[SCRUB_W-1], LEVEL_W'(0)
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_run_q <= '0;
    end else begin
      step_run_q <= (LEVELS - 1)'({step_run_q, scrub_req});
    end
  end

  always_ff @(posedge clk_i) begin
    if (scrub_req) begin
      step_slot_q <= scrub_index[SCRUB_W-1];
      step_word_q <= scrub_index[SCRUB_W-2:0];
    end
  end

  always_comb begin
    maint_req_o       = '0;
    maint_we_o        = 1'b0;
    maint_init_o      = 1'b0;
    maint_writeback_o = 1'b0;
    maint_slot_o      = 1'b0;
    maint_level_o     = '0;
    maint_addr_o      = '0;
    if (init_active_q) begin
      maint_req_o  = '1;
      maint_init_o = 1'b1;
      maint_addr_o = MAINT_W'(init_addr_q);
    end else if (scrub_read) begin
      maint_req_o   = '1;
      maint_slot_o  = scrub_slot;
      maint_level_o = scrub_level;
      maint_addr_o  = scrub_addr;
    end else if (writeback_grant) begin
      maint_req_o       = writeback_mask_q;
      maint_we_o        = 1'b1;
      maint_writeback_o = 1'b1;
      maint_slot_o      = writeback_slot_q;
      maint_level_o     = writeback_level_q;
      maint_addr_o      = writeback_addr_q;
    end else if (host_grant) begin
      maint_req_o   = LANES'(1) << node_req_i.lane[LANE_W-1:0];
      maint_we_o    = node_req_i.write;
      maint_slot_o  = node_req_i.slot;
      maint_level_o = node_req_i.level;
      maint_addr_o  = MAINT_W'(node_req_i.addr);
    end
  end

  assign node_req_ready_o = host_grant;
  assign host_write_lanes = host_write ? (LANES'(1) << node_req_i.lane[LANE_W-1:0]) : '0;

  // ===========================================================================
  // Write data and error injection
  // ===========================================================================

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
    .write_i (host_write || writeback_grant || init_active_q),
    .code_i  (host_code),
    .code_o  (host_code_injected),
    .done_o  (inject_done_o)
  );

  // An armed flip lands on one word of a multi-lane write: the lowest lane of
  // a write-back, and lane 0 of an initialization write.
  assign inject_flip     = host_code_injected ^ host_code;
  assign writeback_first = writeback_mask_q & ~(writeback_mask_q - LANES'(1));
  assign flip_lanes      = init_active_q ? LANES'(1) : writeback_first;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      maint_flip_o[l] = flip_lanes[l] ? inject_flip : '0;
    end
  end

  assign maint_wdata_o = host_code_injected;

  // ===========================================================================
  // Evaluation path faults
  // ===========================================================================

  // Lowest lane, then lowest level: the first uncorrectable word, else the
  // first corrected one
  always_comb begin
    eval_fault_ue    = 1'b0;
    eval_fault_ce    = 1'b0;
    eval_fault_level = '0;
    eval_fault_lane  = '0;
    eval_fault_addr  = '0;
    eval_fault_slot  = 1'b0;
    for (int l = LANES - 1; l >= 0; l--) begin
      for (int k = LEVELS - 1; k >= 0; k--) begin
        if (eval_ce_i[l][k]) begin
          eval_fault_ce    = 1'b1;
          eval_fault_level = LEVEL_W'(k);
          eval_fault_lane  = LANE_W'(l);
          eval_fault_addr  = eval_addr_i[l][k];
          eval_fault_slot  = check_slot_i[k];
        end
      end
    end
    for (int l = LANES - 1; l >= 0; l--) begin
      for (int k = LEVELS - 1; k >= 0; k--) begin
        if (eval_ue_i[l][k]) begin
          eval_fault_ue    = 1'b1;
          eval_fault_level = LEVEL_W'(k);
          eval_fault_lane  = LANE_W'(l);
          eval_fault_addr  = eval_addr_i[l][k];
          eval_fault_slot  = check_slot_i[k];
        end
      end
    end
  end

  assign eval_fault_ue_o    = eval_fault_ue;
  assign eval_fault_ce_o    = eval_fault_ce && !eval_fault_ue;
  assign eval_fault_slot_o  = eval_fault_slot;
  assign eval_fault_level_o = eval_fault_level;
  assign eval_fault_lane_o  = eval_fault_lane;
  assign eval_fault_addr_o  = eval_fault_addr;

  // ===========================================================================
  // Maintenance results and write-back
  // ===========================================================================

  logic [LANES-1:0] scrub_ce_lanes;
  logic [LANES-1:0] scrub_write_hit   [2];
  logic [LANES-1:0] pending_write_hit;
  logic [LANES-1:0] host_ce_lanes;
  logic [LANES-1:0] writeback_load;
  logic             scrub_result;
  logic             host_result;

  assign scrub_result = scrub_read_q[1];
  assign host_result  = host_read_q[1];

  // A host write that reaches a scrubbed word in flight cancels that lane's
  // write-back. Reads of a step follow each other, so each is tracked alone.
  always_comb begin
    pending_write_hit = '0;
    for (int i = 0; i < 2; i++) begin
      scrub_write_hit[i] = '0;
      if (scrub_read_q[i] && (node_req_i.slot == scrub_slot_q[i])
          && (node_req_i.level == scrub_level_q[i])
          && (MAINT_W'(node_req_i.addr) == scrub_addr_q[i])) begin
        scrub_write_hit[i] = host_write_lanes;
      end
    end
    if (writeback_pending_q && (node_req_i.slot == writeback_slot_q)
        && (node_req_i.level == writeback_level_q)
        && (MAINT_W'(node_req_i.addr) == writeback_addr_q)) begin
      pending_write_hit = host_write_lanes;
    end
  end

  // The register holds one word. A corrected word that a later read of the
  // same step finds while it is held is left for the next pass.
  assign scrub_ce_lanes = (scrub_result && (!writeback_pending_q || writeback_grant))
                          ? (lane_ce_i & ~scrub_cancel_q & ~scrub_write_hit[1]) : '0;

  // A corrected word found by a host read or a verify walk is written back too,
  // unless an earlier write-back still holds the register.
  assign host_ce_lanes = (host_result && (!writeback_pending_q || writeback_grant))
                         ? (lane_ce_i & (LANES'(1) << host_lane_q[1])) : '0;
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

  assign writeback_load_o = writeback_load;
  assign writeback_eval_o = eval_writeback_lanes;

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

      scrub_read_q   <= {scrub_read_q[0], scrub_read};
      host_read_q    <= {host_read_q[0], host_grant && !node_req_i.write};
      scrub_cancel_q <= scrub_write_hit[0];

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

  assign init_done_o    = init_done_q;
  assign init_active_o  = init_active_q;
  assign scrub_wrap_o   = scrub_wrap;
  assign node_write_o   = host_write || writeback_grant;

  // Host and scrub results never meet in one cycle
  assign result_slot_o  = scrub_result ? scrub_slot_q[1] : host_slot_q[1];
  assign result_level_o = scrub_result ? scrub_level_q[1] : host_level_q[1];
  assign result_addr_o  = scrub_result ? scrub_addr_q[1] : host_addr_q[1];

  always_comb begin
    node_rsp_o       = '0;
    node_rsp_o.valid = host_result;
    node_rsp_o.ue    = host_result && lane_ue_i[host_lane_q[1]];
    node_rsp_o.rdata = lane_rdata_i[host_lane_q[1]];
  end

  // ===========================================================================
  // Starvation bubble
  // ===========================================================================

  logic [$clog2(STARVE_CYCLES)-1:0] wait_q;
  logic [       SCRUB_INTERVAL_W:0] scrub_age_q;
  logic                             bubble_due_q;
  logic                             scrub_late;
  logic                             waiting;

  assign scrub_late = scrub_cfg_i.enable && (scrub_age_q > {1'b0, scrub_cfg_i.interval});
  assign waiting    = (node_req_i.valid && !host_grant)
                      || (writeback_pending_q && !writeback_grant)
                      || (scrub_late && !scrub_req)
                      || leaf_wait_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q       <= '0;
      bubble_due_q <= 1'b0;
      scrub_age_q  <= '0;
    end else begin
      if (scrub_req) begin
        scrub_age_q <= '0;
      end else if (scrub_age_q != '1) begin
        scrub_age_q <= scrub_age_q + 1'b1;
      end

      // The bubble is spent at the next evaluation start, or dropped when a
      // free cycle has served every waiting access first
      if (bubble_due_q) begin
        if ((issue_free_i || !waiting) && !init_active_q) begin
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

  assign bubble_due_o   = bubble_due_q;
  assign bubble_taken_o = bubble_due_q && issue_free_i && !init_active_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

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
  `SGB_ASSERT(results_apart, !(scrub_result && host_result))
  `SGB_ASSERT(one_maint_source, $onehot0({init_active_q, writeback_grant, host_grant, scrub_read}))
  `SGB_ASSERT(step_alone, scrub_req |-> step_run_q == '0)
  `SGB_ASSERT(step_bank_free, scrub_read |-> !bank_busy(read_valid_i, read_slot_i, scrub_slot,
                                                        scrub_level))
  `SGB_ASSERT(results_only_after_reads,
              (lane_ce_i | lane_ue_i) != '0 |-> scrub_result || host_result)
  `SGB_ASSERT_KNOWN(ready_known, node_req_ready_o)
  `SGB_ASSERT_KNOWN(maint_req_known, maint_req_o)

endmodule
