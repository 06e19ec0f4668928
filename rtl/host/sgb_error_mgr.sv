// =============================================================================
// sgb_error_mgr.sv : fault queue, ECC counters and scrub control
// =============================================================================

module sgb_error_mgr
  import sgb_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input  reg_req_t reg_req_i,
  output reg_rsp_t reg_rsp_o,

  input fault_t      [FAULT_SOURCES-1:0] fault_i,
  input ecc_counts_t [FAULT_SOURCES-1:0] ecc_count_i,
  input logic                            init_done_units_i,
  input logic        [       ARRAYS-1:0] scrub_wrap_i,
  input logic                            inject_done_i,

  output scrub_cfg_t  scrub_cfg_o,
  output ecc_inject_t ecc_inject_o,
  output logic        init_done_o,
  output logic        fault_pending_o,
  output logic        fault_overflow_o
);

  `include "sgb_assert.svh"

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int unsigned ENTRY_W = 64;
  localparam int unsigned CODE_W = ENTRY_W + secded_check_w(ENTRY_W);
  localparam int unsigned PTR_W = $clog2(FAULT_QUEUE_DEPTH);
  localparam int unsigned OCC_W = $clog2(FAULT_QUEUE_DEPTH + 1);
  localparam int unsigned SOURCES = FAULT_SOURCES + 1;
  localparam int unsigned AHEAD_W = $clog2(SOURCES + 1);
  localparam int unsigned ARRAY_W = $clog2(ARRAYS);
  localparam int unsigned EVENT_W = ECC_COUNT_W + $clog2(FAULT_SOURCES + 1);

  // Interleaved banks, one write port each, so the faults of one cycle land in
  // distinct banks at consecutive positions.
  localparam int unsigned BANKS = 16;
  localparam int unsigned BANK_W = $clog2(BANKS);
  localparam int unsigned BANK_DEPTH = FAULT_QUEUE_DEPTH / BANKS;
  localparam int unsigned ROW_W = PTR_W - BANK_W;

  localparam logic [OCC_W-1:0] OCC_FULL = OCC_W'(FAULT_QUEUE_DEPTH);

  localparam logic [7:0] OFF_FAULT_COUNT = 8'h00;
  localparam logic [7:0] OFF_FAULT_LO = 8'h04;
  localparam logic [7:0] OFF_FAULT_HI = 8'h08;
  localparam logic [7:0] OFF_FAULT_FLAGS = 8'h0C;
  localparam logic [7:0] OFF_SCRUB_INTERVAL = 8'h10;
  localparam logic [7:0] OFF_ECC_INJECT = 8'h14;
  localparam logic [7:0] OFF_SCRUB_PASSES = 8'h20;
  localparam logic [7:0] OFF_ECC_COUNTERS = 8'h40;
  localparam logic [7:0] OFF_SCRUB_PASSES_ARRAY = 8'hC0;

  localparam logic [SCRUB_INTERVAL_W-1:0] SCRUB_INTERVAL_RESET = SCRUB_INTERVAL_W'(64);

  localparam logic [ARRAYS-1:0] SCRUBBED = ARRAYS'((1 << ARR_FILTER) | (1 << ARR_TYPE)
      | (1 << ARR_FIELD) | (1 << ARR_SYMBOL) | (1 << ARR_STATE) | (1 << ARR_UPDATE)
      | (1 << ARR_FEATURE) | (1 << ARR_NODE) | (1 << ARR_LEAF) | (1 << ARR_THRESHOLD)
      | (1 << ARR_MAP));

  if (SOURCES > BANKS) begin : g_bad_banks
    $error("every fault of one cycle needs its own bank");
  end

  function automatic logic [ENTRY_W-1:0] pack_entry(
    pkt_id_t pkt_id, logic [FAULT_INDEX_W-1:0] index, logic [FAULT_ARRAY_W-1:0] array,
    fault_code_e code);
    return {pkt_id, index, array, code};
  endfunction

  // Faults of lower sources in this cycle
  function automatic logic [AHEAD_W-1:0] valid_below(logic [SOURCES-1:0] valid,
                                                     int unsigned source);
    logic [AHEAD_W-1:0] count;
    count = '0;
    for (int unsigned s = 0; s < SOURCES; s++) begin
      if (s < source) begin
        count = count + AHEAD_W'(valid[s]);
      end
    end
    return count;
  endfunction

  // ===========================================================================
  // Acceptance
  // ===========================================================================

  // Every fault is taken in source order while the queue has room. An entry
  // counts from the cycle it is taken until the host removes it, so entries
  // still in the write stage are part of the 64.
  fault_t [SOURCES-1:0]              source_fault;
  fault_t                            queue_fault;
  logic   [SOURCES-1:0]              fault_valid;
  logic   [SOURCES-1:0][AHEAD_W-1:0] ahead;
  logic   [SOURCES-1:0]              take;
  logic   [SOURCES-1:0]              dropped;
  logic   [AHEAD_W-1:0]              arrived;
  logic   [AHEAD_W-1:0]              taken;
  logic   [  OCC_W-1:0]              count_q;
  logic   [  OCC_W-1:0]              room;
  logic   [  PTR_W-1:0]              write_ptr_q;
  logic                              pop;

  // The queue's own fault is the last source
  assign source_fault = {queue_fault, fault_i};

  assign room         = OCC_FULL - count_q;
  assign arrived      = AHEAD_W'($countones(fault_valid));
  assign taken        = (OCC_W'(arrived) < room) ? arrived : AHEAD_W'(room);

  always_comb begin
    for (int unsigned s = 0; s < SOURCES; s++) begin
      fault_valid[s] = source_fault[s].valid;
    end
    for (int unsigned s = 0; s < SOURCES; s++) begin
      ahead[s]   = valid_below(fault_valid, s);
      take[s]    = source_fault[s].valid && (OCC_W'(ahead[s]) < room);
      dropped[s] = source_fault[s].valid && !take[s];
    end
  end

  // ===========================================================================
  // Write stage
  // ===========================================================================

  logic [SOURCES-1:0]             stage_valid_q;
  logic [SOURCES-1:0][ PTR_W-1:0] stage_slot_q;
  logic [SOURCES-1:0][CODE_W-1:0] stage_code_q;
  logic [SOURCES-1:0][CODE_W-1:0] fault_code;
  logic [AHEAD_W-1:0]             stage_count_q;
  logic [ BANK_W-1:0]             stage_first_q;

  for (genvar s = 0; s < SOURCES; s++) begin : g_encode
    sgb_secded_enc #(
      .DATA_W(ENTRY_W)
    ) u_encode (
      .data_i(pack_entry(
        source_fault[s].pkt_id, source_fault[s].index, source_fault[s].array, source_fault[s].code
      )),
      .code_o(fault_code[s])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
      stage_slot_q  <= '0;
      stage_count_q <= '0;
      stage_first_q <= '0;
      write_ptr_q   <= '0;
    end else begin
      stage_valid_q <= take;
      stage_count_q <= taken;
      stage_first_q <= write_ptr_q[BANK_W-1:0];
      write_ptr_q   <= write_ptr_q + PTR_W'(taken);
      for (int unsigned s = 0; s < SOURCES; s++) begin
        stage_slot_q[s] <= write_ptr_q + PTR_W'(ahead[s]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s < SOURCES; s++) begin
      if (take[s]) begin
        stage_code_q[s] <= fault_code[s];
      end
    end
  end

  // ===========================================================================
  // Queue banks
  // ===========================================================================

  logic        [ BANKS-1:0]             bank_write;
  logic        [ BANKS-1:0][ ROW_W-1:0] bank_write_row;
  logic        [ BANKS-1:0][CODE_W-1:0] bank_write_code;
  logic        [ BANKS-1:0]             bank_read;
  logic        [ BANKS-1:0][CODE_W-1:0] bank_read_code;
  logic        [CODE_W-1:0]             inject_flip;
  logic                                 own_inject_done;
  ecc_inject_t                          inject_q;

  // The flip goes to the first entry written in the cycle
  sgb_ecc_inject #(
    .CODE_W(CODE_W),
    .ARRAY (ARR_FAULT_QUEUE)
  ) u_inject (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .inject_i(inject_q),
    .write_i (|stage_valid_q),
    .code_i  ('0),
    .code_o  (inject_flip),
    .done_o  (own_inject_done)
  );

  always_comb begin
    bank_write      = '0;
    bank_write_row  = '0;
    bank_write_code = '0;
    for (int unsigned b = 0; b < BANKS; b++) begin
      for (int unsigned s = 0; s < SOURCES; s++) begin
        if (stage_valid_q[s] && (32'(stage_slot_q[s][BANK_W-1:0]) == b)) begin
          bank_write[b]      = 1'b1;
          bank_write_row[b]  = bank_write_row[b] | stage_slot_q[s][PTR_W-1:BANK_W];
          bank_write_code[b] = bank_write_code[b] | stage_code_q[s];
        end
      end
      if (32'(stage_first_q) == b) begin
        bank_write_code[b] = bank_write_code[b] ^ inject_flip;
      end
    end
  end

  logic [  PTR_W-1:0] read_ptr_q;
  logic [  OCC_W-1:0] stored_q;
  logic               fetch_q;
  logic [ BANK_W-1:0] fetch_bank_q;
  logic               head_valid_q;
  logic [ENTRY_W-1:0] head_q;
  logic               head_ce_q;
  logic               head_ue_q;
  logic               queue_ce_q;
  logic               queue_ue_q;
  logic [  PTR_W-1:0] queue_position_q;
  logic               fetch;
  logic [ENTRY_W-1:0] read_entry;
  logic               read_ce;
  logic               read_ue;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    assign bank_read[b] = fetch && (read_ptr_q[BANK_W-1:0] == BANK_W'(b));

    sgb_ram_1r1w #(
      .WIDTH(CODE_W),
      .DEPTH(BANK_DEPTH)
    ) u_bank (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (bank_write[b]),
      .waddr_i(bank_write_row[b]),
      .wdata_i(bank_write_code[b]),
      .re_i   (bank_read[b]),
      .raddr_i(read_ptr_q[PTR_W-1:BANK_W]),
      .rdata_o(bank_read_code[b])
    );
  end

  // ===========================================================================
  // Read side
  // ===========================================================================

  assign fetch = (stored_q != '0) && !fetch_q && (!head_valid_q || pop);

  sgb_secded_dec #(
    .DATA_W(ENTRY_W)
  ) u_decode (
    .code_i(bank_read_code[fetch_bank_q]),
    .data_o(read_entry),
    .ce_o  (read_ce),
    .ue_o  (read_ue)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q      <= '0;
      read_ptr_q   <= '0;
      stored_q     <= '0;
      fetch_q      <= 1'b0;
      fetch_bank_q <= '0;
      head_valid_q <= 1'b0;
      head_q       <= '0;
    end else begin
      count_q  <= count_q + OCC_W'(taken) - OCC_W'(pop);
      stored_q <= stored_q + OCC_W'(stage_count_q) - OCC_W'(fetch);
      fetch_q  <= fetch;
      if (fetch) begin
        read_ptr_q   <= read_ptr_q + 1'b1;
        fetch_bank_q <= read_ptr_q[BANK_W-1:0];
      end

      if (pop) begin
        head_valid_q <= 1'b0;
      end
      // An uncorrectable entry is returned as read
      if (fetch_q) begin
        head_valid_q <= 1'b1;
        head_q       <= read_entry;
      end
    end
  end

  // ===========================================================================
  // Check of the removed entry
  // ===========================================================================

  // The head's check result is reported when the host removes it. The head is
  // always the last entry fetched, so its position is one below the read
  // pointer. A corrected entry enters its fault in the next cycle, when the
  // removal has left room for it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_ce_q        <= 1'b0;
      head_ue_q        <= 1'b0;
      queue_ce_q       <= 1'b0;
      queue_ue_q       <= 1'b0;
      queue_position_q <= '0;
    end else begin
      if (fetch_q) begin
        head_ce_q <= read_ce;
        head_ue_q <= read_ue;
      end
      queue_ce_q <= pop && head_ce_q;
      queue_ue_q <= pop && head_ue_q;
      if (pop) begin
        queue_position_q <= read_ptr_q - 1'b1;
      end
    end
  end

  assign queue_fault.valid  = queue_ce_q;
  assign queue_fault.code   = FAULT_ECC_CORRECTED;
  assign queue_fault.array  = FAULT_ARRAY_W'(ARR_FAULT_QUEUE);
  assign queue_fault.index  = FAULT_INDEX_W'(queue_position_q);
  assign queue_fault.pkt_id = '0;

  // ===========================================================================
  // Error counters
  // ===========================================================================

  // Events of one cycle are summed over the sources first and added to the
  // counters a cycle later.
  logic [ARRAYS-1:0][EVENT_W-1:0] corrected_events_q;
  logic [ARRAYS-1:0][EVENT_W-1:0] uncorrected_events_q;
  logic [ARRAYS-1:0][       31:0] corrected_q;
  logic [ARRAYS-1:0][       31:0] uncorrected_q;
  logic [ARRAYS-1:0][       31:0] scrub_passes_q;
  logic [ARRAYS-1:0]              round_seen_q;
  logic [ARRAYS-1:0]              round_seen;
  logic [      31:0]              rounds_q;

  logic [ARRAYS-1:0][EVENT_W-1:0] corrected_events;
  logic [ARRAYS-1:0][EVENT_W-1:0] uncorrected_events;

  assign round_seen = round_seen_q | (scrub_wrap_i & SCRUBBED);

  // The queue's own words count with the events of the units
  always_comb begin
    for (int unsigned a = 0; a < ARRAYS; a++) begin
      corrected_events[a]   = EVENT_W'((a == 32'(ARR_FAULT_QUEUE)) && queue_ce_q);
      uncorrected_events[a] = EVENT_W'((a == 32'(ARR_FAULT_QUEUE)) && queue_ue_q);
      for (int unsigned s = 0; s < FAULT_SOURCES; s++) begin
        corrected_events[a]   = corrected_events[a] + EVENT_W'(ecc_count_i[s][a].corrected);
        uncorrected_events[a] = uncorrected_events[a] + EVENT_W'(ecc_count_i[s][a].uncorrected);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      corrected_events_q   <= '0;
      uncorrected_events_q <= '0;
    end else begin
      corrected_events_q   <= corrected_events;
      uncorrected_events_q <= uncorrected_events;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      corrected_q    <= '0;
      uncorrected_q  <= '0;
      scrub_passes_q <= '0;
      round_seen_q   <= '0;
      rounds_q       <= '0;
    end else begin
      for (int unsigned a = 0; a < ARRAYS; a++) begin
        corrected_q[a]   <= corrected_q[a] + 32'(corrected_events_q[a]);
        uncorrected_q[a] <= uncorrected_q[a] + 32'(uncorrected_events_q[a]);
        if (scrub_wrap_i[a]) begin
          scrub_passes_q[a] <= scrub_passes_q[a] + 32'd1;
        end
      end

      // A round ends when every scrubbed array has wrapped since the last one
      if (round_seen == SCRUBBED) begin
        round_seen_q <= '0;
        rounds_q     <= rounds_q + 32'd1;
      end else begin
        round_seen_q <= round_seen;
      end
    end
  end

  // ===========================================================================
  // Status outputs
  // ===========================================================================

  logic                        init_done_q;
  logic                        overflow_q;
  logic                        overflow_pulse_q;
  logic [SCRUB_INTERVAL_W-1:0] scrub_interval_q;
  logic                        inject_written_q;
  logic                        inject_rearm_q;
  logic                        flip_done;

  // A corrected last entry leaves the queue empty for the cycle before its
  // fault is taken, so the pending flag covers that cycle.
  assign init_done_o          = init_done_q;
  assign fault_pending_o      = (count_q != '0) || queue_ce_q;
  assign fault_overflow_o     = overflow_pulse_q;
  assign scrub_cfg_o.enable   = init_done_q && (scrub_interval_q != '0);
  assign scrub_cfg_o.interval = scrub_interval_q;
  assign ecc_inject_o         = inject_q;
  assign flip_done            = inject_done_i || own_inject_done;

  // ===========================================================================
  // Register window
  // ===========================================================================

  reg_rsp_t                  rsp_q;
  logic                      access;
  logic                      access_wait;
  logic     [           7:0] offset;
  logic                      counter_offset;
  logic                      passes_offset;
  logic     [   ARRAY_W-1:0] counter_array;
  logic     [   ARRAY_W-1:0] passes_array;
  logic     [REG_DATA_W-1:0] read_data;
  logic                      write_error;
  logic                      write_flags;
  logic                      write_interval;
  logic                      write_inject;
  logic                      arm_refused;

  assign reg_rsp_o = rsp_q;
  assign offset = reg_req_i.addr[7:0];

  // The head entry may still be in the write stage or on its way from a bank
  assign access_wait = !reg_req_i.write && (offset == OFF_FAULT_LO || offset == OFF_FAULT_HI)
                    && !head_valid_q && (count_q != '0);
  assign access = reg_req_i.valid && !rsp_q.ready && !access_wait;

  assign counter_offset = (offset >= OFF_ECC_COUNTERS)
                       && (32'(offset[7:3] - OFF_ECC_COUNTERS[7:3]) < ARRAYS);
  assign counter_array = ARRAY_W'(offset[7:3] - OFF_ECC_COUNTERS[7:3]);
  assign passes_offset  = (offset >= OFF_SCRUB_PASSES_ARRAY)
                       && (32'(offset[7:2] - OFF_SCRUB_PASSES_ARRAY[7:2]) < ARRAYS);
  assign passes_array = ARRAY_W'(offset[7:2] - OFF_SCRUB_PASSES_ARRAY[7:2]);

  assign pop = access && !reg_req_i.write && (offset == OFF_FAULT_HI) && head_valid_q;

  always_comb begin
    read_data = '0;
    if (counter_offset) begin
      read_data = offset[2] ? uncorrected_q[counter_array] : corrected_q[counter_array];
    end else if (passes_offset) begin
      read_data = scrub_passes_q[passes_array];
    end else begin
      unique case (offset)
        OFF_FAULT_COUNT: read_data = REG_DATA_W'(count_q);
        OFF_FAULT_LO: read_data = head_valid_q ? head_q[31:0] : '0;
        OFF_FAULT_HI: read_data = head_valid_q ? head_q[63:32] : '0;
        OFF_FAULT_FLAGS: read_data = {31'd0, overflow_q};
        OFF_SCRUB_INTERVAL: read_data = REG_DATA_W'(scrub_interval_q);
        OFF_ECC_INJECT:
        read_data = {
          9'd0,
          inject_q.double_bit,
          inject_q.bit_b,
          inject_q.bit_a,
          inject_q.array,
          inject_q.arm || inject_rearm_q
        };
        OFF_SCRUB_PASSES: read_data = rounds_q;
        default: read_data = '0;
      endcase
    end
  end

  // An arming that names no array is refused, because no unit would ever clear its ARM
  assign arm_refused    = reg_req_i.wdata[0] && (32'(reg_req_i.wdata[5:1]) >= ARRAYS);

  assign write_flags    = access && reg_req_i.write && (offset == OFF_FAULT_FLAGS);
  assign write_interval = access && reg_req_i.write && (offset == OFF_SCRUB_INTERVAL);
  assign write_inject   = access && reg_req_i.write && (offset == OFF_ECC_INJECT) && !arm_refused;
  assign write_error    = !(write_flags || write_interval || write_inject);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q            <= '0;
      init_done_q      <= 1'b0;
      overflow_q       <= 1'b0;
      overflow_pulse_q <= 1'b0;
      scrub_interval_q <= SCRUB_INTERVAL_RESET;
      inject_q         <= '0;
      inject_written_q <= 1'b0;
      inject_rearm_q   <= 1'b0;
    end else begin
      rsp_q <= '0;
      if (access) begin
        rsp_q.ready <= 1'b1;
        rsp_q.error <= reg_req_i.write && write_error;
        rsp_q.rdata <= reg_req_i.write ? '0 : read_data;
      end

      init_done_q      <= init_done_units_i;
      overflow_pulse_q <= |dropped;

      // A drop in the same cycle as the clear keeps the flag set
      if (write_flags && reg_req_i.wdata[0]) begin
        overflow_q <= 1'b0;
      end
      if (|dropped) begin
        overflow_q <= 1'b1;
      end

      if (write_interval) begin
        scrub_interval_q <= reg_req_i.wdata[SCRUB_INTERVAL_W-1:0];
      end

      // A unit that has applied a flip ignores ARM until it sees it low. A new
      // arming written beside a flip, including one reported in the cycle after
      // the write, is therefore held low for one cycle and reads as armed.
      inject_written_q <= write_inject;
      if (write_inject) begin
        inject_q.arm        <= reg_req_i.wdata[0] && !flip_done;
        inject_rearm_q      <= reg_req_i.wdata[0] && flip_done;
        inject_q.array      <= array_e'(reg_req_i.wdata[5:1]);
        inject_q.bit_a      <= reg_req_i.wdata[13:6];
        inject_q.bit_b      <= reg_req_i.wdata[21:14];
        inject_q.double_bit <= reg_req_i.wdata[22];
      end else if (flip_done) begin
        inject_q.arm   <= 1'b0;
        inject_rearm_q <= inject_written_q && (inject_q.arm || inject_rearm_q);
      end else if (inject_rearm_q) begin
        inject_q.arm   <= 1'b1;
        inject_rearm_q <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic [BANKS-1:0] bank_claims;

  always_comb begin
    bank_claims = '0;
    for (int unsigned s = 0; s < SOURCES; s++) begin
      if (stage_valid_q[s]) begin
        bank_claims = bank_claims ^ (BANKS'(1) << stage_slot_q[s][BANK_W-1:0]);
      end
    end
  end

  `SGB_ASSERT(count_in_range, count_q <= OCC_FULL)
  `SGB_ASSERT(count_matches_entries,
              32'(count_q) == 32'(stage_count_q) + 32'(stored_q) + 32'(fetch_q) + 32'(head_valid_q))
  `SGB_ASSERT(stage_count_matches, 32'(stage_count_q) == $countones(stage_valid_q))
  `SGB_ASSERT(one_entry_per_bank, $countones(bank_claims) == $countones(stage_valid_q))
  `SGB_ASSERT(taken_count, $countones(take) == 32'(taken))
  `SGB_ASSERT(drop_only_when_full, (|dropped) |-> (32'(count_q) + 32'(taken) == FAULT_QUEUE_DEPTH))
  `SGB_ASSERT(no_fetch_when_empty, fetch |-> (stored_q != '0))
  `SGB_ASSERT(pop_only_valid_head, pop |-> head_valid_q)
  `SGB_ASSERT(fetch_lands_in_head, fetch_q |-> !head_valid_q)
  `SGB_ASSERT(ready_is_one_cycle, rsp_q.ready |=> !rsp_q.ready)
  `SGB_ASSERT(ready_only_for_request, rsp_q.ready |-> reg_req_i.valid)
  `SGB_ASSERT(request_held_while_waiting,
              reg_req_i.valid && access_wait && !rsp_q.ready |=> reg_req_i.valid && $stable
              (reg_req_i))
  `SGB_ASSERT(request_window, reg_req_i.valid |-> (reg_req_i.addr[15:8] == REG_BASE_ERROR[15:8]))
  `SGB_ASSERT(rearm_while_low, inject_rearm_q |-> !inject_q.arm)
  `SGB_ASSERT(queue_fault_after_removal, queue_ce_q |-> $past(pop && head_ce_q))
  `SGB_ASSERT(queue_fault_finds_room, queue_ce_q |-> (count_q < OCC_FULL))
  `SGB_ASSERT(head_checked_once, !(head_ce_q && head_ue_q))
  `SGB_ASSERT(armed_array_exists,
              (inject_q.arm || inject_rearm_q) |-> (32'(inject_q.array) < ARRAYS))
  `SGB_ASSERT_KNOWN(fault_valid_known, fault_valid)
  `SGB_ASSERT_KNOWN(request_valid_known, reg_req_i.valid)

endmodule
