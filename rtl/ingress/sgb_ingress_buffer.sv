// =============================================================================
// sgb_ingress_buffer.sv : payload beat FIFO with SECDED and bypass
// =============================================================================

module sgb_ingress_buffer
  import sgb_pkg::*;
  import sgb_ingress_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input pay_beat_t beat_i,
  input logic      beat_valid_i,

  output pay_beat_t beat_o,
  output logic      beat_valid_o,
  input  logic      beat_ready_i,

  output logic        overrun_o,
  output logic        busy_o,
  output count_inc_t  count_inc_o,
  output fault_t      fault_o,
  output ecc_counts_t ecc_count_o,
  input  ecc_inject_t ecc_inject_i,
  output logic        inject_done_o
);

  `include "sgb_assert.svh"

  // ===========================================================================
  // Entry layout
  // ===========================================================================

  localparam int unsigned BUF_DEPTH = INGRESS_BEATS;
  localparam int unsigned ADDR_W = $clog2(BUF_DEPTH);
  localparam int unsigned COUNT_W = ADDR_W + 1;
  localparam int unsigned SKID = 2;
  localparam int unsigned SKID_COUNT_W = $clog2(SKID + 1);

  localparam int unsigned ENTRY_W = $bits(ingress_entry_t);
  localparam int unsigned CODE_W = ENTRY_W + secded_check_w(ENTRY_W);

  typedef logic [COUNT_W-1:0] count_t;

  function automatic logic majority(input logic [BOUNDARY_COPIES:0] votes);
    int unsigned ones;
    ones = 0;
    for (int unsigned i = 0; i <= BOUNDARY_COPIES; i++) begin
      ones += int'(votes[i]);
    end
    return ones > BOUNDARY_COPIES / 2;
  endfunction

  // ===========================================================================
  // Occupancy
  // ===========================================================================

  count_t                       ram_count_q;
  logic      [      ADDR_W-1:0] write_ptr_q;
  logic      [      ADDR_W-1:0] read_ptr_q;
  logic                         inflight_q;
  logic      [      ADDR_W-1:0] inflight_addr_q;
  logic      [SKID_COUNT_W-1:0] skid_count_q;
  pay_beat_t [        SKID-1:0] skid_q;
  logic                         store_empty;

  assign store_empty = (ram_count_q == '0) && !inflight_q && (skid_count_q == '0);

  // ===========================================================================
  // Overrun state
  // ===========================================================================

  logic        overrun_q;
  logic        overrun_eop_q;
  logic        overrun_sop_q;
  pay_beat_t   overrun_beat_q;
  pkt_status_t overrun_status_q;
  logic        ecc_pkt_q;

  // ===========================================================================
  // Candidate beat
  // ===========================================================================

  logic        candidate_valid;
  logic        candidate_synth;
  pay_beat_t   candidate;
  pay_beat_t   synth;

  always_comb begin
    synth                  = overrun_beat_q;
    synth.data             = '0;
    synth.keep             = '0;
    synth.sop              = overrun_sop_q;
    synth.eop              = 1'b1;
    synth.status           = overrun_eop_q ? overrun_status_q : beat_i.status;
    synth.status.overrun   = 1'b1;
    synth.status.ecc_error = 1'b0;
  end

  assign candidate_synth = overrun_q && (overrun_eop_q || (beat_valid_i && beat_i.eop));
  assign candidate_valid = overrun_q ? candidate_synth : beat_valid_i;
  assign candidate       = overrun_q ? synth : beat_i;

  // ===========================================================================
  // Routing
  // ===========================================================================

  logic                    pop_skid;
  logic                    pop_bypass;
  logic                    land;
  logic                    route_bypass;
  logic                    inject_armed;
  logic                    route_skid;
  logic                    ram_room;
  logic                    push_direct;
  logic                    ram_write;
  logic                    ram_read;
  logic                    stored;
  logic                    loss;
  logic [SKID_COUNT_W-1:0] skid_after_pop;

  assign pop_skid = (skid_count_q != '0) && beat_ready_i;
  assign land = inflight_q;
  assign skid_after_pop = skid_count_q - SKID_COUNT_W'(pop_skid);
  // An armed injection sends the next beat through the array to take the flip
  assign inject_armed = ecc_inject_i.arm && (ecc_inject_i.array == ARR_INGRESS_BUF);
  assign route_bypass = store_empty && !inject_armed;
  assign route_skid = !store_empty && (ram_count_q == '0) && !inflight_q
                     && (skid_after_pop < SKID_COUNT_W'(SKID)) && !inject_armed;
  assign ram_room = ram_count_q != count_t'(BUF_DEPTH);
  assign pop_bypass = candidate_valid && route_bypass && beat_ready_i;
  assign push_direct = candidate_valid && ((route_bypass && !beat_ready_i) || route_skid);
  assign ram_write = candidate_valid && !route_bypass && !route_skid && ram_room;
  assign stored = pop_bypass || push_direct || ram_write;
  assign loss = candidate_valid && !candidate_synth && !stored;
  assign ram_read = (ram_count_q != '0)
                    && (skid_after_pop + SKID_COUNT_W'(land) <= SKID_COUNT_W'(1));

  assign overrun_o = overrun_q || loss;

  // ===========================================================================
  // RAM
  // ===========================================================================

  ingress_entry_t              write_entry;
  logic           [CODE_W-1:0] write_code;
  logic           [CODE_W-1:0] write_code_injected;
  logic           [CODE_W-1:0] read_code;
  ingress_entry_t              read_entry;
  logic                        read_ce;
  logic                        read_ue;

  always_comb begin
    write_entry                   = '0;
    write_entry.overrun_copy      = {BOUNDARY_COPIES{candidate.status.overrun}};
    write_entry.length_error_copy = {BOUNDARY_COPIES{candidate.status.length_error}};
    write_entry.tuser_error_copy  = {BOUNDARY_COPIES{candidate.status.tuser_error}};
    write_entry.slot_copy         = {BOUNDARY_COPIES{candidate.model_slot}};
    write_entry.eop_copy          = {BOUNDARY_COPIES{candidate.eop}};
    write_entry.sop_copy          = {BOUNDARY_COPIES{candidate.sop}};
    write_entry.data              = candidate.data;
    write_entry.keep              = candidate.keep;
    write_entry.sop               = candidate.sop;
    write_entry.eop               = candidate.eop;
    write_entry.model_slot        = candidate.model_slot;
    write_entry.length            = candidate.length;
    write_entry.tuser_error       = candidate.status.tuser_error;
    write_entry.length_error      = candidate.status.length_error;
    write_entry.overrun           = candidate.status.overrun;
  end

  sgb_secded_enc #(
    .DATA_W(ENTRY_W)
  ) u_enc (
    .data_i(write_entry),
    .code_o(write_code)
  );

  sgb_ecc_inject #(
    .CODE_W(CODE_W),
    .ARRAY (ARR_INGRESS_BUF)
  ) u_inject (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .inject_i(ecc_inject_i),
    .write_i (ram_write),
    .code_i  (write_code),
    .code_o  (write_code_injected),
    .done_o  (inject_done_o)
  );

  sgb_ram_1r1w #(
    .WIDTH(CODE_W),
    .DEPTH(BUF_DEPTH)
  ) u_ram (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .we_i   (ram_write),
    .waddr_i(write_ptr_q),
    .wdata_i(write_code_injected),
    .re_i   (ram_read),
    .raddr_i(read_ptr_q),
    .rdata_o(read_code)
  );

  sgb_secded_dec #(
    .DATA_W(ENTRY_W)
  ) u_dec (
    .code_i(read_code),
    .data_o(read_entry),
    .ce_o  (read_ce),
    .ue_o  (read_ue)
  );

  // ===========================================================================
  // Landing beat
  // ===========================================================================

  pay_beat_t land_beat;
  logic      land_ue;
  logic      land_ce;
  logic      land_sop;
  pkt_id_t   last_id_q;

  // The word holds no packet ID. Beats leave the store in packet order, and the
  // parser numbers the packets one by one, so a landing beat takes the ID of the
  // packet before it, one more when its start (kept by majority) opens a packet.
  assign land_sop = majority({read_entry.sop_copy, read_entry.sop});

  assign land_ue = land && read_ue;
  assign land_ce = land && read_ce;

  always_comb begin
    land_beat                     = '0;
    land_beat.data                = read_entry.data;
    land_beat.keep                = read_entry.keep;
    land_beat.sop                 = land_sop;
    land_beat.eop                 = majority({read_entry.eop_copy, read_entry.eop});
    land_beat.pkt_id              = land_sop ? last_id_q + 1'b1 : last_id_q;
    land_beat.model_slot          = majority({read_entry.slot_copy, read_entry.model_slot});
    land_beat.length              = read_entry.length;
    land_beat.status.tuser_error  = majority({read_entry.tuser_error_copy,
                                              read_entry.tuser_error});
    land_beat.status.length_error = majority({read_entry.length_error_copy,
                                              read_entry.length_error});
    land_beat.status.overrun      = majority({read_entry.overrun_copy, read_entry.overrun});
    land_beat.status.ecc_error    = read_ue;
  end

  // ===========================================================================
  // Skid stage
  // ===========================================================================

  logic      push;
  pay_beat_t push_beat;
  logic      push_slot;

  assign push      = land || push_direct;
  assign push_slot = skid_after_pop[0];

  always_comb begin
    push_beat                  = land ? land_beat : candidate;
    push_beat.status.ecc_error = push_beat.status.ecc_error || ecc_pkt_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skid_count_q <= '0;
    end else begin
      skid_count_q <= skid_after_pop + SKID_COUNT_W'(push);
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop_skid) begin
      skid_q[0] <= skid_q[1];
    end
    if (push) begin
      skid_q[push_slot] <= push_beat;
    end
  end

  always_comb begin
    if (skid_count_q != '0) begin
      beat_o       = skid_q[0];
      beat_valid_o = 1'b1;
    end else begin
      beat_o                  = candidate;
      beat_o.status.ecc_error = candidate.status.ecc_error || ecc_pkt_q;
      beat_valid_o            = candidate_valid && route_bypass;
    end
  end

  // ID of the latest packet whose beat has landed or passed by the RAM, all ones
  // before the first packet, which is numbered 0
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_id_q <= '1;
    end else if (land) begin
      last_id_q <= land_beat.pkt_id;
    end else if (pop_bypass || push_direct) begin
      last_id_q <= candidate.pkt_id;
    end
  end

  // ===========================================================================
  // Pointers
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_count_q     <= '0;
      write_ptr_q     <= '0;
      read_ptr_q      <= '0;
      inflight_q      <= 1'b0;
      inflight_addr_q <= '0;
    end else begin
      ram_count_q <= ram_count_q + count_t'(ram_write) - count_t'(ram_read);
      inflight_q  <= ram_read;
      if (ram_write) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (ram_read) begin
        read_ptr_q      <= read_ptr_q + 1'b1;
        inflight_addr_q <= read_ptr_q;
      end
    end
  end

  // ===========================================================================
  // Overrun and error tracking
  // ===========================================================================

  logic leave_eop;

  // An eop leaves the packet state once it is pushed or handed on in bypass
  assign leave_eop = (push && push_beat.eop) || (pop_bypass && candidate.eop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overrun_q        <= 1'b0;
      overrun_eop_q    <= 1'b0;
      overrun_sop_q    <= 1'b0;
      overrun_status_q <= '0;
      ecc_pkt_q        <= 1'b0;
    end else begin
      if (loss) begin
        overrun_q     <= 1'b1;
        overrun_sop_q <= candidate.sop;
        if (candidate.eop) begin
          overrun_eop_q    <= 1'b1;
          overrun_status_q <= candidate.status;
        end
      end else if (candidate_synth) begin
        if (stored) begin
          overrun_q     <= 1'b0;
          overrun_eop_q <= 1'b0;
        end else if (!overrun_eop_q) begin
          overrun_eop_q    <= 1'b1;
          overrun_status_q <= beat_i.status;
        end
      end

      if (push && land_ue && !land_beat.eop) begin
        ecc_pkt_q <= 1'b1;
      end else if (leave_eop) begin
        ecc_pkt_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (loss) begin
      overrun_beat_q <= candidate;
    end
  end

  // ===========================================================================
  // Counters and faults
  // ===========================================================================

  count_inc_t  count_q;
  fault_t      fault_q;
  ecc_counts_t ecc_count_q;
  logic        overrun_fault_pending_q;
  pkt_id_t     overrun_fault_id_q;
  logic        ecc_fault;
  logic        overrun_fault;

  assign ecc_fault     = land_ce || land_ue;
  assign overrun_fault = loss || overrun_fault_pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q                 <= '0;
      fault_q                 <= '0;
      ecc_count_q             <= '0;
      overrun_fault_pending_q <= 1'b0;
      overrun_fault_id_q      <= '0;
    end else begin
      count_q                                  <= '0;
      count_q[CNT_PKT_OVERRUN]                 <= loss;
      count_q[CNT_PKT_BUFFER_ECC]              <= land_ue && !ecc_pkt_q;

      // One RAM read lands per cycle
      ecc_count_q                              <= '0;
      ecc_count_q[ARR_INGRESS_BUF].corrected   <= ECC_COUNT_W'(land_ce);
      ecc_count_q[ARR_INGRESS_BUF].uncorrected <= ECC_COUNT_W'(land_ue);

      fault_q                                  <= '0;
      if (ecc_fault) begin
        fault_q.valid  <= 1'b1;
        fault_q.code   <= land_ue ? FAULT_ECC_UNCORRECTED : FAULT_ECC_CORRECTED;
        fault_q.array  <= FAULT_ARRAY_W'(ARR_INGRESS_BUF);
        fault_q.index  <= FAULT_INDEX_W'(inflight_addr_q);
        fault_q.pkt_id <= land_beat.pkt_id;
      end else if (overrun_fault) begin
        fault_q.valid  <= 1'b1;
        fault_q.code   <= FAULT_OVERRUN;
        fault_q.pkt_id <= loss ? candidate.pkt_id : overrun_fault_id_q;
      end

      // An overrun that meets an ECC fault waits one cycle
      if (loss) begin
        overrun_fault_pending_q <= ecc_fault;
        overrun_fault_id_q      <= candidate.pkt_id;
      end else if (!ecc_fault) begin
        overrun_fault_pending_q <= 1'b0;
      end
    end
  end

  assign count_inc_o = count_q;
  assign fault_o     = fault_q;
  assign ecc_count_o = ecc_count_q;
  assign busy_o      = !store_empty || overrun_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SGB_ASSERT(output_held, beat_valid_o && !beat_ready_i |=> beat_valid_o && $stable(beat_o))
  `SGB_ASSERT(ram_count_in_range, ram_count_q <= count_t'(BUF_DEPTH))
  `SGB_ASSERT(skid_count_in_range, skid_count_q <= SKID_COUNT_W'(SKID))
  `SGB_ASSERT(landing_has_room, land |-> skid_after_pop < SKID_COUNT_W'(SKID))
  `SGB_ASSERT(no_write_when_full, ram_write |-> ram_room)
  `SGB_ASSERT(no_read_when_empty, ram_read |-> ram_count_q != '0)
  `SGB_ASSERT(no_new_packet_in_overrun, overrun_q && beat_valid_i |-> !beat_i.sop)
  `SGB_ASSERT(synth_eop_only_in_overrun, candidate_synth |-> overrun_q)
  `SGB_ASSERT(single_push, !(land && push_direct))
  `SGB_ASSERT(one_pass_per_cycle, $onehot0({land, pop_bypass, push_direct}))
  `SGB_ASSERT(direct_id_in_order, (pop_bypass || push_direct)
              |-> candidate.pkt_id == (candidate.sop ? last_id_q + 1'b1 : last_id_q))
  `SGB_ASSERT(ecc_fault_first, ecc_fault |=> fault_q.valid && fault_q.code != FAULT_OVERRUN)
  `SGB_COVER(beat_lost, loss)
  `SGB_COVER(lost_sop, loss && candidate.sop)
  `SGB_COVER(eop_waits_for_room, candidate_synth && !stored)
  `SGB_COVER(uncorrectable_read, land_ue)
  `SGB_COVER(full_rate_drain, land && pop_skid && ram_read)
  `SGB_ASSERT_KNOWN(valid_known, beat_valid_o)
  `SGB_ASSERT_KNOWN(overrun_known, overrun_o)

endmodule
