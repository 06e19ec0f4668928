// =============================================================================
// sgb_ingress_parser.sv : Ethernet, IPv4 and UDP frame acceptance
// =============================================================================

module sgb_ingress_parser
  import sgb_pkg::*;
  import sgb_ingress_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input logic active_i,

  input  logic [DATA_W-1:0] s_axis_tdata_i,
  input  logic [KEEP_W-1:0] s_axis_tkeep_i,
  input  logic              s_axis_tvalid_i,
  input  logic              s_axis_tlast_i,
  input  logic              s_axis_tuser_i,
  output logic              s_axis_tready_o,

  input  logic accept_i,
  input  logic buffer_overrun_i,
  input  logic frame_slot_i,
  output logic frame_start_o,

  output pay_beat_t beat_o,
  output logic      beat_valid_o,
  output logic      busy_o,

  input  reg_req_t                 reg_req_i,
  output reg_rsp_t                 reg_rsp_o,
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
  // Frame layout
  // ===========================================================================

  localparam int unsigned BEAT_IDX_W = 8;
  localparam int unsigned FRAME_POS_W = BEAT_IDX_W + 4;
  localparam int unsigned HDR_FIRST = 12;
  localparam int unsigned HDR_LAST = 39;
  localparam int unsigned DECISION_BEAT = 5;
  localparam int unsigned TYPE_PLAIN = 12;
  localparam int unsigned TYPE_VLAN = 16;
  localparam int unsigned IP_START_PLAIN = 14;
  localparam int unsigned IP_START_VLAN = 18;
  localparam int unsigned IP_HDR_BYTES = 20;
  localparam int unsigned UDP_HDR_BYTES = 8;
  localparam int unsigned IP_TOTAL_MIN = IP_HDR_BYTES + UDP_HDR_BYTES + PKT_HDR_BYTES;
  localparam int unsigned PAYLOAD_PLAIN = IP_START_PLAIN + IP_HDR_BYTES + UDP_HDR_BYTES;
  localparam int unsigned PAYLOAD_VLAN = IP_START_VLAN + IP_HDR_BYTES + UDP_HDR_BYTES;
  localparam int unsigned UDP_LANE_PLAIN = (PAYLOAD_PLAIN - 1) % KEEP_W;
  localparam int unsigned UDP_LANE_VLAN = (PAYLOAD_VLAN - 1) % KEEP_W;
  localparam logic [KEEP_W-1:0] SOP_KEEP_PLAIN = {KEEP_W{1'b1}} << (PAYLOAD_PLAIN % KEEP_W);
  localparam logic [KEEP_W-1:0] SOP_KEEP_VLAN = {KEEP_W{1'b1}} << (PAYLOAD_VLAN % KEEP_W);
  localparam logic [15:0] TPID_VLAN = 16'h8100;
  localparam logic [15:0] ETHERTYPE_IPV4 = 16'h0800;
  localparam logic [7:0] IP_VERSION_IHL = 8'h45;
  localparam logic [7:0] IP_PROTO_UDP = 8'd17;
  localparam logic [15:0] FRAGMENT_MASK = 16'h3FFF;
  localparam int unsigned FILTER_WRAP = int'(ARR_FILTER);

  typedef logic [BEAT_IDX_W-1:0] beat_idx_t;
  typedef logic [FRAME_POS_W-1:0] frame_pos_t;

  // ===========================================================================
  // Input beat
  // ===========================================================================

  logic      in_frame_q;
  beat_idx_t beat_idx_q;
  logic      beat;
  logic      first_beat;
  logic      last_beat;

  // Ready is 1 from the first cycle after the internal reset ends
  assign s_axis_tready_o = active_i;
  assign beat            = s_axis_tvalid_i && s_axis_tready_o;
  assign first_beat      = beat && !in_frame_q;
  assign last_beat       = beat && s_axis_tlast_i;
  assign frame_start_o   = first_beat;

  logic [KEEP_W-1:0][7:0] lane;

  assign lane = s_axis_tdata_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_frame_q <= 1'b0;
      beat_idx_q <= '0;
    end else begin
      if (beat) begin
        in_frame_q <= !s_axis_tlast_i;
        if (s_axis_tlast_i) begin
          beat_idx_q <= '0;
        end else if (beat_idx_q != '1) begin
          beat_idx_q <= beat_idx_q + 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Header capture
  // ===========================================================================

  logic [HDR_LAST:HDR_FIRST][7:0] hdr_q;

  always_ff @(posedge clk_i) begin
    if (beat) begin
      for (int unsigned b = HDR_FIRST; b <= HDR_LAST; b++) begin
        if (beat_idx_q == beat_idx_t'(b / KEEP_W)) begin
          hdr_q[b] <= lane[b%KEEP_W];
        end
      end
    end
  end

  // Bytes 40 to 43 are only read in the decision beat, straight from the bus
  function automatic logic [7:0] hdr_byte(input int unsigned pos,
                                          input logic [HDR_LAST:HDR_FIRST][7:0] hdr,
                                          input logic [KEEP_W-1:0][7:0] now);
    if (pos > HDR_LAST) begin
      return now[pos%KEEP_W];
    end
    return hdr[pos];
  endfunction

  function automatic logic [15:0] hdr_word(input int unsigned pos,
                                           input logic [HDR_LAST:HDR_FIRST][7:0] hdr,
                                           input logic [KEEP_W-1:0][7:0] now);
    return {hdr_byte(pos, hdr, now), hdr_byte(pos + 1, hdr, now)};
  endfunction

  // ===========================================================================
  // VLAN tag and IPv4 header checksum
  // ===========================================================================

  logic        tagged_q;
  logic        tagged_now;
  logic [19:0] checksum_q;
  logic [19:0] checksum_beat;

  assign tagged_now = (beat_idx_q == beat_idx_t'(TYPE_PLAIN / KEEP_W))
                    ? ({lane[TYPE_PLAIN%KEEP_W], lane[TYPE_PLAIN%KEEP_W+1]} == TPID_VLAN) : tagged_q;

  always_comb begin
    int unsigned ip_start;
    int unsigned pos;
    ip_start      = tagged_now ? IP_START_VLAN : IP_START_PLAIN;
    checksum_beat = '0;
    for (int unsigned k = 0; k < KEEP_W / 2; k++) begin
      pos = 32'(beat_idx_q) * KEEP_W + 2 * k;
      if (pos >= ip_start && pos < ip_start + IP_HDR_BYTES) begin
        checksum_beat = checksum_beat + 20'({lane[2*k], lane[2*k+1]});
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tagged_q   <= 1'b0;
      checksum_q <= '0;
    end else if (beat) begin
      if (first_beat) begin
        tagged_q   <= 1'b0;
        checksum_q <= '0;
      end else begin
        tagged_q   <= tagged_now;
        checksum_q <= checksum_q + checksum_beat;
      end
    end
  end

  // ===========================================================================
  // Decision
  // ===========================================================================

  logic                 not_ready_q;
  logic                 not_ready_now;
  logic                 decided_q;
  logic                 accepted_q;
  logic                 decision_beat;
  logic                 early_end;
  logic                 udp_complete;
  logic          [16:0] checksum_fold1;
  logic          [15:0] checksum_fold2;
  logic          [15:0] ethertype;
  logic          [ 7:0] ip_version_ihl;
  logic          [15:0] ip_total;
  logic          [15:0] ip_fragment;
  logic          [ 7:0] ip_protocol;
  logic          [31:0] ip_dest;
  logic          [15:0] udp_dest;
  logic          [15:0] udp_length;
  logic                 filter_hit;
  pkt_id_t              next_id_q;
  parse_reason_e        reason;
  logic                 decide;
  logic                 accept;
  frame_pos_t           payload_last;

  assign not_ready_now  = first_beat ? (!accept_i || buffer_overrun_i) : not_ready_q;
  assign decision_beat  = beat && !decided_q && (beat_idx_q == beat_idx_t'(DECISION_BEAT));
  assign early_end      = last_beat && !decided_q && (beat_idx_q < beat_idx_t'(DECISION_BEAT));
  assign udp_complete   = tagged_q ? s_axis_tkeep_i[UDP_LANE_VLAN] : s_axis_tkeep_i[UDP_LANE_PLAIN];

  assign checksum_fold1 = {1'b0, checksum_q[15:0]} + 17'(checksum_q[19:16]);
  assign checksum_fold2 = checksum_fold1[15:0] + 16'(checksum_fold1[16]);

  always_comb begin
    if (tagged_q) begin
      ethertype = hdr_word(TYPE_VLAN, hdr_q, lane);
      ip_version_ihl = hdr_byte(IP_START_VLAN, hdr_q, lane);
      ip_total = hdr_word(IP_START_VLAN + 2, hdr_q, lane);
      ip_fragment = hdr_word(IP_START_VLAN + 6, hdr_q, lane);
      ip_protocol = hdr_byte(IP_START_VLAN + 9, hdr_q, lane);
      ip_dest = {
        hdr_word(IP_START_VLAN + 16, hdr_q, lane), hdr_word(IP_START_VLAN + 18, hdr_q, lane)
      };
      udp_dest = hdr_word(IP_START_VLAN + IP_HDR_BYTES + 2, hdr_q, lane);
      udp_length = hdr_word(IP_START_VLAN + IP_HDR_BYTES + 4, hdr_q, lane);
    end else begin
      ethertype = hdr_word(TYPE_PLAIN, hdr_q, lane);
      ip_version_ihl = hdr_byte(IP_START_PLAIN, hdr_q, lane);
      ip_total = hdr_word(IP_START_PLAIN + 2, hdr_q, lane);
      ip_fragment = hdr_word(IP_START_PLAIN + 6, hdr_q, lane);
      ip_protocol = hdr_byte(IP_START_PLAIN + 9, hdr_q, lane);
      ip_dest = {
        hdr_word(IP_START_PLAIN + 16, hdr_q, lane), hdr_word(IP_START_PLAIN + 18, hdr_q, lane)
      };
      udp_dest = hdr_word(IP_START_PLAIN + IP_HDR_BYTES + 2, hdr_q, lane);
      udp_length = hdr_word(IP_START_PLAIN + IP_HDR_BYTES + 4, hdr_q, lane);
    end
  end

  sgb_ingress_filter u_filter (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .lookup_i       (decision_beat),
    .lookup_addr_i  (ip_dest),
    .lookup_port_i  (udp_dest),
    .lookup_pkt_id_i(next_id_q),
    .hit_o          (filter_hit),
    .reg_req_i      (reg_req_i),
    .reg_rsp_o      (reg_rsp_o),
    .fault_o        (fault_o),
    .ecc_count_o    (ecc_count_o),
    .scrub_cfg_i    (scrub_cfg_i),
    .ecc_inject_i   (ecc_inject_i),
    .inject_done_o  (inject_done_o),
    .init_done_o    (init_done_o),
    .scrub_wrap_o   (scrub_wrap_o[FILTER_WRAP])
  );

  for (genvar a = 0; a < ARRAYS; a++) begin : g_wrap_unused
    if (a != FILTER_WRAP) begin : g_zero
      assign scrub_wrap_o[a] = 1'b0;
    end
  end

  // Checks in frame order, the first failing one is the reason
  always_comb begin
    reason = PARSE_REASON_NONE;
    if (not_ready_now) begin
      reason = PARSE_REASON_NOT_READY;
    end else if (early_end || (s_axis_tlast_i && !udp_complete)) begin
      reason = PARSE_REASON_RUNT;
    end else if (ethertype != ETHERTYPE_IPV4) begin
      reason = PARSE_REASON_ETHERTYPE;
    end else if (ip_version_ihl != IP_VERSION_IHL) begin
      reason = PARSE_REASON_IP_HEADER;
    end else if (checksum_fold2 != 16'hFFFF) begin
      reason = PARSE_REASON_IP_CHECKSUM;
    end else if ((ip_fragment & FRAGMENT_MASK) != '0) begin
      reason = PARSE_REASON_FRAGMENT;
    end else if (ip_protocol != IP_PROTO_UDP) begin
      reason = PARSE_REASON_PROTOCOL;
    end else if (ip_total < 16'(IP_TOTAL_MIN) || ip_total > 16'(IP_TOTAL_MAX)
                 || udp_length != ip_total - 16'(IP_HDR_BYTES)) begin
      reason = PARSE_REASON_LENGTH;
    end else if (!filter_hit) begin
      reason = PARSE_REASON_FILTER;
    end
  end

  assign decide = decision_beat || early_end;
  assign accept = decision_beat && (reason == PARSE_REASON_NONE);

  // Frame position of the last payload byte, later bytes are padding
  assign payload_last = frame_pos_t'(tagged_q ? IP_START_VLAN : IP_START_PLAIN)
                      + frame_pos_t'(ip_total) - 1'b1;

  // ===========================================================================
  // Packet state
  // ===========================================================================

  pkt_id_t                    pkt_id_q;
  logic                       slot_q;
  frame_pos_t                 payload_last_q;
  logic       [PAY_LEN_W-1:0] pay_len_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      not_ready_q    <= 1'b0;
      decided_q      <= 1'b0;
      accepted_q     <= 1'b0;
      next_id_q      <= '0;
      pkt_id_q       <= '0;
      slot_q         <= 1'b0;
      payload_last_q <= '0;
      pay_len_q      <= '0;
    end else begin
      if (first_beat) begin
        not_ready_q <= not_ready_now;
        slot_q      <= frame_slot_i;
      end
      if (decide) begin
        decided_q <= 1'b1;
      end
      if (accept) begin
        accepted_q     <= 1'b1;
        next_id_q      <= next_id_q + 1'b1;
        pkt_id_q       <= next_id_q;
        payload_last_q <= payload_last;
        pay_len_q      <= PAY_LEN_W'(udp_length - 16'(UDP_HDR_BYTES));
      end
      if (last_beat) begin
        decided_q  <= 1'b0;
        accepted_q <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Payload beats
  // ===========================================================================

  frame_pos_t              last_pos;
  frame_pos_t              beat_pos;
  logic       [KEEP_W-1:0] sop_mask;
  logic       [KEEP_W-1:0] end_mask;
  logic       [KEEP_W-1:0] keep;
  logic                    carrying;
  logic                    short_frame;
  pay_beat_t               beat_d;
  pay_beat_t               beat_q;
  logic                    beat_valid_q;

  assign last_pos = accept ? payload_last : payload_last_q;
  assign beat_pos = frame_pos_t'({beat_idx_q, 3'b000});
  assign sop_mask = tagged_q ? SOP_KEEP_VLAN : SOP_KEEP_PLAIN;

  always_comb begin
    end_mask = '0;
    for (int unsigned i = 0; i < KEEP_W; i++) begin
      end_mask[i] = (beat_pos + frame_pos_t'(i)) <= last_pos;
    end
  end

  assign keep = s_axis_tkeep_i & end_mask & (accept ? sop_mask : '1);
  assign carrying = accept || (beat && accepted_q && (|keep || s_axis_tlast_i));
  assign short_frame = (beat_pos + frame_pos_t'(KEEP_W) <= last_pos)
                    || (!s_axis_tkeep_i[last_pos[2:0]] && (beat_pos <= last_pos));

  always_comb begin
    beat_d                     = '0;
    beat_d.data                = s_axis_tdata_i;
    beat_d.keep                = keep;
    beat_d.sop                 = accept;
    beat_d.eop                 = s_axis_tlast_i;
    beat_d.pkt_id              = accept ? next_id_q : pkt_id_q;
    beat_d.model_slot          = slot_q;
    beat_d.length              = accept ? PAY_LEN_W'(udp_length - 16'(UDP_HDR_BYTES)) : pay_len_q;
    beat_d.status.tuser_error  = s_axis_tlast_i && s_axis_tuser_i;
    beat_d.status.length_error = s_axis_tlast_i && short_frame;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
    end else begin
      beat_valid_q <= carrying;
    end
  end

  always_ff @(posedge clk_i) begin
    if (carrying) begin
      beat_q <= beat_d;
    end
  end

  assign beat_o       = beat_q;
  assign beat_valid_o = beat_valid_q;
  // Dropped frames hold IDLE at 0 as well
  assign busy_o       = accepted_q || beat_valid_q || in_frame_q;

  // ===========================================================================
  // Counters
  // ===========================================================================

  count_inc_t count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q                       <= '0;
      count_q[CNT_FRAMES]           <= last_beat;
      count_q[CNT_PACKETS]          <= accept;
      count_q[CNT_DROP_NOT_READY]   <= decide && (reason == PARSE_REASON_NOT_READY);
      count_q[CNT_DROP_RUNT]        <= decide && (reason == PARSE_REASON_RUNT);
      count_q[CNT_DROP_ETHERTYPE]   <= decide && (reason == PARSE_REASON_ETHERTYPE);
      count_q[CNT_DROP_IP_HEADER]   <= decide && (reason == PARSE_REASON_IP_HEADER);
      count_q[CNT_DROP_IP_CHECKSUM] <= decide && (reason == PARSE_REASON_IP_CHECKSUM);
      count_q[CNT_DROP_FRAGMENT]    <= decide && (reason == PARSE_REASON_FRAGMENT);
      count_q[CNT_DROP_PROTOCOL]    <= decide && (reason == PARSE_REASON_PROTOCOL);
      count_q[CNT_DROP_LENGTH]      <= decide && (reason == PARSE_REASON_LENGTH);
      count_q[CNT_DROP_FILTER]      <= decide && (reason == PARSE_REASON_FILTER);
    end
  end

  assign count_inc_o = count_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SGB_ASSERT(no_output_before_decision, carrying |-> accept || accepted_q)
  `SGB_ASSERT(one_decision_per_frame, decide |-> !decided_q)
  `SGB_ASSERT(sop_keeps_payload, beat_valid_q && beat_q.sop && !beat_q.eop |-> beat_q.keep != '0)
  `SGB_ASSERT(packets_are_decided, accepted_q |-> decided_q)
  `SGB_ASSERT(keep_contiguous, beat |-> ((s_axis_tkeep_i + 1'b1) & s_axis_tkeep_i) == '0)
  `SGB_ASSERT(partial_only_last, beat && !s_axis_tlast_i |-> s_axis_tkeep_i == '1)
  `SGB_COVER(tagged_packet, accept && tagged_q)
  `SGB_COVER(back_to_back_frames, first_beat && beat_valid_q && beat_q.eop)
  `SGB_COVER(padding_eop, beat_valid_q && beat_q.eop && beat_q.keep == '0)
  `SGB_COVER(short_packet, beat_valid_q && beat_q.status.length_error)
  `SGB_ASSERT_KNOWN(valid_known, beat_valid_o)
  `SGB_ASSERT_KNOWN(input_valid_known, s_axis_tvalid_i)

endmodule
