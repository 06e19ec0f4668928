// =============================================================================
// sgb_context_props.sv : speculation, commit and drain of the context manager
// =============================================================================

module sgb_context_props
  import sgb_pkg::*;
  import sgb_context_pkg::*;
#(
  parameter  int unsigned INSTRUMENTS  = 1024,
  parameter  int unsigned RING_ENTRIES = SCB_ENTRIES,
  localparam int unsigned ROW_ADDR_W   = (INSTRUMENTS > 1) ? $clog2(INSTRUMENTS) : 1,
  localparam int unsigned ENTRY_W      = (RING_ENTRIES > 1) ? $clog2(RING_ENTRIES) : 1
) (
  input logic clk_i,
  input logic rst_ni,

  input sym_req_t sym_i,
  input logic     sym_valid_i,
  input logic     sym_ready_o,

  input ctx_rsp_t rsp_o,
  input logic     rsp_valid_o,
  input logic     rsp_ready_i,

  input ctx_wb_t wb_i,
  input logic    wb_valid_i,

  input ctx_token_t token_i,
  input logic       token_valid_i,

  input reg_req_t    reg_req_i,
  input ecc_inject_t ecc_inject_i,

  input logic                   init_done,
  input logic                   alloc,
  input instr_t                 alloc_slot,
  input logic                   alloc_clear,
  input logic                   alloc_lost,
  input logic [  SCB_IDX_W-1:0] tail_index,
  input logic                   ring_full,
  input logic [TOKEN_SEQ_W-1:0] tokens_done,
  input logic                   clear_pending,
  input logic                   scb_read,
  input logic [  SCB_IDX_W-1:0] scb_entry,
  input logic                   state_write,
  input logic [ ROW_ADDR_W-1:0] state_write_index,
  input logic                   state_write_grant,
  input logic                   drain_done,

  // Free choices, left open in the proof
  input logic close_i
);

  `include "sgb_formal.svh"

`SGB_FORMAL_START

  localparam int unsigned OWED_DEPTH = 4;
  localparam int unsigned OWED_W = $clog2(OWED_DEPTH + 1);
  localparam int unsigned OPEN_W = 3;

  // ===========================================================================
  // Design state
  // ===========================================================================

  typedef logic [ENTRY_W:0] pointer_t;
  typedef logic [ENTRY_W-1:0] entry_t;

  pointer_t                     head_q;
  pointer_t                     commit_q;
  pointer_t                     tail_q;
  entry_t                       head_index;
  pointer_t                     committed_len;
  pointer_t                     ring_len;
  logic                         drain_step;
  logic                         clear_commit;
  look_phase_e                  look_phase;
  logic                         resolve_ok;
  logic                         look_skip;
  instr_t                       look_slot;
  look_source_e                 resolved_source;
  logic         [SCB_IDX_W-1:0] resolved_entry;
  logic                         look_map_bad;
  logic                         rsp_load;
  logic                         rsp_push;

  assign head_q          = u_ring.head_q;
  assign commit_q        = u_ring.commit_q;
  assign tail_q          = u_ring.tail_q;
  assign head_index      = u_ring.head_index;
  assign committed_len   = u_ring.committed_len;
  assign ring_len        = u_ring.ring_len;
  assign drain_step      = u_ring.drain_skip || u_ring.drain_done;
  assign clear_commit    = u_ring.clear_commit;
  assign look_phase      = u_lookup.look_phase_q;
  assign resolve_ok      = u_lookup.resolve_ok;
  assign look_skip       = u_lookup.look_skip_q;
  assign look_slot       = u_lookup.look_slot_q;
  assign resolved_source = u_lookup.resolved_source;
  assign resolved_entry  = u_lookup.resolved_entry;
  assign look_map_bad    = u_lookup.map_bad;
  assign rsp_load        = u_lookup.rsp_load;

  // The response in the register owes a write-back unless skipped or a host read
  assign rsp_push        = u_lookup.look_push_q && !u_lookup.look_skip_q;

  // Entry names carry SCB_IDX_W bits, of which the ring uses the low ENTRY_W
  function automatic entry_t entry(logic [SCB_IDX_W-1:0] name);
    return name[ENTRY_W-1:0];
  endfunction

  function automatic instr_t owner(logic [SCB_IDX_W-1:0] name);
    return u_ring.meta_slot_q[entry(name)];
  endfunction

  function automatic logic speculative(logic [SCB_IDX_W-1:0] name);
    entry_t offset;
    offset = entry(name) - head_index;
    return ({1'b0, offset} >= committed_len) && ({1'b0, offset} < ring_len);
  endfunction

  function automatic logic committed(logic [SCB_IDX_W-1:0] name);
    entry_t offset;
    offset = entry(name) - head_index;
    return {1'b0, offset} < committed_len;
  endfunction

  // ===========================================================================
  // Extractor and feature unit
  // ===========================================================================

  // The extractor closes a packet by passing its token, and numbers each
  // request by the tokens passed before it. At most one closed packet waits
  // for its token here. A host operation comes before the first message of a
  // packet.
  logic [TOKEN_SEQ_W-1:0] seq_q;
  logic                   closed;
  logic                   messages_q;
  logic                   accept;
  logic                   take;
  logic                   close;
  logic [     OPEN_W-1:0] open_old_q;
  logic [     OPEN_W-1:0] open_new_q;

  assign closed = seq_q != tokens_done;
  assign accept = sym_valid_i && sym_ready_o;
  assign take   = rsp_valid_o && rsp_ready_i;
  assign close  = close_i && !closed;

  // Requests whose responses are not yet taken, of the packet that the next
  // token ends (old) and of the one after it (new)
  logic [OPEN_W-1:0] open_old;
  logic [OPEN_W-1:0] open_new;

  always_comb begin
    open_old = open_old_q;
    open_new = open_new_q;
    if (accept && closed) begin
      open_new = open_new + 1'b1;
    end else if (accept) begin
      open_old = open_old + 1'b1;
    end
    if (take) begin
      open_old = open_old - 1'b1;
    end
    if (token_valid_i) begin
      open_old = open_new;
      open_new = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_q      <= '0;
      messages_q <= 1'b0;
      open_old_q <= '0;
      open_new_q <= '0;
    end else begin
      open_old_q <= open_old;
      open_new_q <= open_new;
      if (close) begin
        seq_q      <= seq_q + 1'b1;
        messages_q <= 1'b0;
      end else if (accept && !sym_i.host) begin
        messages_q <= 1'b1;
      end
    end
  end

  // Write-backs owed for taken responses, in order
  logic   [OWED_DEPTH-1:0][SCB_IDX_W-1:0] owed_entry_q;
  instr_t [OWED_DEPTH-1:0]                owed_slot_q;
  logic   [    OWED_W-1:0]                owed_count_q;
  logic                                   owe;
  logic                                   rsp_push_q;

  assign owe = take && rsp_push_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_push_q   <= 1'b0;
      owed_count_q <= '0;
      owed_entry_q <= '0;
      owed_slot_q  <= '0;
    end else begin
      if (rsp_load) begin
        rsp_push_q <= rsp_push;
      end
      if (wb_valid_i) begin
        for (int unsigned k = 0; k + 1 < OWED_DEPTH; k++) begin
          owed_entry_q[k] <= owed_entry_q[k+1];
          owed_slot_q[k]  <= owed_slot_q[k+1];
        end
      end
      if (owe) begin
        owed_entry_q[owed_count_q-OWED_W'(wb_valid_i)] <= rsp_o.ctx_id;
        owed_slot_q[owed_count_q-OWED_W'(wb_valid_i)]  <= rsp_o.instrument;
      end
      owed_count_q <= owed_count_q + OWED_W'(owe) - OWED_W'(wb_valid_i);
    end
  end

  // The extractor model stands in for the real one only in the proof
`ifdef FORMAL
  `SGB_ENV(env_request_numbered, !sym_valid_i || (sym_i.token_seq == seq_q))
  `SGB_ENV(env_host_between_packets, !(sym_valid_i && sym_i.host) || !messages_q)
  `SGB_ENV(env_token_after_packet,
           !token_valid_i || (closed && (open_old_q == '0) && (owed_count_q == '0)))
  `SGB_ENV(env_no_injection, !ecc_inject_i.arm)
  `SGB_ENV(env_no_register_access, reg_req_i == '0)
`else
  logic unused_environment;
  assign unused_environment = ^{open_old_q, open_new_q, messages_q, reg_req_i, ecc_inject_i};
`endif
  `SGB_ENV(env_token_ready, !token_valid_i || init_done)
  `SGB_ENV(env_token_after_writebacks, !token_valid_i || (owed_count_q == '0))
  `SGB_ENV(env_lost_on_abort, !(token_valid_i && token_i.lost) || !token_i.commit)
  `SGB_ENV(env_writeback_owed,
           !wb_valid_i || ((owed_count_q != '0) && (wb_i.ctx_id == owed_entry_q[0])
                           && (wb_i.instrument == owed_slot_q[0])))

  // ===========================================================================
  // Watched entries and instrument
  // ===========================================================================

  // The proof starts these registers free and holds them, so every pair of
  // entries and every instrument is watched
  logic [1:0][SCB_IDX_W-1:0] watch_entry_q;

  instr_t                    watch_slot_q;

  // A simulation watches an instrument that is allocated into an empty ring,
  // when no version of any instrument is in flight
  instr_t watch_slot;
  logic   watch_switch;

  always_ff @(posedge clk_i) begin
`ifdef FORMAL
    watch_entry_q <= watch_entry_q;
    watch_slot_q  <= watch_slot_q;
`else
    if (!rst_ni) begin
      watch_entry_q[0] <= SCB_IDX_W'($urandom_range(0, RING_ENTRIES - 1));
      watch_entry_q[1] <= SCB_IDX_W'($urandom_range(0, RING_ENTRIES - 1));
      watch_slot_q     <= instr_t'($urandom_range(0, INSTRUMENTS - 1));
    end else begin
      watch_slot_q <= watch_slot;
    end
`endif
  end

`ifdef FORMAL
  assign watch_switch = 1'b0;
`else
  logic switch_draw;

  always_ff @(posedge clk_i) switch_draw <= 1'($urandom);

  assign watch_switch = alloc && (head_q == tail_q) && switch_draw;
`endif

  assign watch_slot = watch_switch ? alloc_slot : watch_slot_q;

  // ===========================================================================
  // At most one speculative version
  // ===========================================================================

  // An entry opened on a lost map word supersedes the version that the lookup
  // could not find, so it is left out
  logic   [1:0] watch_spec;
  logic   [1:0] watch_lost_q;
  instr_t [1:0] watch_owner;

  for (genvar k = 0; k < 2; k++) begin : g_watch
    assign watch_spec[k]  = speculative(watch_entry_q[k]);
    assign watch_owner[k] = owner(watch_entry_q[k]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        watch_lost_q[k] <= 1'b0;
      end else if (alloc && (tail_index == watch_entry_q[k])) begin
        watch_lost_q[k] <= alloc_lost;
      end
    end
  end

  `SGB_PROVE(one_speculative_version,
             !((watch_entry_q[0] != watch_entry_q[1]) && (&watch_spec) && !(|watch_lost_q)
               && (watch_owner[0] == watch_owner[1])))

  // ===========================================================================
  // Commit and abort
  // ===========================================================================

  // Every speculative entry is committed by a commit and released by an abort,
  // in the cycle after the token. A host clear commits on its write-back.
  logic token_q;
  logic clear_commit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      token_q        <= 1'b0;
      clear_commit_q <= 1'b0;
    end else begin
      token_q        <= token_valid_i;
      clear_commit_q <= clear_commit;
    end
  end

  `SGB_PROVE(token_ends_speculation, !(token_q || clear_commit_q) || (commit_q == tail_q))
  `SGB_PROVE(no_allocation_at_token, !(token_valid_i && alloc))
  `SGB_PROVE(ring_bound, (32'(ring_len) <= RING_ENTRIES) && (committed_len <= ring_len))

  // ===========================================================================
  // Youngest version of the watched instrument
  // ===========================================================================

  // Shadow of the versions in flight: the speculative entry of the open packet
  // and the youngest committed entry not yet drained. Without either, the
  // state row is the youngest.
  logic                 spec_valid_q;
  logic [SCB_IDX_W-1:0] spec_entry_q;
  logic                 com_valid_q;
  logic [SCB_IDX_W-1:0] com_entry_q;
  logic                 commit_now;

  assign commit_now = (token_valid_i && token_i.commit) || clear_commit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spec_valid_q <= 1'b0;
      spec_entry_q <= '0;
      com_valid_q  <= 1'b0;
      com_entry_q  <= '0;
    end else begin
      if (drain_step && (head_index == com_entry_q)) begin
        com_valid_q <= 1'b0;
      end
      if (commit_now && spec_valid_q) begin
        com_valid_q <= 1'b1;
        com_entry_q <= spec_entry_q;
      end
      if (token_valid_i || clear_commit) begin
        spec_valid_q <= 1'b0;
      end
      if (alloc && (alloc_slot == watch_slot)) begin
        spec_valid_q <= 1'b1;
        spec_entry_q <= tail_index;
      end
    end
  end

  look_source_e         expected_source;
  logic [SCB_IDX_W-1:0] expected_entry;
  logic                 resolve_watched;

  assign expected_source = spec_valid_q ? SRC_SPEC : (com_valid_q ? SRC_COM : SRC_RAM);
  assign expected_entry  = spec_valid_q ? spec_entry_q : com_entry_q;
  assign resolve_watched = resolve_ok && !look_skip && !look_map_bad && (look_slot == watch_slot_q);

  `SGB_PROVE(lookup_finds_youngest,
             !resolve_watched || ((resolved_source == expected_source)
                                  && ((expected_source == SRC_RAM)
                                      || (resolved_entry == expected_entry))))

  // A speculative version still owed by the feature unit is taken from its
  // last write-back as it arrives, never read early from the SCB
  logic [SCB_IDX_W-1:0] look_entry;
  logic [ OWED_DEPTH:0] owed_for_look;
  logic [   OWED_W-1:0] owed_for_look_count;

  assign look_entry = u_lookup.look_entry_q;

  always_comb begin
    owed_for_look = '0;
    for (int unsigned k = 0; k < OWED_DEPTH; k++) begin
      owed_for_look[k] = (OWED_W'(k) < owed_count_q) && (owed_entry_q[k] == look_entry);
    end
    owed_for_look[OWED_DEPTH] = rsp_valid_o && rsp_push_q && (rsp_o.ctx_id == look_entry);
    owed_for_look_count = '0;
    for (int unsigned k = 0; k <= OWED_DEPTH; k++) begin
      owed_for_look_count = owed_for_look_count + OWED_W'(owed_for_look[k]);
    end
  end

  `SGB_PROVE(read_after_writebacks,
             !(scb_read && (u_lookup.look_source_q == SRC_SPEC)) || (owed_for_look == '0))
  `SGB_PROVE(forward_last_writeback,
             !(rsp_load && (look_phase == LOOK_DATA) && !look_skip && !u_lookup.look_same_q
               && (u_lookup.look_source_q == SRC_SPEC))
             || (wb_valid_i && (wb_i.ctx_id == look_entry) && (owed_for_look_count == OWED_W'(1))
                 && owed_for_look[0]))


  // ===========================================================================
  // State rows
  // ===========================================================================

  // A corrected write-back or poisoned rewrite of a row never survives a drain
  // write to the row after its read, so a committed version is never
  // overwritten by an older one
  logic row_written_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_written_q <= 1'b0;
    end else if (u_state.fix_capture) begin
      row_written_q <= 1'b0;
    end else if (u_state.write_go && (u_state.write_index_i == u_state.fix_index_q)) begin
      row_written_q <= 1'b1;
    end
  end

  `SGB_PROVE(row_rewrite_current, !(u_state.fix_valid_q && row_written_q))
  `SGB_PROVE(drain_writes_owner,
             !state_write || (state_write_index == u_ring.meta_slot_q[head_index][ROW_ADDR_W-1:0]))

  // ===========================================================================
  // Bounds
  // ===========================================================================

  // A lookup takes at most LOOK_BOUND cycles of its own from stage B to its
  // response. Cycles spent waiting for room in the ring or the tracker, for a
  // map retry, for the response register or for a write-back still in flight
  // are not counted, because the neighbours decide them.
  localparam int unsigned LOOK_BOUND = 3;
  localparam int unsigned DRAIN_BOUND = 3;
  localparam int unsigned BOUND_W = 4;

  logic               look_held;
  logic               look_counted;
  logic [BOUND_W-1:0] look_cycles_q;
  logic [BOUND_W-1:0] look_cycles;

  assign look_held    = (look_phase == LOOK_READ)
                     || ((look_phase == LOOK_RESOLVE) && !look_skip && !u_lookup.can_proceed)
                     || ((look_phase == LOOK_DATA) && !u_lookup.rsp_free)
                     || ((look_phase == LOOK_DATA) && (u_lookup.look_source_q == SRC_SPEC)
                         && !look_skip && !u_lookup.look_same_q && u_lookup.wait_writeback
                         && !u_lookup.forward);
  assign look_counted = (look_phase != LOOK_IDLE) && !look_held;
  assign look_cycles  = look_cycles_q + BOUND_W'(look_counted);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      look_cycles_q <= '0;
    end else if (rsp_load) begin
      look_cycles_q <= '0;
    end else begin
      look_cycles_q <= look_cycles;
    end
  end

  `SGB_PROVE(lookup_bound, 32'(look_cycles) <= LOOK_BOUND)
  `SGB_PROVE(lookup_idle_uncounted, (look_phase != LOOK_IDLE) || (look_cycles_q == '0))

  `SGB_PROVE(lookup_cycles_by_phase,
             (((look_phase != LOOK_IDLE) && (look_phase != LOOK_READ)
               && (look_phase != LOOK_RESOLVE)) || (look_cycles_q == '0))
             && ((look_phase != LOOK_DATA) || (look_cycles_q == BOUND_W'(!look_skip)))
             && ((look_phase != LOOK_SCB) || (look_cycles_q == BOUND_W'(2))))

  // A committed entry at the ring head takes at most DRAIN_BOUND cycles of its
  // own to reach the state RAM. Cycles in which the lookup holds the SCB read
  // port or the state RAM port, or a corrected write-back holds the state RAM
  // port, are not counted. The lookup never takes either port in two cycles
  // running, so without corrected write-backs each port costs at most one
  // cycle more.
  logic               drain_held;
  logic               drain_counted;
  logic               scb_read_q;
  logic               row_read_q;
  logic [BOUND_W-1:0] drain_cycles_q;
  logic [BOUND_W-1:0] drain_cycles;
  drain_phase_e       drain_phase;

  assign drain_phase   = u_ring.u_drain.phase_q;
  assign drain_held    = ((drain_phase == DRAIN_IDLE) && u_ring.u_drain.port_busy_i
                          && u_ring.u_drain.modified_i)
                      || ((drain_phase == DRAIN_WRITE) && !state_write_grant);
  assign drain_counted = (committed_len != '0) && !drain_held;
  assign drain_cycles  = drain_cycles_q + BOUND_W'(drain_counted);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scb_read_q     <= 1'b0;
      row_read_q     <= 1'b0;
      drain_cycles_q <= '0;
    end else begin
      scb_read_q <= scb_read;
      row_read_q <= u_lookup.ram_read_o;
      if (drain_step || (committed_len == '0)) begin
        drain_cycles_q <= '0;
      end else begin
        drain_cycles_q <= drain_cycles;
      end
    end
  end

  `SGB_PROVE(drain_bound, 32'(drain_cycles) <= DRAIN_BOUND)
  `SGB_PROVE(drain_cycles_by_phase,
             ((drain_phase != DRAIN_IDLE) || (drain_cycles_q == '0))
             && ((drain_phase != DRAIN_CAPTURE) || (drain_cycles_q == BOUND_W'(1)))
             && ((drain_phase != DRAIN_WRITE) || (drain_cycles_q == BOUND_W'(2))))
  `SGB_PROVE(scb_port_shared, !(scb_read_q && scb_read))
  `SGB_PROVE(state_port_shared, !(row_read_q && u_lookup.ram_read_o))
  `SGB_PROVE(scb_read_then_word, !scb_read_q || (look_phase == LOOK_SCB))
  `SGB_PROVE(row_read_then_resolve, !row_read_q || (look_phase == LOOK_RESOLVE))

  // ===========================================================================
  // Reach
  // ===========================================================================

  `SGB_REACH(reach_resolve_speculative,
             resolve_ok && !look_skip && (resolved_source == SRC_SPEC) && !u_lookup.same_now)
  `SGB_REACH(reach_resolve_committed, resolve_ok && !look_skip && (resolved_source == SRC_COM))
  `SGB_REACH(reach_forward, rsp_load && u_lookup.forward)
  `SGB_REACH(reach_commit, token_valid_i && token_i.commit && (tail_q != commit_q))
  `SGB_REACH(reach_abort, token_valid_i && !token_i.commit && (tail_q != commit_q))
  `SGB_REACH(reach_drain_write, drain_done)

  // A wrap of the ring and the drain of a whole commit of two entries or more
  pointer_t commit_size_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_size_q <= '0;
    end else if (token_valid_i && token_i.commit) begin
      commit_size_q <= pointer_t'(tail_q - commit_q);
    end
  end

  `SGB_REACH(reach_ring_wrap, alloc && (32'(tail_q) == RING_ENTRIES))
  `SGB_REACH(reach_commit_drained,
             drain_done && (committed_len == pointer_t'(1)) && (head_q != commit_q)
             && (commit_size_q >= pointer_t'(2)) && (tail_q == commit_q))

  // ===========================================================================
  // Inductive strengthening
  // ===========================================================================

  // Live entries belong to instruments below INSTRUMENTS
  for (genvar k = 0; k < 2; k++) begin : g_owner_range
    `SGB_PROVE(watched_owner_in_range,
               !(watch_spec[k] || committed(watch_entry_q[k]))
               || (32'(watch_owner[k]) < INSTRUMENTS))
  end
  `SGB_PROVE(lookup_slot_in_range,
             (look_phase == LOOK_IDLE) || look_skip || (32'(look_slot) < INSTRUMENTS))

  `SGB_PROVE(request_slot_in_range,
             !u_lookup.b_valid_q || u_lookup.b_skip_q || (32'(u_lookup.b_slot_q) < INSTRUMENTS))

  // The drain works only on committed entries, and a speculative host clear
  // entry holds the clear open
  logic open_clear_entry;

  always_comb begin
    open_clear_entry = 1'b0;
    for (int unsigned e = 0; e < RING_ENTRIES; e++) begin
      if (u_ring.meta_host_q[e] && speculative(SCB_IDX_W'(e))) begin
        open_clear_entry = 1'b1;
      end
    end
  end

  `SGB_PROVE(drain_only_committed,
             (u_ring.u_drain.phase_q == DRAIN_IDLE) || (committed_len != '0))
  `SGB_PROVE(clear_entry_pending, !open_clear_entry || clear_pending)
  // The extractor model counts the requests in flight only in the proof
`ifdef FORMAL
  `SGB_PROVE(clear_pending_owed,
             !clear_pending || (open_old_q != '0) || (owed_count_q != '0))
`endif
  // A pending host clear is the only speculative entry and the only write-back
  // on its way
  logic pending_look;
  logic pending_rsp;

  assign pending_look = ((look_phase == LOOK_DATA) || (look_phase == LOOK_SCB)) && !look_skip
                     && u_lookup.look_push_q;
  assign pending_rsp  = rsp_valid_o && rsp_push_q;

  `SGB_PROVE(clear_alone_in_ring,
             !clear_pending || ((pointer_t'(tail_q - commit_q) == pointer_t'(1))
                                && u_ring.meta_host_q[commit_q[ENTRY_W-1:0]]))
  `SGB_PROVE(clear_one_writeback,
             !clear_pending
             || (((32'(owed_count_q) + 32'(pending_rsp) + 32'(pending_look)) == 1)
                 && (!pending_rsp || u_ring.meta_host_q[entry(rsp_o.ctx_id)])
                 && ((owed_count_q == '0) || u_ring.meta_host_q[entry(owed_entry_q[0])])))
  // A host operation finds no speculative entry and no write-back on its way
  `SGB_PROVE(host_lookup_between_packets,
             !(((look_phase == LOOK_READ) || (look_phase == LOOK_RESOLVE)) && !look_skip
               && u_lookup.look_req_q.host)
             || ((tail_q == commit_q) && !clear_pending && (owed_count_q == '0) && !pending_rsp))
  `SGB_PROVE(clear_alone,
             !clear_pending || (look_phase == LOOK_IDLE)
             || (u_lookup.look_req_q.host && (u_lookup.look_req_q.host_op == HOST_OP_CLEAR)
                 && ((look_phase == LOOK_DATA) || (look_phase == LOOK_SCB))))

  // The extractor and the feature unit agree with the tracker
  logic [OWED_DEPTH-1:0] tracked_owed;

  for (genvar k = 0; k < OWED_DEPTH; k++) begin : g_tracked
    assign tracked_owed[k] = (OWED_W'(k) >= owed_count_q)
                          || (u_lookup.track_q[k] == owed_entry_q[k]);
  end

  // Owed write-backs go to speculative entries of their own instruments
  logic [OWED_DEPTH-1:0] owed_live;

  for (genvar k = 0; k < OWED_DEPTH; k++) begin : g_owed_live
    assign owed_live[k] = (OWED_W'(k) >= owed_count_q)
                       || (speculative(owed_entry_q[k])
                           && (owner(owed_entry_q[k]) == owed_slot_q[k]));
  end

  `SGB_PROVE(owed_speculative,
             (&owed_live)
             && (!(rsp_valid_o && rsp_push_q) || (speculative(rsp_o.ctx_id)
                                                  && (owner(rsp_o.ctx_id)
                                                      == rsp_o.instrument))))
  `SGB_PROVE(lookup_entry_speculative,
             !(((look_phase == LOOK_DATA) || (look_phase == LOOK_SCB)) && !look_skip
               && u_lookup.look_push_q)
             || (speculative(u_lookup.look_ctx_id_q)
                 && (owner(u_lookup.look_ctx_id_q) == look_slot)))
  `SGB_PROVE(drain_phase_known, u_ring.u_drain.phase_q != 2'd3)
  `SGB_PROVE(skip_never_resolves,
             !look_skip || ((look_phase != LOOK_READ) && (look_phase != LOOK_RESOLVE)))
  `SGB_PROVE(lookup_source_known,
             !(((look_phase == LOOK_DATA) || (look_phase == LOOK_SCB)) && !look_skip)
             || (u_lookup.look_source_q != 2'd3))

  `SGB_PROVE(tracker_mirrors_owed,
             (u_lookup.track_count_q == (owed_count_q + OWED_W'(rsp_valid_o && rsp_push_q)))
             && (&tracked_owed)
             && (!(rsp_valid_o && rsp_push_q) || (u_lookup.track_q[owed_count_q] == rsp_o.ctx_id)))

`ifdef FORMAL
  // Requests in flight, each numbered by the token count at its acceptance
  logic            look_active;
  logic            a_old;
  logic            b_old;
  logic [OPEN_W-1:0] held_old;
  logic [OPEN_W-1:0] held_new;

  assign look_active = look_phase != LOOK_IDLE;
  assign a_old = u_lookup.a_valid_q && (u_lookup.a_req_q.token_seq == tokens_done);
  assign b_old = u_lookup.b_valid_q && (u_lookup.b_req_q.token_seq == tokens_done);
  assign held_old = OPEN_W'(a_old) + OPEN_W'(b_old) + OPEN_W'(look_active) + OPEN_W'(rsp_valid_o);
  assign held_new = OPEN_W'(u_lookup.a_valid_q && !a_old) + OPEN_W'(u_lookup.b_valid_q && !b_old);

  // Nothing moves before initialization
  `SGB_PROVE(idle_before_init,
             init_done || (!u_lookup.a_valid_q && !u_lookup.b_valid_q && !look_active
                           && !rsp_valid_o && (head_q == tail_q) && (commit_q == tail_q)
                           && !clear_pending && (owed_count_q == '0)
                           && (u_lookup.track_count_q == '0) && (open_old_q == '0)
                           && (open_new_q == '0)
                           && (u_ring.u_drain.phase_q == DRAIN_IDLE)))

  `SGB_PROVE(one_closed_packet, (TOKEN_SEQ_W'(seq_q - tokens_done) <= 1))
  `SGB_PROVE(requests_numbered,
             (!u_lookup.a_valid_q || (u_lookup.a_req_q.token_seq == tokens_done)
              || (u_lookup.a_req_q.token_seq == seq_q))
             && (!u_lookup.b_valid_q || (u_lookup.b_req_q.token_seq == tokens_done)
                 || (u_lookup.b_req_q.token_seq == seq_q))
             && (!(u_lookup.b_valid_q && !b_old && u_lookup.a_valid_q) || !a_old)
             && (!look_active || (u_lookup.look_req_q.token_seq == tokens_done)))
  `SGB_PROVE(requests_counted, (open_old_q == held_old) && (open_new_q == held_new))
  `SGB_PROVE(host_request_between_packets,
             !(u_lookup.b_valid_q && !u_lookup.b_skip_q && u_lookup.b_req_q.host
               && (u_lookup.b_req_q.token_seq == tokens_done) && !clear_pending)
             || ((tail_q == commit_q) && (owed_count_q == '0) && !pending_rsp && !pending_look))
  // Nothing of the open packet runs ahead of its host operations, so until
  // its first message and behind a host request no entry is speculative
  logic ahead_quiet;
  logic open_quiet;
  logic a_message_new;
  logic b_message_new;
  logic a_host_old;
  logic b_host_old;

  assign ahead_quiet   = (tail_q == commit_q) && (owed_count_q == '0) && !pending_rsp
                      && !pending_look && !(look_active && !u_lookup.look_req_q.host);
  assign open_quiet    = (seq_q == tokens_done) && !messages_q;
  assign a_message_new = u_lookup.a_valid_q && !u_lookup.a_req_q.host
                      && (u_lookup.a_req_q.token_seq == seq_q);
  assign b_message_new = u_lookup.b_valid_q && !u_lookup.b_req_q.host
                      && (u_lookup.b_req_q.token_seq == seq_q);
  assign a_host_old    = a_old && u_lookup.a_req_q.host;
  assign b_host_old    = b_old && u_lookup.b_req_q.host;

  `SGB_PROVE(messages_counted, messages_q || (!a_message_new && !b_message_new))
  `SGB_PROVE(host_before_messages,
             !(u_lookup.a_valid_q && u_lookup.a_req_q.host && u_lookup.b_valid_q
               && !u_lookup.b_req_q.host
               && (u_lookup.a_req_q.token_seq == u_lookup.b_req_q.token_seq)))
  `SGB_PROVE(open_packet_quiet, !open_quiet || clear_pending || ahead_quiet)
  `SGB_PROVE(host_request_first, !(a_host_old || b_host_old) || clear_pending || ahead_quiet)
  `SGB_PROVE(owed_bound, 32'(owed_count_q) <= OWED_DEPTH)
  `SGB_PROVE(track_bound, (32'(u_lookup.track_count_q) + 32'(pending_look)) <= OWED_DEPTH)
`endif

`ifdef FORMAL
  // The map words are clean, as no error is injected, and each speculative
  // entry is its instrument's newest
  logic       [ MAP_CODE_W-1:0] map_code [INSTRUMENTS];
  map_entry_t [INSTRUMENTS-1:0] map_word;
  logic       [INSTRUMENTS-1:0] map_clean;

  for (genvar i = 0; i < INSTRUMENTS; i++) begin : g_map
    logic map_ce;
    logic map_ue;

    assign map_code[i] = u_map.u_ram.g_exact.mem_q[i];

    sgb_secded_dec #(
      .DATA_W(MAP_ENTRY_W)
    ) u_dec (
      .code_i(map_code[i]),
      .data_o(map_word[i]),
      .ce_o  (map_ce),
      .ue_o  (map_ue)
    );

    assign map_clean[i] = !map_ce && !map_ue && !map_word[i].damaged;
  end

  `SGB_PROVE(nothing_lost, !(|watch_lost_q) && !u_lookup.look_map_bad_q && !(alloc && alloc_lost))
  logic [INSTRUMENTS-1:0] map_written;

  for (genvar i = 0; i < INSTRUMENTS; i++) begin : g_written
    assign map_written[i] = u_map.init_done || (ROW_ADDR_W'(i) < u_map.init_index);
  end

  `SGB_PROVE(map_words_clean, ((map_clean | ~map_written) == '1) && !u_map.fix_valid_q)

  // Map words name entries of the ring only
  logic [INSTRUMENTS-1:0] map_in_ring;

  for (genvar i = 0; i < INSTRUMENTS; i++) begin : g_in_ring
    assign map_in_ring[i] = !map_written[i]
                         || ((32'(map_word[i].newest) < RING_ENTRIES)
                             && (32'(map_word[i].committed) < RING_ENTRIES));
  end

  `SGB_PROVE(map_names_in_ring, &map_in_ring)

  for (genvar k = 0; k < 2; k++) begin : g_map_names
    map_entry_t owner_word;
    assign owner_word = map_word[watch_owner[k][ROW_ADDR_W-1:0]];
    `SGB_PROVE(map_names_speculative,
               !watch_spec[k]
               || (owner_word.newest_valid && (owner_word.newest == watch_entry_q[k])))
  end

  // The map word a lookup resolves on is the stored one
  `SGB_PROVE(map_read_current,
             (look_phase != LOOK_RESOLVE) || look_skip
             || (u_map.ram_rcode == map_code[look_slot[ROW_ADDR_W-1:0]]))
`endif

`ifdef FORMAL
  // The shadow agrees with the ring and the map word of the instrument
  map_entry_t           watch_word;
  entry_t               com_offset;
  logic                 newest_live;
  logic                 older_live;

  function automatic logic live_for(logic [SCB_IDX_W-1:0] index, instr_t slot);
    return (speculative(index) || committed(index)) && (owner(index) == slot);
  endfunction

  assign watch_word  = map_word[watch_slot_q[ROW_ADDR_W-1:0]];
  assign com_offset  = entry(com_entry_q) - head_index;
  assign newest_live = watch_word.newest_valid && live_for(watch_word.newest, watch_slot_q);
  assign older_live  = watch_word.committed_valid && committed(watch_word.committed)
                    && (owner(watch_word.committed) == watch_slot_q);

  `SGB_ENV(env_watch_in_range, 32'(watch_slot_q) < INSTRUMENTS)
  `SGB_ENV(env_watch_in_ring,
           (32'(watch_entry_q[0]) < RING_ENTRIES) && (32'(watch_entry_q[1]) < RING_ENTRIES))

  `SGB_PROVE(shadow_speculative,
             !spec_valid_q || (speculative(spec_entry_q)
                               && (owner(spec_entry_q) == watch_slot_q)
                               && watch_word.newest_valid && (watch_word.newest == spec_entry_q)))
  `SGB_PROVE(shadow_committed,
             !com_valid_q || (committed(com_entry_q)
                              && (owner(com_entry_q) == watch_slot_q)))

  for (genvar k = 0; k < 2; k++) begin : g_shadow
    entry_t offset;
    assign offset = entry(watch_entry_q[k]) - head_index;
    `SGB_PROVE(shadow_has_speculative,
               !(watch_spec[k] && (watch_owner[k] == watch_slot_q))
               || (spec_valid_q && (spec_entry_q == watch_entry_q[k])))
    `SGB_PROVE(shadow_has_youngest_committed,
               !(committed(watch_entry_q[k]) && (watch_owner[k] == watch_slot_q))
               || (com_valid_q && (offset <= com_offset)))
  end

  // The map word names the youngest version, or a dead newest entry and the
  // youngest committed one
  `SGB_PROVE(map_names_committed,
             spec_valid_q || !com_valid_q
             || (watch_word.newest_valid && (watch_word.newest == com_entry_q))
             || (!newest_live && watch_word.committed_valid
                 && (watch_word.committed == com_entry_q)))
  `SGB_PROVE(map_keeps_committed,
             !spec_valid_q || (com_valid_q ? (watch_word.committed_valid
                                              && (watch_word.committed == com_entry_q))
                                           : !older_live))
  `SGB_PROVE(map_names_nothing, spec_valid_q || com_valid_q || (!newest_live && !older_live))
  `SGB_PROVE(map_newest_shadowed,
             !newest_live
             || (speculative(watch_word.newest)
                 ? (spec_valid_q && (spec_entry_q == watch_word.newest))
                 : (com_valid_q && !spec_valid_q && (com_entry_q == watch_word.newest))))
  `SGB_PROVE(map_older_shadowed,
             !older_live || (newest_live && committed(watch_word.newest))
             || (com_valid_q && (com_entry_q == watch_word.committed)))
  `SGB_PROVE(map_older_not_speculative,
             !(watch_word.committed_valid && speculative(watch_word.committed)
               && (owner(watch_word.committed) == watch_slot_q)))
  `SGB_PROVE(map_names_distinct,
             !map_written[watch_slot_q[ROW_ADDR_W-1:0]]
             || !(watch_word.newest_valid && watch_word.committed_valid
               && (watch_word.newest == watch_word.committed)))
  `SGB_PROVE(map_older_first,
             !(newest_live && older_live)
             || (entry_t'(entry(watch_word.committed) - head_index)
                 < entry_t'(entry(watch_word.newest) - head_index)))
`endif

endmodule

bind sgb_context_mgr sgb_context_props #(
  .INSTRUMENTS (INSTRUMENTS),
  .RING_ENTRIES(RING_ENTRIES)
) u_context_props (
  .close_i(),
  .*
);
