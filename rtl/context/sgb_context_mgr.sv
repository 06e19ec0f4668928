// =============================================================================
// sgb_context_mgr.sv : instrument context manager
// =============================================================================

module sgb_context_mgr
  import sgb_pkg::*;
  import sgb_context_pkg::*;
#(
  parameter  int unsigned INSTRUMENTS = 1024,
  localparam int unsigned ROW_ADDR_W  = (INSTRUMENTS > 1) ? $clog2(INSTRUMENTS) : 1
) (
  input logic clk_i,
  // The assertions sample the reset too, which Verilator counts as a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_ni,
  /* verilator lint_on SYNCASYNCNET */

  input  sym_req_t sym_i,
  input  logic     sym_valid_i,
  output logic     sym_ready_o,

  output ctx_rsp_t rsp_o,
  output logic     rsp_valid_o,
  input  logic     rsp_ready_i,

  input ctx_wb_t wb_i,
  input logic    wb_valid_i,

  input  token_t token_i,
  input  logic   token_valid_i,
  output logic   token_ready_o,

  output logic host_op_done_o,
  output logic busy_o,

  input  reg_req_t reg_req_i,
  output reg_rsp_t reg_rsp_o,

  output count_inc_t count_inc_o,
  output fault_t     fault_o,

  input  scrub_cfg_t               scrub_cfg_i,
  input  ecc_inject_t              ecc_inject_i,
  output logic                     inject_done_o,
  output logic                     init_done_o,
  output logic        [ARRAYS-1:0] scrub_wrap_o
);

  `include "sgb_assert.svh"

  localparam int unsigned TRACK_DEPTH = 4;
  localparam int unsigned TRACK_W = $clog2(TRACK_DEPTH + 1);
  localparam int unsigned FAULT_PORTS = 5;
  localparam int unsigned SYMBOL_ARRAY = 32'(ARR_SYMBOL);
  localparam int unsigned STATE_ARRAY = 32'(ARR_STATE);


  // ===========================================================================
  // Declarations
  // ===========================================================================

  // Initialization
  logic                                          init_done;
  logic                                          symtab_init_done;
  logic                                          state_init_done;
  logic                                          map_init_done_q;
  logic         [ ROW_ADDR_W-1:0]                map_init_index_q;

  // Stage A: symbol table read
  logic                                          a_valid_q;
  sym_req_t                                      a_req_q;
  logic                                          a_known_q;
  logic                                          accept;

  // Stage B: symbol resolved, waiting for the resolve slot
  logic                                          b_valid_q;
  sym_req_t                                      b_req_q;
  logic                                          b_skip_q;
  instr_t                                        b_slot_q;
  logic         [     PART_W-1:0]                b_partition_q;
  logic                                          b_leave;
  logic                                          barrier_ok;

  sym_entry_t                                    sym_entry;
  logic                                          sym_entry_ue;
  logic                                          a_unknown;
  logic                                          a_mismatch;

  // Resolve slot
  look_phase_e                                   look_phase_q;
  sym_req_t                                      look_req_q;
  logic                                          look_skip_q;
  instr_t                                        look_slot_q;
  logic         [    EPOCH_W-1:0]                look_eff_q;
  look_source_e                                  look_source_q;
  logic         [  SCB_IDX_W-1:0]                look_entry_q;
  logic         [  SCB_IDX_W-1:0]                look_ctx_id_q;
  logic                                          look_same_q;
  logic                                          look_push_q;
  logic                                          look_ue_q;
  logic                                          look_done;
  logic                                          look_issue;
  logic                                          look_read_ram;
  logic                                          look_host_clear;
  logic                                          look_host_read;

  // Previous response of the packet
  logic                                          prev_valid_q;
  instr_t                                        prev_slot_q;
  logic                                          prev_stale_q;

  // Partition epochs and token count
  logic         [ PARTITIONS-1:0][  EPOCH_W-1:0] epoch_q;
  logic         [TOKEN_SEQ_W-1:0]                tokens_done_q;
  logic                                          clear_pending_q;

  // SCB ring and metadata
  ring_ptr_t                                     head_q;
  ring_ptr_t                                     commit_q;
  ring_ptr_t                                     tail_q;
  ring_ptr_t                                     committed_len;
  ring_ptr_t                                     ring_len;
  instr_t       [SCB_ENTRIES-1:0]                meta_slot_q;
  logic         [SCB_ENTRIES-1:0]                meta_modified_q;
  logic         [SCB_ENTRIES-1:0]                meta_host_q;

  // Write-back tracker
  logic         [TRACK_DEPTH-1:0][SCB_IDX_W-1:0] track_q;
  logic         [    TRACK_W-1:0]                track_count_q;
  logic         [    TRACK_W-1:0]                track_pending;
  logic                                          track_push;
  logic                                          track_pop;

  // Map RAM
  logic                                          map_we;
  logic         [ ROW_ADDR_W-1:0]                map_waddr;
  map_entry_t                                    map_wentry;
  logic         [ MAP_CODE_W-1:0]                map_wcode;
  logic                                          map_re;
  logic         [ MAP_CODE_W-1:0]                map_rcode;
  map_entry_t                                    map_entry;
  logic                                          map_ce;
  logic                                          map_ue;

  // State RAM
  context_t                                      row_ctx;
  logic                                          row_poison;
  logic                                          row_ue;
  logic                                          state_write;
  logic                                          state_write_grant;
  context_t                                      state_write_ctx;
  logic                                          state_write_poison;

  // SCB RAM
  logic                                          scb_we;
  logic         [      ROW_W-1:0]                scb_wcode;
  logic         [      ROW_W-1:0]                scb_wcode_injected;
  logic                                          scb_re;
  logic         [  SCB_IDX_W-1:0]                scb_raddr;
  logic         [      ROW_W-1:0]                scb_rcode;
  context_t                                      scb_ctx;
  logic                                          scb_poison;
  logic                                          scb_ce;
  logic                                          scb_ue;
  logic                                          look_scb_read;

  // Drain
  logic                                          drain_ce;
  logic                                          drain_ue;
  logic                                          drain_skip;
  logic                                          drain_read;
  logic                                          drain_done;
  logic         [  SCB_IDX_W-1:0]                head_index;

  // Response
  ctx_rsp_t                                      rsp_q;
  logic                                          rsp_valid_q;
  logic                                          rsp_free;
  logic                                          rsp_load;
  ctx_rsp_t                                      rsp_next;

  // Host window
  logic                                          host_read_done;
  logic                                          host_skip_done;
  logic                                          host_clear_done;

  // Faults
  fault_t       [FAULT_PORTS-1:0]                fault_event;

  // Injection and scrub
  logic                                          symtab_wrap;
  logic                                          state_wrap;
  logic                                          inject_symtab;
  logic                                          inject_state;
  logic                                          inject_scb;

  // ===========================================================================
  // Ring helpers
  // ===========================================================================

  assign head_index    = head_q[SCB_IDX_W-1:0];
  assign committed_len = commit_q - head_q;
  assign ring_len      = tail_q - head_q;

  function automatic logic entry_committed(logic [SCB_IDX_W-1:0] index, logic [SCB_IDX_W-1:0] head,
                                           ring_ptr_t committed);
    logic [SCB_IDX_W-1:0] offset;
    offset = index - head;
    return {1'b0, offset} < committed;
  endfunction

  function automatic logic entry_speculative(logic [SCB_IDX_W-1:0] index,
                                             logic [SCB_IDX_W-1:0] head, ring_ptr_t committed,
                                             ring_ptr_t length);
    logic [SCB_IDX_W-1:0] offset;
    offset = index - head;
    return ({1'b0, offset} >= committed) && ({1'b0, offset} < length);
  endfunction

  // ===========================================================================
  // Initialization
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      map_init_done_q  <= 1'b0;
      map_init_index_q <= '0;
    end else if (!map_init_done_q) begin
      map_init_index_q <= map_init_index_q + 1'b1;
      if (map_init_index_q == ROW_ADDR_W'(INSTRUMENTS - 1)) begin
        map_init_done_q <= 1'b1;
      end
    end
  end

  assign init_done   = symtab_init_done && state_init_done && map_init_done_q;
  assign init_done_o = init_done;

  // ===========================================================================
  // Stage A: symbol table read
  // ===========================================================================

  logic       [SYMBOL_IDX_W-1:0] symbol_index;
  sym_entry_t                    symtab_host_wdata;
  logic                          symtab_host_write;
  logic                          symtab_host_read;
  logic                          symtab_host_done;
  sym_entry_t                    symtab_host_rdata;
  fault_t                        symtab_fault;

  assign sym_ready_o = init_done && !a_valid_q && (!b_valid_q || b_leave);
  assign accept      = sym_valid_i && sym_ready_o;

  sgb_context_symtab u_symtab (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .lookup_i       (accept && (sym_i.symbol < SYMBOL_W'(SYMBOLS))),
    .lookup_index_i (sym_i.symbol[SYMBOL_IDX_W-1:0]),
    .lookup_pkt_id_i(sym_i.tag.pkt_id),
    .entry_o        (sym_entry),
    .entry_ue_o     (sym_entry_ue),
    .host_write_i   (symtab_host_write),
    .host_read_i    (symtab_host_read),
    .host_index_i   (symbol_index),
    .host_wdata_i   (symtab_host_wdata),
    .host_done_o    (symtab_host_done),
    .host_rdata_o   (symtab_host_rdata),
    .scrub_cfg_i    (scrub_cfg_i),
    .ecc_inject_i   (ecc_inject_i),
    .inject_done_o  (inject_symtab),
    .init_done_o    (symtab_init_done),
    .scrub_wrap_o   (symtab_wrap),
    .fault_o        (symtab_fault)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q <= 1'b0;
      a_known_q <= 1'b0;
    end else begin
      a_valid_q <= accept;
      if (accept) begin
        a_known_q <= sym_i.symbol < SYMBOL_W'(SYMBOLS);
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

  assign a_unknown  = !a_known_q || !sym_entry.valid
                   || (32'(sym_entry.slot) >= INSTRUMENTS) || sym_entry_ue;
  assign a_mismatch = !a_req_q.host && (sym_entry.partition != a_req_q.tag.partition);

  // A request waits until every earlier token and host clear is processed
  assign barrier_ok = (b_req_q.token_seq == tokens_done_q) && !clear_pending_q;
  assign b_leave = b_valid_q && barrier_ok && (look_phase_q == LOOK_IDLE || look_done);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
    end else if (a_valid_q) begin
      b_valid_q <= 1'b1;
    end else if (b_leave) begin
      b_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (a_valid_q) begin
      b_req_q       <= a_req_q;
      b_skip_q      <= a_unknown || a_mismatch;
      b_slot_q      <= sym_entry.slot;
      b_partition_q <= sym_entry.partition;
    end
  end

  // ===========================================================================
  // Resolve slot
  // ===========================================================================

  logic                         newest_spec;
  logic                         newest_com;
  logic                         older_com;
  look_source_e                 resolved_source;
  logic         [SCB_IDX_W-1:0] resolved_entry;
  logic                         need_alloc;
  logic                         can_proceed;
  logic                         resolve_ok;
  logic                         same_now;

  assign look_issue      = b_leave;
  assign look_host_clear = look_req_q.host && (look_req_q.host_op == HOST_OP_CLEAR);
  assign look_host_read  = look_req_q.host && (look_req_q.host_op != HOST_OP_CLEAR);

  // Reads of the map and state row, on entry and on a retry
  assign look_read_ram   = (look_issue && !b_skip_q) || (look_phase_q == LOOK_READ);
  assign map_re          = look_read_ram;

  logic [ROW_ADDR_W-1:0] read_row;
  assign read_row = (look_phase_q == LOOK_READ) ? look_slot_q[ROW_ADDR_W-1:0]
                                                : b_slot_q[ROW_ADDR_W-1:0];

  sgb_secded_dec #(
    .DATA_W(MAP_ENTRY_W)
  ) u_map_dec (
    .code_i(map_rcode),
    .data_o(map_entry),
    .ce_o  (map_ce),
    .ue_o  (map_ue)
  );

  // Youngest version: newest entry if live, else the committed entry it superseded
  always_comb begin
    newest_spec = map_entry.newest_valid && !map_ue &&
      entry_speculative(map_entry.newest, head_index, committed_len, ring_len) &&
      (meta_slot_q[map_entry.newest] == look_slot_q);
    newest_com = map_entry.newest_valid && !map_ue &&
      entry_committed(map_entry.newest, head_index, committed_len) &&
      (meta_slot_q[map_entry.newest] == look_slot_q);
    older_com = map_entry.committed_valid && !map_ue &&
      entry_committed(map_entry.committed, head_index, committed_len) &&
      (meta_slot_q[map_entry.committed] == look_slot_q);
    resolved_source = SRC_RAM;
    resolved_entry = map_entry.newest;
    if (newest_spec) begin
      resolved_source = SRC_SPEC;
    end else if (newest_com) begin
      resolved_source = SRC_COM;
    end else if (older_com) begin
      resolved_source = SRC_COM;
      resolved_entry  = map_entry.committed;
    end
  end

  assign same_now    = !look_req_q.host && prev_valid_q && (prev_slot_q == look_slot_q)
                    && (resolved_source == SRC_SPEC);
  assign need_alloc = !look_host_read && (resolved_source != SRC_SPEC);
  assign can_proceed = (look_host_read || (32'(track_count_q) < TRACK_DEPTH))
                    && (!need_alloc || (32'(ring_len) < SCB_ENTRIES));
  assign resolve_ok = (look_phase_q == LOOK_RESOLVE) && (look_skip_q || can_proceed);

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
          // No room: read again, because a drain may pass the row meanwhile
          look_phase_q <= resolve_ok ? LOOK_DATA : LOOK_READ;
        end
        LOOK_DATA: begin
          if (look_done) begin
            look_phase_q <= look_issue ? (b_skip_q ? LOOK_DATA : LOOK_RESOLVE) : LOOK_IDLE;
          end else if (look_scb_read) begin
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

  always_ff @(posedge clk_i) begin
    if (look_issue) begin
      look_req_q  <= b_req_q;
      look_skip_q <= b_skip_q;
      look_slot_q <= b_slot_q;
      look_ue_q   <= 1'b0;
      look_same_q <= 1'b0;
      look_push_q <= 1'b0;
      if (b_req_q.host) begin
        look_eff_q <= epoch_q[b_partition_q];
      end else begin
        look_eff_q <= epoch_q[b_req_q.tag.partition] + EPOCH_W'(b_req_q.tag.gapped);
      end
    end else if (resolve_ok && !look_skip_q) begin
      look_source_q <= resolved_source;
      look_entry_q  <= resolved_entry;
      look_ctx_id_q <= need_alloc ? tail_q[SCB_IDX_W-1:0] : resolved_entry;
      look_same_q   <= same_now;
      look_push_q   <= !look_host_read;
      look_ue_q     <= map_ue;
    end
  end

  // ===========================================================================
  // Map RAM
  // ===========================================================================

  always_comb begin
    map_we     = 1'b0;
    map_waddr  = look_slot_q[ROW_ADDR_W-1:0];
    map_wentry = '0;
    if (!map_init_done_q) begin
      map_we    = 1'b1;
      map_waddr = map_init_index_q;
    end else if (resolve_ok && !look_skip_q && need_alloc) begin
      map_we                     = 1'b1;
      map_wentry.newest_valid    = 1'b1;
      map_wentry.newest          = tail_q[SCB_IDX_W-1:0];
      map_wentry.committed_valid = resolved_source == SRC_COM;
      map_wentry.committed       = resolved_entry;
    end
  end

  sgb_secded_enc #(
    .DATA_W(MAP_ENTRY_W)
  ) u_map_enc (
    .data_i(map_wentry),
    .code_o(map_wcode)
  );

  sgb_ram_1r1w #(
    .WIDTH(MAP_CODE_W),
    .DEPTH(INSTRUMENTS)
  ) u_map_ram (
    .clk_i  (clk_i),
    .we_i   (map_we),
    .waddr_i(map_waddr),
    .wdata_i(map_wcode),
    .re_i   (map_re),
    .raddr_i(read_row),
    .rdata_o(map_rcode)
  );

  // ===========================================================================
  // State RAM
  // ===========================================================================

  logic   state_hold;
  fault_t state_fault;

  assign state_hold = (look_phase_q == LOOK_RESOLVE)
                   || (look_phase_q == LOOK_DATA && look_source_q == SRC_RAM && !look_done);

  sgb_context_state #(
    .INSTRUMENTS(INSTRUMENTS)
  ) u_state (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .read_i        (look_read_ram),
    .read_index_i  (read_row),
    .read_pkt_id_i ((look_phase_q == LOOK_READ) ? look_req_q.tag.pkt_id : b_req_q.tag.pkt_id),
    .hold_i        (state_hold && !look_read_ram),
    .row_ctx_o     (row_ctx),
    .row_poison_o  (row_poison),
    .row_ue_o      (row_ue),
    .write_i       (state_write),
    .write_index_i (meta_slot_q[head_index][ROW_ADDR_W-1:0]),
    .write_ctx_i   (state_write_ctx),
    .write_poison_i(state_write_poison),
    .write_grant_o (state_write_grant),
    .scrub_cfg_i   (scrub_cfg_i),
    .ecc_inject_i  (ecc_inject_i),
    .inject_done_o (inject_state),
    .init_done_o   (state_init_done),
    .scrub_wrap_o  (state_wrap),
    .fault_o       (state_fault)
  );

  // ===========================================================================
  // SCB RAM
  // ===========================================================================

  assign scb_we = wb_valid_i;

  sgb_context_row_enc u_scb_enc (
    .ctx_i   (wb_i.ctx),
    .poison_i(1'b0),
    .row_o   (scb_wcode)
  );

  sgb_ecc_inject #(
    .CODE_W(ROW_W),
    .ARRAY (ARR_SCB)
  ) u_scb_inject (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .inject_i(ecc_inject_i),
    .write_i (scb_we),
    .code_i  (scb_wcode),
    .code_o  (scb_wcode_injected),
    .done_o  (inject_scb)
  );

  assign scb_re    = look_scb_read || drain_read;
  assign scb_raddr = look_scb_read ? look_entry_q : head_index;

  sgb_ram_1r1w #(
    .WIDTH(ROW_W),
    .DEPTH(SCB_ENTRIES)
  ) u_scb_ram (
    .clk_i  (clk_i),
    .we_i   (scb_we),
    .waddr_i(wb_i.ctx_id),
    .wdata_i(scb_wcode_injected),
    .re_i   (scb_re),
    .raddr_i(scb_raddr),
    .rdata_o(scb_rcode)
  );

  sgb_context_row_dec u_scb_dec (
    .row_i   (scb_rcode),
    .ctx_o   (scb_ctx),
    .poison_o(scb_poison),
    .ce_o    (scb_ce),
    .ue_o    (scb_ue)
  );

  // ===========================================================================
  // Write-back tracker
  // ===========================================================================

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

  logic forward;
  logic wait_writeback;

  assign rsp_free = !rsp_valid_q || rsp_ready_i;
  assign forward = wb_valid_i && (wb_i.ctx_id == look_entry_q) && (track_pending == 1);
  assign wait_writeback = (look_source_q == SRC_SPEC) && (track_pending != 0);

  // The SCB is read only when the response register is free next cycle
  assign look_scb_read = (look_phase_q == LOOK_DATA) && rsp_free && !look_skip_q
                      && !look_same_q
                      && ((look_source_q == SRC_COM) || (look_source_q == SRC_SPEC && !wait_writeback));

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

    version  = row_ctx;
    poisoned = row_poison;
    ue       = row_ue || look_ue_q;
    if (look_phase_q == LOOK_SCB) begin
      version  = scb_ctx;
      poisoned = scb_poison;
      ue       = scb_ue || look_ue_q;
    end else if (look_source_q == SRC_SPEC) begin
      version  = wb_i.ctx;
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

  // Staleness carried to a following message of the same instrument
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
      prev_stale_q <= rsp_next.stale && !look_req_q.snapshot;
    end
  end

  // ===========================================================================
  // SCB ring, tokens and epochs
  // ===========================================================================

  logic clear_commit;

  assign token_ready_o = init_done;
  assign clear_commit  = wb_valid_i && meta_host_q[wb_i.ctx_id];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q          <= '0;
      commit_q        <= '0;
      tail_q          <= '0;
      tokens_done_q   <= '0;
      clear_pending_q <= 1'b0;
      epoch_q         <= '0;
    end else begin
      if (resolve_ok && !look_skip_q && need_alloc) begin
        tail_q <= tail_q + 1'b1;
        if (look_host_clear) begin
          clear_pending_q <= 1'b1;
        end
      end

      // A host clear commits on its write-back
      if (clear_commit) begin
        commit_q        <= tail_q;
        clear_pending_q <= 1'b0;
      end

      if (token_valid_i) begin
        tokens_done_q <= tokens_done_q + 1'b1;
        if (token_i.commit) begin
          commit_q <= tail_q;
          if (token_i.gapped) begin
            epoch_q[token_i.partition] <= epoch_q[token_i.partition] + 1'b1;
          end
        end else begin
          tail_q <= commit_q;
        end
      end

      if (drain_skip || drain_done) begin
        head_q <= head_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_slot_q     <= '0;
      meta_modified_q <= '0;
      meta_host_q     <= '0;
    end else begin
      if (wb_valid_i) begin
        meta_modified_q[wb_i.ctx_id] <= meta_modified_q[wb_i.ctx_id] | wb_i.modified;
      end
      if (resolve_ok && !look_skip_q && need_alloc) begin
        meta_slot_q[tail_q[SCB_IDX_W-1:0]]     <= look_slot_q;
        meta_modified_q[tail_q[SCB_IDX_W-1:0]] <= look_host_clear;
        meta_host_q[tail_q[SCB_IDX_W-1:0]]     <= look_host_clear;
      end
    end
  end

  // ===========================================================================
  // Commit drain
  // ===========================================================================

  // Committed entries reach the state RAM in commit order, one write each
  sgb_context_drain u_drain (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .pending_i     (head_q != commit_q),
    .modified_i    (meta_modified_q[head_index]),
    .skip_o        (drain_skip),
    .port_busy_i   (look_scb_read),
    .read_o        (drain_read),
    .scb_row_i     (scb_rcode),
    .write_o       (state_write),
    .write_ctx_o   (state_write_ctx),
    .write_poison_o(state_write_poison),
    .write_grant_i (state_write_grant),
    .done_o        (drain_done),
    .ce_o          (drain_ce),
    .ue_o          (drain_ue)
  );

  // ===========================================================================
  // Host operations and register window
  // ===========================================================================

  assign host_read_done  = rsp_load && look_host_read && !look_skip_q;
  assign host_skip_done  = rsp_load && look_req_q.host && look_skip_q;
  assign host_clear_done = drain_done && meta_host_q[head_index];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_op_done_o <= 1'b0;
    end else begin
      host_op_done_o <= host_read_done || host_skip_done || host_clear_done;
    end
  end

  sgb_context_regs #(
    .INSTRUMENTS(INSTRUMENTS)
  ) u_regs (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .reg_req_i       (reg_req_i),
    .reg_rsp_o       (reg_rsp_o),
    .symtab_write_o  (symtab_host_write),
    .symtab_read_o   (symtab_host_read),
    .symtab_index_o  (symbol_index),
    .symtab_wdata_o  (symtab_host_wdata),
    .symtab_done_i   (symtab_host_done),
    .symtab_rdata_i  (symtab_host_rdata),
    .result_capture_i(host_read_done),
    .result_clear_i  (host_skip_done && look_host_read),
    .result_i        (rsp_next.ctx)
  );

  // ===========================================================================
  // Counters
  // ===========================================================================

  logic count_read;
  logic count_unknown;
  logic count_mismatch;

  // The first lookup of a (packet, instrument) pair reads the row, and a host read
  assign count_read     = resolve_ok && !look_skip_q
                       && (look_host_read || (!look_req_q.host && resolved_source != SRC_SPEC));
  assign count_unknown = a_valid_q && !a_req_q.host && a_unknown && !sym_entry_ue;
  assign count_mismatch = a_valid_q && !a_req_q.host && !a_unknown && a_mismatch;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_inc_o <= '0;
    end else begin
      count_inc_o                             <= '0;
      count_inc_o[CNT_STATE_READS]            <= count_read;
      count_inc_o[CNT_STATE_WRITES]           <= drain_done;
      count_inc_o[CNT_MSG_UNKNOWN_SYMBOL]     <= count_unknown;
      count_inc_o[CNT_MSG_PARTITION_MISMATCH] <= count_mismatch;
      count_inc_o[CNT_PKT_COMMITTED]          <= token_valid_i && token_ready_o && token_i.commit;
      count_inc_o[CNT_PKT_ABORTED]            <= token_valid_i && token_ready_o && !token_i.commit;
    end
  end

  // ===========================================================================
  // Faults
  // ===========================================================================

  always_comb begin
    fault_event    = '0;
    fault_event[0] = symtab_fault;
    fault_event[1] = state_fault;
    if (look_phase_q == LOOK_RESOLVE && !look_skip_q && (map_ce || map_ue)) begin
      fault_event[2].valid  = 1'b1;
      fault_event[2].code   = map_ue ? FAULT_ECC_UNCORRECTED : FAULT_ECC_CORRECTED;
      fault_event[2].array  = 8'(ARR_SCB);
      fault_event[2].index  = 16'(look_slot_q);
      fault_event[2].pkt_id = look_req_q.tag.pkt_id;
    end
    if (look_phase_q == LOOK_SCB && (scb_ce || scb_ue)) begin
      fault_event[3].valid  = 1'b1;
      fault_event[3].code   = scb_ue ? FAULT_ECC_UNCORRECTED : FAULT_ECC_CORRECTED;
      fault_event[3].array  = 8'(ARR_SCB);
      fault_event[3].index  = 16'(look_slot_q);
      fault_event[3].pkt_id = look_req_q.tag.pkt_id;
    end
    if (drain_done && (drain_ce || drain_ue)) begin
      fault_event[4].valid = 1'b1;
      fault_event[4].code  = drain_ue ? FAULT_ECC_UNCORRECTED : FAULT_ECC_CORRECTED;
      fault_event[4].array = 8'(ARR_SCB);
      fault_event[4].index = 16'(meta_slot_q[head_index]);
    end
  end

  sgb_context_faults #(
    .PORTS(FAULT_PORTS)
  ) u_faults (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .event_i(fault_event),
    .fault_o(fault_o)
  );

  // ===========================================================================
  // Status
  // ===========================================================================

  assign inject_done_o = inject_symtab || inject_state || inject_scb;

  always_comb begin
    scrub_wrap_o               = '0;
    scrub_wrap_o[SYMBOL_ARRAY] = symtab_wrap;
    scrub_wrap_o[STATE_ARRAY]  = state_wrap;
  end

  logic unused_fields;
  assign unused_fields = ^{token_i.pkt_id, look_req_q.tag.msg_idx, look_req_q.tag.model_slot,
                           look_req_q.msg_type, look_req_q.token_seq};

  assign busy_o = a_valid_q || b_valid_q || (look_phase_q != LOOK_IDLE) || rsp_valid_q
               || (track_count_q != '0) || (head_q != tail_q)
               || state_write || clear_pending_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SGB_ASSERT(response_held, rsp_valid_o && !rsp_ready_i |=> rsp_valid_o && $stable(rsp_o))
  `SGB_ASSERT(writeback_expected, wb_valid_i |-> track_count_q != '0)
  `SGB_ASSERT(writeback_in_order, wb_valid_i |-> track_q[0] == wb_i.ctx_id)
  `SGB_ASSERT(writeback_instrument, wb_valid_i |-> meta_slot_q[wb_i.ctx_id] == wb_i.instrument)
  `SGB_ASSERT(writeback_speculative, wb_valid_i |-> entry_speculative(wb_i.ctx_id, head_index,
                                                                      committed_len, ring_len))
  `SGB_ASSERT(token_after_writebacks, token_valid_i |-> track_count_q == '0 && !clear_pending_q)
  `SGB_ASSERT(token_between_lookups, token_valid_i |-> !(resolve_ok && !look_skip_q && need_alloc))
  `SGB_ASSERT(tracker_bound, 32'(track_count_q) <= TRACK_DEPTH)
  `SGB_ASSERT(ring_bound, 32'(ring_len) <= SCB_ENTRIES && committed_len <= ring_len)
  `SGB_ASSERT(same_needs_speculative, resolve_ok && same_now |-> resolved_source == SRC_SPEC)
  `SGB_ASSERT(host_between_packets,
              resolve_ok && look_req_q.host && !look_skip_q |-> resolved_source != SRC_SPEC)
  `SGB_ASSERT_KNOWN(response_valid_known, rsp_valid_o)
  `SGB_ASSERT_KNOWN(token_valid_known, token_valid_i)
  `SGB_ASSERT_KNOWN(writeback_valid_known, wb_valid_i)

`ifndef SYNTHESIS
  // At most one speculative version per instrument
  logic spec_duplicate;

  always_comb begin
    spec_duplicate = 1'b0;
    if (resolve_ok && !look_skip_q && need_alloc) begin
      for (int unsigned e = 0; e < SCB_ENTRIES; e++) begin
        if (entry_speculative(
            SCB_IDX_W'(e), head_index, committed_len, ring_len
          ) && meta_slot_q[e] == look_slot_q) begin
          spec_duplicate = 1'b1;
        end
      end
    end
  end

  `SGB_ASSERT(one_speculative_version, !spec_duplicate)
`endif

endmodule
