// =============================================================================
// sgb_context_lookup.sv : symbol check, version resolve and response
// =============================================================================

module sgb_context_lookup
  import sgb_pkg::*;
  import sgb_context_pkg::*;
#(
  parameter  int unsigned INSTRUMENTS  = 1024,
  parameter  int unsigned SYMTAB_DEPTH = SYMBOLS,
  localparam int unsigned ROW_ADDR_W   = (INSTRUMENTS > 1) ? $clog2(INSTRUMENTS) : 1
) (
  input logic clk_i,
  input logic rst_ni,
  input logic init_done_i,

  input  sym_req_t sym_i,
  input  logic     sym_valid_i,
  output logic     sym_ready_o,

  output ctx_rsp_t rsp_o,
  output logic     rsp_valid_o,
  input  logic     rsp_ready_i,

  input logic                     wb_valid_i,
  input logic     [SCB_IDX_W-1:0] wb_ctx_id_i,
  input context_t                 wb_ctx_i,
  input logic                     token_valid_i,

  // Symbol table
  output logic                          symtab_read_o,
  output logic       [SYMBOL_IDX_W-1:0] symtab_index_o,
  input  sym_entry_t                    symtab_entry_i,
  input  logic                          symtab_ue_i,

  // Map and state row reads
  output logic                        ram_read_o,
  output logic                        ram_check_o,
  output logic       [ROW_ADDR_W-1:0] ram_index_o,
  output pkt_id_t                     ram_pkt_id_o,
  output logic                        state_hold_o,
  input  map_entry_t                  map_entry_i,
  input  logic                        map_bad_i,
  input  context_t                    row_ctx_i,
  input  logic                        row_poison_i,
  input  logic                        row_ue_i,

  // Map write on allocation
  output logic                        map_write_o,
  output logic       [ROW_ADDR_W-1:0] map_write_index_o,
  output map_entry_t                  map_write_entry_o,

  // Ring
  output map_entry_t                   probe_o,
  output instr_t                       probe_slot_o,
  input  logic                         newest_spec_i,
  input  logic                         newest_com_i,
  input  logic                         older_com_i,
  input  logic                         ring_full_i,
  input  logic                         ring_drained_i,
  output logic                         alloc_o,
  output instr_t                       alloc_slot_o,
  output logic                         alloc_clear_o,
  output logic                         alloc_lost_o,
  output pkt_id_t                      alloc_pkt_id_o,
  input  logic       [  SCB_IDX_W-1:0] tail_index_i,
  output logic                         scb_read_o,
  output logic       [  SCB_IDX_W-1:0] scb_entry_o,
  input  context_t                     scb_ctx_i,
  input  logic                         scb_poison_i,
  input  logic                         scb_ce_i,
  input  logic                         scb_ue_i,
  input  logic       [TOKEN_SEQ_W-1:0] tokens_done_i,
  input  logic                         clear_pending_i,
  output logic       [     PART_W-1:0] epoch_partition_o,
  input  logic       [    EPOCH_W-1:0] epoch_i,

  // Host operations
  output logic     host_read_done_o,
  output logic     host_skip_done_o,
  output logic     host_op_read_o,
  output context_t host_result_o,
  output logic     host_result_valid_o,

  // Counts and the SCB read fault
  output logic   count_read_o,
  output logic   count_unknown_o,
  output logic   count_mismatch_o,
  output fault_t scb_fault_o,
  output logic   busy_o
);

  `include "sgb_assert.svh"

  localparam int unsigned TRACK_DEPTH = 4;
  localparam int unsigned TRACK_W = $clog2(TRACK_DEPTH + 1);

  // ===========================================================================
  // Stage A: symbol table read
  // ===========================================================================

  logic     a_valid_q;
  sym_req_t a_req_q;
  logic     a_known_q;
  logic     accept;
  logic     b_valid_q;
  logic     b_leave;

  assign sym_ready_o    = init_done_i && !a_valid_q && (!b_valid_q || b_leave);
  assign accept         = sym_valid_i && sym_ready_o;
  assign symtab_read_o  = accept && (sym_i.symbol < SYMBOL_W'(SYMTAB_DEPTH));
  assign symtab_index_o = sym_i.symbol[SYMBOL_IDX_W-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q <= 1'b0;
      a_known_q <= 1'b0;
    end else begin
      a_valid_q <= accept;
      if (accept) begin
        a_known_q <= sym_i.symbol < SYMBOL_W'(SYMTAB_DEPTH);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      a_req_q <= sym_i;
    end
  end

  // ===========================================================================
  // Stage B: symbol check and barrier
  // ===========================================================================

  sym_req_t                 b_req_q;
  logic                     b_skip_q;
  instr_t                   b_slot_q;
  logic        [PART_W-1:0] b_partition_q;
  logic                     barrier_ok;
  logic                     a_unknown;
  logic                     a_mismatch;
  look_phase_e              look_phase_q;
  logic                     look_done;

  assign a_unknown  = !a_known_q || !symtab_entry_i.valid
                   || (32'(symtab_entry_i.slot) >= INSTRUMENTS) || symtab_ue_i;
  assign a_mismatch = !a_req_q.host && (symtab_entry_i.partition != a_req_q.partition);

  // A request waits until every earlier token and host clear is processed
  assign barrier_ok = (b_req_q.token_seq == tokens_done_i) && !clear_pending_i;
  assign b_leave = b_valid_q && barrier_ok && (look_phase_q == LOOK_IDLE || look_done);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      b_skip_q  <= 1'b0;
    end else if (a_valid_q) begin
      b_valid_q <= 1'b1;
      b_skip_q  <= a_unknown || a_mismatch;
    end else if (b_leave) begin
      b_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (a_valid_q) begin
      b_req_q       <= a_req_q;
      b_slot_q      <= symtab_entry_i.slot;
      b_partition_q <= symtab_entry_i.partition;
    end
  end

  // ===========================================================================
  // Resolve slot
  // ===========================================================================

  sym_req_t                     look_req_q;
  logic                         look_skip_q;
  instr_t                       look_slot_q;
  logic         [  EPOCH_W-1:0] look_eff_q;
  look_source_e                 look_source_q;
  logic         [SCB_IDX_W-1:0] look_entry_q;
  logic         [SCB_IDX_W-1:0] look_ctx_id_q;
  logic                         look_same_q;
  logic                         look_push_q;
  logic                         look_ue_q;
  logic                         look_map_bad_q;
  logic                         look_row_bad_q;
  logic                         look_issue;
  logic                         look_host_clear;
  logic                         look_host_read;
  logic                         map_bad;
  logic                         row_bad;
  look_source_e                 resolved_source;
  logic         [SCB_IDX_W-1:0] resolved_entry;
  logic                         need_alloc;
  logic                         can_proceed;
  logic                         resolve_ok;
  logic                         allocate;
  logic                         same_now;
  logic                         prev_valid_q;
  instr_t                       prev_slot_q;
  logic                         prev_stale_q;
  logic         [  TRACK_W-1:0] track_count_q;

  assign look_issue = b_leave;
  assign look_host_clear = look_req_q.host && (look_req_q.host_op == HOST_OP_CLEAR);
  assign look_host_read = look_req_q.host && (look_req_q.host_op != HOST_OP_CLEAR);

  // Reads of the map and state row on entry, checked, and on a retry, not checked
  assign ram_read_o = (look_issue && !b_skip_q) || (look_phase_q == LOOK_READ);
  assign ram_check_o = look_phase_q != LOOK_READ;
  assign ram_index_o     = (look_phase_q == LOOK_READ) ? look_slot_q[ROW_ADDR_W-1:0]
                                                       : b_slot_q[ROW_ADDR_W-1:0];
  assign ram_pkt_id_o = (look_phase_q == LOOK_READ) ? look_req_q.pkt_id : b_req_q.pkt_id;

  // A bad map word or row found by the first read stays bad through the retries
  assign map_bad = map_bad_i || look_map_bad_q;
  assign row_bad = row_ue_i || look_row_bad_q;
  assign probe_o = map_entry_i;
  assign probe_slot_o = look_slot_q;

  // The youngest version is the newest entry if live, else the committed entry it superseded
  always_comb begin
    resolved_source = SRC_RAM;
    resolved_entry  = map_entry_i.newest;
    if (!map_bad) begin
      if (newest_spec_i) begin
        resolved_source = SRC_SPEC;
      end else if (newest_com_i) begin
        resolved_source = SRC_COM;
      end else if (older_com_i) begin
        resolved_source = SRC_COM;
        resolved_entry  = map_entry_i.committed;
      end
    end
  end

  // A lookup that lost its map word waits until every committed entry has
  // drained, so the state row it reads again is the newest committed version.
  assign same_now    = !look_req_q.host && prev_valid_q && (prev_slot_q == look_slot_q)
                    && (resolved_source == SRC_SPEC);
  assign need_alloc = !look_host_read && (resolved_source != SRC_SPEC);
  assign can_proceed = (look_host_read || (32'(track_count_q) < TRACK_DEPTH))
                    && (!need_alloc || !ring_full_i) && (!map_bad || ring_drained_i);
  assign resolve_ok = (look_phase_q == LOOK_RESOLVE) && (look_skip_q || can_proceed);
  assign allocate = resolve_ok && !look_skip_q && need_alloc;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      look_phase_q <= LOOK_IDLE;
    end else begin
      unique case (look_phase_q)
        LOOK_IDLE: begin
          if (look_issue) begin
            look_phase_q <= b_skip_q ? LOOK_DATA : LOOK_RESOLVE;
          end
        end
        LOOK_READ: begin
          look_phase_q <= LOOK_RESOLVE;
        end
        LOOK_RESOLVE: begin
          // Without room the row is read again, because a drain may pass it meanwhile
          look_phase_q <= resolve_ok ? LOOK_DATA : LOOK_READ;
        end
        LOOK_DATA: begin
          if (look_done) begin
            look_phase_q <= look_issue ? (b_skip_q ? LOOK_DATA : LOOK_RESOLVE) : LOOK_IDLE;
          end else if (scb_read_o) begin
            look_phase_q <= LOOK_SCB;
          end
        end
        LOOK_SCB: begin
          look_phase_q <= look_issue ? (b_skip_q ? LOOK_DATA : LOOK_RESOLVE) : LOOK_IDLE;
        end
        default: begin
          look_phase_q <= LOOK_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      look_map_bad_q <= 1'b0;
      look_row_bad_q <= 1'b0;
    end else if (look_issue) begin
      look_map_bad_q <= 1'b0;
      look_row_bad_q <= 1'b0;
    end else if (look_phase_q == LOOK_RESOLVE && !look_skip_q) begin
      look_map_bad_q <= map_bad;
      look_row_bad_q <= row_bad;
    end
  end

  assign epoch_partition_o = b_req_q.host ? b_partition_q : b_req_q.partition;

  // Flags that steer the lookup's later phases
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      look_skip_q   <= 1'b0;
      look_ue_q     <= 1'b0;
      look_same_q   <= 1'b0;
      look_push_q   <= 1'b0;
      look_source_q <= SRC_RAM;
    end else if (look_issue) begin
      look_skip_q <= b_skip_q;
      look_ue_q   <= 1'b0;
      look_same_q <= 1'b0;
      look_push_q <= 1'b0;
    end else if (resolve_ok && !look_skip_q) begin
      look_source_q <= resolved_source;
      look_same_q   <= same_now;
      look_push_q   <= !look_host_read;
      look_ue_q     <= map_bad && !look_req_q.host;
    end
  end

  always_ff @(posedge clk_i) begin
    if (look_issue) begin
      look_req_q  <= b_req_q;
      look_slot_q <= b_slot_q;
      look_eff_q  <= epoch_i + EPOCH_W'(!b_req_q.host && b_req_q.gapped);
    end else if (resolve_ok && !look_skip_q) begin
      look_entry_q  <= resolved_entry;
      look_ctx_id_q <= need_alloc ? tail_index_i : resolved_entry;
    end
  end

  // ===========================================================================
  // Map write and allocation
  // ===========================================================================

  assign map_write_o = allocate;
  assign map_write_index_o = look_slot_q[ROW_ADDR_W-1:0];
  assign map_write_entry_o = '{
      damaged: 1'b0,
      newest_valid: 1'b1,
      newest: tail_index_i,
      committed_valid: resolved_source == SRC_COM,
      committed: resolved_entry
    };

  assign alloc_o = allocate;
  assign alloc_slot_o = look_slot_q;
  assign alloc_clear_o = look_host_clear;
  assign alloc_lost_o = map_bad && !look_req_q.host;
  assign alloc_pkt_id_o = look_req_q.host ? '0 : look_req_q.pkt_id;

  assign state_hold_o = (look_phase_q == LOOK_RESOLVE)
                     || (look_phase_q == LOOK_DATA && look_source_q == SRC_RAM && !look_done);

  // ===========================================================================
  // Write-back tracker
  // ===========================================================================

  logic [TRACK_DEPTH-1:0][SCB_IDX_W-1:0] track_q;
  logic [    TRACK_W-1:0]                track_pending;
  logic                                  track_push;
  logic                                  track_pop;
  logic                                  rsp_load;

  always_comb begin
    track_pending = '0;
    for (int unsigned k = 0; k < TRACK_DEPTH; k++) begin
      if (TRACK_W'(k) < track_count_q && track_q[k] == look_entry_q) begin
        track_pending = track_pending + 1'b1;
      end
    end
  end

  assign track_pop  = wb_valid_i;
  assign track_push = rsp_load && look_push_q && !look_skip_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_count_q <= '0;
      track_q       <= '0;
    end else begin
      if (track_pop) begin
        for (int unsigned k = 0; k + 1 < TRACK_DEPTH; k++) begin
          track_q[k] <= track_q[k+1];
        end
      end
      if (track_push) begin
        track_q[track_count_q-TRACK_W'(track_pop)] <= look_ctx_id_q;
      end
      track_count_q <= track_count_q + TRACK_W'(track_push) - TRACK_W'(track_pop);
    end
  end

  // ===========================================================================
  // Response
  // ===========================================================================

  ctx_rsp_t rsp_q;
  logic     rsp_valid_q;
  logic     rsp_free;
  ctx_rsp_t rsp_next;
  logic     forward;
  logic     wait_writeback;

  assign rsp_free = !rsp_valid_q || rsp_ready_i;
  assign forward = wb_valid_i && (wb_ctx_id_i == look_entry_q) && (track_pending == 1);
  assign wait_writeback = (look_source_q == SRC_SPEC) && (track_pending != 0);

  // The SCB is read only when the response register is free next cycle
  assign scb_read_o = (look_phase_q == LOOK_DATA) && rsp_free && !look_skip_q && !look_same_q
                   && ((look_source_q == SRC_COM)
                    || (look_source_q == SRC_SPEC && !wait_writeback));
  assign scb_entry_o = look_entry_q;

  always_comb begin
    look_done = 1'b0;
    if (look_phase_q == LOOK_SCB) begin
      look_done = 1'b1;
    end else if (look_phase_q == LOOK_DATA && rsp_free) begin
      look_done = look_skip_q || look_same_q || (look_source_q == SRC_RAM)
               || (look_source_q == SRC_SPEC && wait_writeback && forward);
    end
  end

  assign rsp_load = look_done;

  always_comb begin
    context_t version;
    logic     poisoned;
    logic     ue;

    version  = row_ctx_i;
    poisoned = row_poison_i;
    ue       = row_bad || look_ue_q;
    if (look_phase_q == LOOK_SCB) begin
      version  = scb_ctx_i;
      poisoned = scb_poison_i;
      ue       = scb_ue_i || look_ue_q;
    end else if (look_source_q == SRC_SPEC) begin
      version  = wb_ctx_i;
      poisoned = 1'b0;
      ue       = look_ue_q;
    end

    // An unreadable or poisoned version reads empty with an epoch that never matches
    if (ue || poisoned) begin
      version       = '0;
      version.epoch = ~look_eff_q;
    end

    rsp_next            = '0;
    rsp_next.skip       = look_skip_q;
    rsp_next.ctx_id     = look_ctx_id_q;
    rsp_next.instrument = look_slot_q;
    rsp_next.symbol     = look_req_q.symbol[SYMBOL_IDX_W-1:0];
    rsp_next.msg_type   = look_req_q.msg_type;
    rsp_next.epoch_eff  = look_eff_q;
    if (!look_skip_q) begin
      if (look_same_q) begin
        rsp_next.same_as_prev = 1'b1;
        rsp_next.stale        = prev_stale_q;
      end else begin
        rsp_next.ctx           = version;
        rsp_next.stale         = version.epoch != look_eff_q;
        rsp_next.suppress_eval = ue;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else if (rsp_load) begin
      rsp_valid_q <= 1'b1;
    end else if (rsp_ready_i) begin
      rsp_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_load) begin
      rsp_q <= rsp_next;
    end
  end

  assign rsp_o       = rsp_q;
  assign rsp_valid_o = rsp_valid_q;

  // Staleness carried to a following message of the same instrument. A
  // snapshot refreshes it unless its evaluation was suppressed.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_valid_q <= 1'b0;
      prev_slot_q  <= '0;
      prev_stale_q <= 1'b0;
    end else if (token_valid_i) begin
      prev_valid_q <= 1'b0;
    end else if (rsp_load && look_req_q.host) begin
      prev_valid_q <= 1'b0;
    end else if (rsp_load && !look_skip_q) begin
      prev_valid_q <= 1'b1;
      prev_slot_q  <= look_slot_q;
      prev_stale_q <= rsp_next.stale && !(look_req_q.snapshot && !rsp_next.suppress_eval);
    end
  end

  // ===========================================================================
  // Host operations, counts and the SCB read fault
  // ===========================================================================

  assign host_read_done_o = rsp_load && look_host_read && !look_skip_q;
  assign host_skip_done_o = rsp_load && look_req_q.host && look_skip_q;
  assign host_op_read_o = look_host_read;
  assign host_result_o = rsp_next.ctx;
  assign host_result_valid_o = !rsp_next.suppress_eval;

  // The first lookup of a (packet, instrument) pair reads the row, and a host read
  assign count_read_o     = resolve_ok && !look_skip_q
                         && (look_host_read || (!look_req_q.host && resolved_source != SRC_SPEC));
  assign count_unknown_o = a_valid_q && !a_req_q.host && a_unknown;
  assign count_mismatch_o = a_valid_q && !a_req_q.host && !a_unknown && a_mismatch;

  always_comb begin
    scb_fault_o = '0;
    if (look_phase_q == LOOK_SCB && (scb_ce_i || scb_ue_i)) begin
      scb_fault_o.valid  = 1'b1;
      scb_fault_o.code   = scb_ue_i ? FAULT_ECC_UNCORRECTED : FAULT_ECC_CORRECTED;
      scb_fault_o.array  = FAULT_ARRAY_W'(ARR_SCB);
      scb_fault_o.index  = FAULT_INDEX_W'(look_slot_q);
      scb_fault_o.pkt_id = look_req_q.pkt_id;
    end
  end

  // Stage B reads the partition, the gap flag and the token count. The last
  // stage keeps the whole request, and the context manager proof reads its
  // token count.
  logic unused_request;
  assign unused_request = ^{look_req_q.partition, look_req_q.gapped, look_req_q.token_seq};

  assign busy_o = a_valid_q || b_valid_q || (look_phase_q != LOOK_IDLE) || rsp_valid_q
               || (track_count_q != '0);

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SGB_ASSERT(response_held, rsp_valid_o && !rsp_ready_i |=> rsp_valid_o && $stable(rsp_o))
  `SGB_ASSERT(writeback_expected, wb_valid_i |-> track_count_q != '0)
  `SGB_ASSERT(writeback_in_order, wb_valid_i |-> track_q[0] == wb_ctx_id_i)
  `SGB_ASSERT(token_after_writebacks, token_valid_i |-> track_count_q == '0)
  `SGB_ASSERT(tracker_bound, 32'(track_count_q) <= TRACK_DEPTH)
  `SGB_ASSERT(same_needs_speculative, resolve_ok && same_now |-> resolved_source == SRC_SPEC)
  `SGB_ASSERT(
    host_between_packets,
    resolve_ok && look_req_q.host && !look_skip_q && !map_bad |-> resolved_source != SRC_SPEC)
  `SGB_ASSERT(bad_map_waits_for_drain, allocate && map_bad |-> ring_drained_i)
  `SGB_ASSERT(scb_read_only_in_data, scb_read_o |-> look_phase_q == LOOK_DATA)
  `SGB_ASSERT_KNOWN(response_valid_known, rsp_valid_o)
  `SGB_ASSERT_KNOWN(request_valid_known, sym_valid_i)

endmodule
