// =============================================================================
// sgb_context_mgr.sv : instrument context manager
// =============================================================================

module sgb_context_mgr
  import sgb_pkg::*;
  import sgb_context_pkg::*;
#(
  parameter  int unsigned INSTRUMENTS  = 1024,
  parameter  int unsigned SYMTAB_DEPTH = SYMBOLS,
  parameter  int unsigned RING_ENTRIES = SCB_ENTRIES,
  localparam int unsigned ROW_ADDR_W   = (INSTRUMENTS > 1) ? $clog2(INSTRUMENTS) : 1
) (
  input logic clk_i,
  input logic rst_ni,

  input  sym_req_t sym_i,
  input  logic     sym_valid_i,
  output logic     sym_ready_o,

  output ctx_rsp_t rsp_o,
  output logic     rsp_valid_o,
  input  logic     rsp_ready_i,

  input ctx_wb_t wb_i,
  input logic    wb_valid_i,

  input  ctx_token_t token_i,
  input  logic       token_valid_i,
  output logic       token_ready_o,

  output gap_declare_t gap_declare_o,

  output logic host_op_done_o,
  output logic busy_o,

  input  reg_req_t reg_req_i,
  output reg_rsp_t reg_rsp_o,

  output count_inc_t  count_inc_o,
  output fault_t      fault_o,
  output ecc_counts_t ecc_count_o,

  input  scrub_cfg_t               scrub_cfg_i,
  input  ecc_inject_t              ecc_inject_i,
  output logic                     inject_done_o,
  output logic                     init_done_o,
  output logic        [ARRAYS-1:0] scrub_wrap_o
);

  `include "sgb_assert.svh"

  localparam int unsigned FAULT_PORTS = 5;

  // ===========================================================================
  // Declarations
  // ===========================================================================

  logic                          init_done;
  logic                          symtab_init_done;
  logic                          state_init_done;
  logic                          map_init_done;

  // Symbol table
  logic                          symtab_lookup;
  logic       [SYMBOL_IDX_W-1:0] symtab_lookup_index;
  sym_entry_t                    symtab_entry;
  logic                          symtab_entry_ue;
  logic       [SYMBOL_IDX_W-1:0] symtab_host_index;
  sym_entry_t                    symtab_host_wdata;
  logic                          symtab_host_write;
  logic                          symtab_host_read;
  logic                          symtab_host_done;
  sym_entry_t                    symtab_host_rdata;
  fault_t                        symtab_fault;

  // Map and state reads
  logic                          ram_read;
  logic                          ram_check;
  logic       [  ROW_ADDR_W-1:0] ram_index;
  pkt_id_t                       ram_pkt_id;
  logic                          state_hold;
  map_entry_t                    map_entry;
  logic                          map_bad;
  logic                          map_write;
  logic       [  ROW_ADDR_W-1:0] map_write_index;
  map_entry_t                    map_write_entry;
  logic                          map_ce;
  logic                          map_ue;
  fault_t                        map_fault;
  context_t                      row_ctx;
  logic                          row_poison;
  logic                          row_ue;
  logic       [ ECC_COUNT_W-1:0] state_ce_count;
  logic       [ ECC_COUNT_W-1:0] state_ue_count;
  fault_t                        state_fault;

  // Ring
  map_entry_t                    probe;
  instr_t                        probe_slot;
  logic                          newest_spec;
  logic                          newest_com;
  logic                          older_com;
  logic                          ring_full;
  logic                          ring_drained;
  logic                          alloc;
  instr_t                        alloc_slot;
  logic                          alloc_clear;
  logic                          alloc_lost;
  pkt_id_t                       alloc_pkt_id;
  logic       [   SCB_IDX_W-1:0] tail_index;
  logic                          scb_read;
  logic       [   SCB_IDX_W-1:0] scb_entry;
  context_t                      scb_ctx;
  logic                          scb_poison;
  logic                          scb_ce;
  logic                          scb_ue;
  logic       [ ECC_COUNT_W-1:0] scb_read_ce_count;
  logic       [ ECC_COUNT_W-1:0] scb_read_ue_count;
  logic       [ TOKEN_SEQ_W-1:0] tokens_done;
  logic                          clear_pending;
  logic       [      PART_W-1:0] epoch_partition;
  logic       [     EPOCH_W-1:0] epoch;
  logic                          state_write;
  logic       [  ROW_ADDR_W-1:0] state_write_index;
  context_t                      state_write_ctx;
  logic                          state_write_poison;
  logic                          state_write_grant;
  logic                          drain_done;
  logic                          host_clear_done;
  logic       [ ECC_COUNT_W-1:0] drain_ce_count;
  logic       [ ECC_COUNT_W-1:0] drain_ue_count;
  fault_t                        drain_fault;
  logic                          ring_busy;

  // Lookup results
  logic                          host_read_done;
  logic                          host_skip_done;
  logic                          host_op_read;
  context_t                      host_result;
  logic                          host_result_valid;
  logic                          count_read;
  logic                          count_unknown;
  logic                          count_mismatch;
  fault_t                        scb_fault;
  logic                          lookup_busy;

  // Injection and scrub
  logic                          symtab_wrap;
  logic                          state_wrap;
  logic                          map_wrap;
  logic                          inject_symtab;
  logic                          inject_state;
  logic                          inject_scb;
  logic                          inject_map;

  assign init_done   = symtab_init_done && state_init_done && map_init_done;
  assign init_done_o = init_done;

  // ===========================================================================
  // Lookup and response
  // ===========================================================================

  sgb_context_lookup #(
    .INSTRUMENTS (INSTRUMENTS),
    .SYMTAB_DEPTH(SYMTAB_DEPTH)
  ) u_lookup (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .init_done_i        (init_done),
    .sym_i              (sym_i),
    .sym_valid_i        (sym_valid_i),
    .sym_ready_o        (sym_ready_o),
    .rsp_o              (rsp_o),
    .rsp_valid_o        (rsp_valid_o),
    .rsp_ready_i        (rsp_ready_i),
    .wb_valid_i         (wb_valid_i),
    .wb_ctx_id_i        (wb_i.ctx_id),
    .wb_ctx_i           (wb_i.ctx),
    .token_valid_i      (token_valid_i),
    .symtab_read_o      (symtab_lookup),
    .symtab_index_o     (symtab_lookup_index),
    .symtab_entry_i     (symtab_entry),
    .symtab_ue_i        (symtab_entry_ue),
    .ram_read_o         (ram_read),
    .ram_check_o        (ram_check),
    .ram_index_o        (ram_index),
    .ram_pkt_id_o       (ram_pkt_id),
    .state_hold_o       (state_hold),
    .map_entry_i        (map_entry),
    .map_bad_i          (map_bad),
    .row_ctx_i          (row_ctx),
    .row_poison_i       (row_poison),
    .row_ue_i           (row_ue),
    .map_write_o        (map_write),
    .map_write_index_o  (map_write_index),
    .map_write_entry_o  (map_write_entry),
    .probe_o            (probe),
    .probe_slot_o       (probe_slot),
    .newest_spec_i      (newest_spec),
    .newest_com_i       (newest_com),
    .older_com_i        (older_com),
    .ring_full_i        (ring_full),
    .ring_drained_i     (ring_drained),
    .alloc_o            (alloc),
    .alloc_slot_o       (alloc_slot),
    .alloc_clear_o      (alloc_clear),
    .alloc_lost_o       (alloc_lost),
    .alloc_pkt_id_o     (alloc_pkt_id),
    .tail_index_i       (tail_index),
    .scb_read_o         (scb_read),
    .scb_entry_o        (scb_entry),
    .scb_ctx_i          (scb_ctx),
    .scb_poison_i       (scb_poison),
    .scb_ce_i           (scb_ce),
    .scb_ue_i           (scb_ue),
    .tokens_done_i      (tokens_done),
    .clear_pending_i    (clear_pending),
    .epoch_partition_o  (epoch_partition),
    .epoch_i            (epoch),
    .host_read_done_o   (host_read_done),
    .host_skip_done_o   (host_skip_done),
    .host_op_read_o     (host_op_read),
    .host_result_o      (host_result),
    .host_result_valid_o(host_result_valid),
    .count_read_o       (count_read),
    .count_unknown_o    (count_unknown),
    .count_mismatch_o   (count_mismatch),
    .scb_fault_o        (scb_fault),
    .busy_o             (lookup_busy)
  );

  // ===========================================================================
  // Arrays
  // ===========================================================================

  sgb_context_symtab #(
    .SYMTAB_DEPTH(SYMTAB_DEPTH)
  ) u_symtab (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .lookup_i       (symtab_lookup),
    .lookup_index_i (symtab_lookup_index),
    .lookup_pkt_id_i(sym_i.pkt_id),
    .entry_o        (symtab_entry),
    .entry_ue_o     (symtab_entry_ue),
    .host_write_i   (symtab_host_write),
    .host_read_i    (symtab_host_read),
    .host_index_i   (symtab_host_index),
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

  sgb_context_map #(
    .INSTRUMENTS(INSTRUMENTS)
  ) u_map (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .read_i       (ram_read),
    .read_check_i (ram_check),
    .read_index_i (ram_index),
    .read_pkt_id_i(ram_pkt_id),
    .entry_o      (map_entry),
    .entry_bad_o  (map_bad),
    .write_i      (map_write),
    .write_index_i(map_write_index),
    .write_entry_i(map_write_entry),
    .scrub_cfg_i  (scrub_cfg_i),
    .ecc_inject_i (ecc_inject_i),
    .inject_done_o(inject_map),
    .init_done_o  (map_init_done),
    .scrub_wrap_o (map_wrap),
    .ce_o         (map_ce),
    .ue_o         (map_ue),
    .fault_o      (map_fault)
  );

  sgb_context_state #(
    .INSTRUMENTS(INSTRUMENTS)
  ) u_state (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .read_i        (ram_read),
    .read_check_i  (ram_check),
    .read_index_i  (ram_index),
    .read_pkt_id_i (ram_pkt_id),
    .hold_i        (state_hold && !ram_read),
    .row_ctx_o     (row_ctx),
    .row_poison_o  (row_poison),
    .row_ue_o      (row_ue),
    .write_i       (state_write),
    .write_index_i (state_write_index),
    .write_ctx_i   (state_write_ctx),
    .write_poison_i(state_write_poison),
    .write_grant_o (state_write_grant),
    .scrub_cfg_i   (scrub_cfg_i),
    .ecc_inject_i  (ecc_inject_i),
    .inject_done_o (inject_state),
    .init_done_o   (state_init_done),
    .scrub_wrap_o  (state_wrap),
    .ce_count_o    (state_ce_count),
    .ue_count_o    (state_ue_count),
    .fault_o       (state_fault)
  );

  // ===========================================================================
  // SCB ring, tokens and drain
  // ===========================================================================

  sgb_context_ring #(
    .INSTRUMENTS(INSTRUMENTS),
    .ENTRIES    (RING_ENTRIES)
  ) u_ring (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .init_done_i         (init_done),
    .probe_i             (probe),
    .probe_slot_i        (probe_slot),
    .newest_spec_o       (newest_spec),
    .newest_com_o        (newest_com),
    .older_com_o         (older_com),
    .full_o              (ring_full),
    .drained_o           (ring_drained),
    .alloc_i             (alloc),
    .alloc_slot_i        (alloc_slot),
    .alloc_clear_i       (alloc_clear),
    .alloc_lost_i        (alloc_lost),
    .alloc_pkt_id_i      (alloc_pkt_id),
    .tail_index_o        (tail_index),
    .wb_i                (wb_i),
    .wb_valid_i          (wb_valid_i),
    .read_i              (scb_read),
    .read_entry_i        (scb_entry),
    .read_ctx_o          (scb_ctx),
    .read_poison_o       (scb_poison),
    .read_ce_o           (scb_ce),
    .read_ue_o           (scb_ue),
    .read_ce_count_o     (scb_read_ce_count),
    .read_ue_count_o     (scb_read_ue_count),
    .token_i             (token_i),
    .token_valid_i       (token_valid_i),
    .token_ready_o       (token_ready_o),
    .tokens_done_o       (tokens_done),
    .clear_pending_o     (clear_pending),
    .epoch_partition_i   (epoch_partition),
    .epoch_o             (epoch),
    .gap_declare_o       (gap_declare_o),
    .state_write_o       (state_write),
    .state_write_index_o (state_write_index),
    .state_write_ctx_o   (state_write_ctx),
    .state_write_poison_o(state_write_poison),
    .state_write_grant_i (state_write_grant),
    .drain_done_o        (drain_done),
    .host_clear_done_o   (host_clear_done),
    .drain_ce_count_o    (drain_ce_count),
    .drain_ue_count_o    (drain_ue_count),
    .drain_fault_o       (drain_fault),
    .ecc_inject_i        (ecc_inject_i),
    .inject_done_o       (inject_scb),
    .busy_o              (ring_busy)
  );

  // ===========================================================================
  // Host operations and register window
  // ===========================================================================

  logic host_op_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_op_done_q <= 1'b0;
    end else begin
      host_op_done_q <= host_read_done || host_skip_done || host_clear_done;
    end
  end

  assign host_op_done_o = host_op_done_q;

  sgb_context_regs #(
    .INSTRUMENTS (INSTRUMENTS),
    .SYMTAB_DEPTH(SYMTAB_DEPTH)
  ) u_regs (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .reg_req_i       (reg_req_i),
    .reg_rsp_o       (reg_rsp_o),
    .symtab_write_o  (symtab_host_write),
    .symtab_read_o   (symtab_host_read),
    .symtab_index_o  (symtab_host_index),
    .symtab_wdata_o  (symtab_host_wdata),
    .symtab_done_i   (symtab_host_done),
    .symtab_rdata_i  (symtab_host_rdata),
    .result_capture_i(host_read_done),
    .result_clear_i  (host_skip_done && host_op_read),
    .result_i        (host_result),
    .result_valid_i  (host_result_valid)
  );

  // ===========================================================================
  // Counters
  // ===========================================================================

  count_inc_t count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q                             <= '0;
      count_q[CNT_STATE_READS]            <= count_read;
      count_q[CNT_STATE_WRITES]           <= drain_done;
      count_q[CNT_MSG_UNKNOWN_SYMBOL]     <= count_unknown;
      count_q[CNT_MSG_PARTITION_MISMATCH] <= count_mismatch;
      count_q[CNT_PKT_COMMITTED]          <= token_valid_i && token_ready_o && token_i.commit;
      count_q[CNT_PKT_ABORTED]            <= token_valid_i && token_ready_o && !token_i.commit;
    end
  end

  assign count_inc_o = count_q;

  // ===========================================================================
  // Faults and ECC events
  // ===========================================================================

  fault_t      [FAULT_PORTS-1:0] fault_event;
  ecc_counts_t                   ecc_count_d;
  ecc_counts_t                   ecc_count_q;

  // Ports in array order, the lookup's SCB read before the drain's
  assign fault_event[0] = symtab_fault;
  assign fault_event[1] = state_fault;
  assign fault_event[2] = scb_fault;
  assign fault_event[3] = drain_fault;
  assign fault_event[4] = map_fault;

  sgb_context_faults #(
    .PORTS(FAULT_PORTS)
  ) u_faults (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .event_i(fault_event),
    .fault_o(fault_o)
  );

  always_comb begin
    ecc_count_d = '0;
    ecc_count_d[ARR_SYMBOL].corrected   = ECC_COUNT_W'(symtab_fault.valid
                                                       && symtab_fault.code == FAULT_ECC_CORRECTED);
    ecc_count_d[ARR_SYMBOL].uncorrected = ECC_COUNT_W'(symtab_fault.valid
                                                       && symtab_fault.code != FAULT_ECC_CORRECTED);
    ecc_count_d[ARR_STATE].corrected = state_ce_count;
    ecc_count_d[ARR_STATE].uncorrected = state_ue_count;
    ecc_count_d[ARR_SCB].corrected = scb_read_ce_count + drain_ce_count;
    ecc_count_d[ARR_SCB].uncorrected = scb_read_ue_count + drain_ue_count;
    ecc_count_d[ARR_MAP].corrected = ECC_COUNT_W'(map_ce);
    ecc_count_d[ARR_MAP].uncorrected = ECC_COUNT_W'(map_ue);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_count_q <= '0;
    end else begin
      ecc_count_q <= ecc_count_d;
    end
  end

  assign ecc_count_o   = ecc_count_q;

  // ===========================================================================
  // Status
  // ===========================================================================

  assign inject_done_o = inject_symtab || inject_state || inject_scb || inject_map;

  // Registered, so that a unit's port arbitration does not reach the error manager
  logic [ARRAYS-1:0] scrub_wrap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_wrap_q <= '0;
    end else begin
      scrub_wrap_q <= (ARRAYS'(symtab_wrap) << ARR_SYMBOL) | (ARRAYS'(state_wrap) << ARR_STATE)
                      | (ARRAYS'(map_wrap) << ARR_MAP);
    end
  end

  assign scrub_wrap_o = scrub_wrap_q;

  assign busy_o       = lookup_busy || ring_busy;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SGB_ASSERT(scb_events_match,
              (scb_read_ce_count != '0 || scb_read_ue_count != '0) |-> scb_fault.valid)
  `SGB_ASSERT(map_events_match, (map_ce || map_ue) |-> map_fault.valid)
  `SGB_ASSERT(one_inject_at_a_time, $onehot0({inject_symtab, inject_state, inject_scb, inject_map}))
  `SGB_ASSERT_KNOWN(token_valid_known, token_valid_i)
  `SGB_ASSERT_KNOWN(writeback_valid_known, wb_valid_i)

endmodule
