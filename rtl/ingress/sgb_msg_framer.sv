// =============================================================================
// sgb_msg_framer.sv : message boundaries, format checks, sequence tracking
// =============================================================================

module sgb_msg_framer
  import sgb_pkg::*;
  import sgb_ingress_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input  pay_beat_t beat_i,
  input  logic      beat_valid_i,
  output logic      beat_ready_o,

  input  host_state_op_t host_op_i,
  input  logic           host_op_valid_i,
  output logic           host_op_ready_o,

  output frm_item_t item_o,
  output logic      item_valid_o,
  input  logic      item_ready_i,

  input  gap_declare_t gap_declare_i,
  output logic         gap_event_o,
  output logic         packet_discard_o,
  output logic         packet_discard_slot_o,
  output logic         busy_o,

  input  reg_req_t   reg_req_i,
  output reg_rsp_t   reg_rsp_o,
  output count_inc_t count_inc_o,
  output fault_t     fault_o
);

  `include "sgb_assert.svh"

  // ===========================================================================
  // Positions
  // ===========================================================================

  // A position counts bytes from lane 0 of the packet's first beat, so the
  // byte at position f always sits in lane f mod 8 of beat f div 8.
  localparam int unsigned POS_W = 12;
  localparam int unsigned BEAT_W = POS_W - 3;
  localparam int unsigned LEN_W = 7;
  localparam int unsigned WINDOW = 2 * KEEP_W;
  localparam int unsigned PARTITION_BYTE = 0;
  localparam int unsigned FLAG_BYTE = 1;
  localparam int unsigned COUNT_LO = 2;
  localparam int unsigned SEQ_LO = 8;

  typedef logic [POS_W-1:0] pos_t;
  typedef logic [BEAT_W-1:0] beat_idx_t;

  function automatic pos_t beat_base(input beat_idx_t j);
    return {j, 3'b000};
  endfunction

  function automatic beat_idx_t beat_of(input pos_t pos);
    return beat_idx_t'(pos >> 3);
  endfunction

  // A byte has arrived when it lies in an earlier beat or in one of the first
  // fill lanes of the current beat
  function automatic logic arrived(input pos_t pos, input beat_idx_t beat, input logic [3:0] fill);
    return (beat_of(pos) < beat) || ((beat_of(pos) == beat) && ({1'b0, pos[2:0]} < fill));
  endfunction

  // ===========================================================================
  // Processing stage
  // ===========================================================================

  logic                                    stage_valid;
  logic                                    stage_host;
  logic           [       DATA_W-1:0]      stage_data;
  logic                                    stage_eop;
  logic                                    stage_empty;
  logic                                    stage_body;
  logic           [              3:0]      stage_fill;
  pkt_status_t                             stage_status;
  host_state_op_t                          stage_host_op;
  beat_idx_t                               stage_beat;
  logic           [              1:0]      step;
  logic           [       DATA_W-1:0]      prev_data;
  logic                                    in_pkt;

  // Packet
  logic           [              2:0]      sop_lane_q;
  pos_t                                    payload_end_q;
  logic           [    PAY_LEN_W-1:0]      payload_len_q;
  pkt_id_t                                 pkt_id_q;
  logic                                    slot_q;
  logic           [              7:0]      partition_q;
  logic           [PKT_HDR_BYTES-1:0][7:0] hdr_q;

  // Classification
  logic                                    classified_q;
  logic                                    dup_q;
  logic                                    gapped_q;
  msg_count_t                              skip_q;
  msg_count_t                              hdr_count_q;

  // Current message
  pos_t                                    msg_start_q;
  logic                                    msg_len_valid_q;
  logic           [        LEN_W-1:0]      msg_len_q;
  logic                                    msg_head_q;
  logic           [   MSG_BEAT_W-1:0]      msg_beat_q;
  msg_count_t                              msg_count_q;
  pos_t                                    next_start_q;
  logic                                    next_done_q;
  logic                                    next_bad_q;

  // Outcome
  logic                                    format_q;
  logic                                    failed_q;
  logic                                    done_q;

  // ===========================================================================
  // Window over the previous and the current beat
  // ===========================================================================

  logic           [       WINDOW-1:0][7:0] window;
  logic           [       KEEP_W-1:0][7:0] cur_lane;
  pos_t                                    cur_base;

  assign window   = {stage_data, prev_data};
  assign cur_lane = stage_data;
  assign cur_base = beat_base(stage_beat);

  function automatic logic [7:0] window_byte(input pos_t pos, input pos_t base,
                                             input logic [WINDOW-1:0][7:0] win);
    logic [3:0] offset;
    offset = 4'(pos + pos_t'(KEEP_W) - base);
    return win[offset];
  endfunction

  // ===========================================================================
  // Packet header
  // ===========================================================================

  logic      [PKT_HDR_BYTES-1:0][7:0] hdr_now;
  pos_t                               hdr_end;
  beat_idx_t                          hdr_beat;

  always_comb begin
    pos_t pos;
    for (int unsigned k = 0; k < PKT_HDR_BYTES; k++) begin
      pos        = pos_t'(sop_lane_q) + pos_t'(k);
      hdr_now[k] = (beat_of(pos) == stage_beat) ? cur_lane[pos[2:0]] : hdr_q[k];
    end
  end

  assign hdr_end  = pos_t'(sop_lane_q) + pos_t'(PKT_HDR_BYTES - 1);
  assign hdr_beat = beat_of(hdr_end);

  // ===========================================================================
  // Beat status
  // ===========================================================================

  logic is_beat;
  logic is_eop;
  logic fail_now;
  logic beat_ok;

  assign is_beat  = stage_valid && !stage_host;
  assign is_eop   = is_beat && stage_eop && !stage_body;
  // An uncorrectable buffer word aborts the packet at its end, like tuser,
  // and the messages go on from the words as read.
  assign fail_now = is_eop && (stage_status.overrun || stage_status.length_error);
  assign beat_ok  = is_beat && !fail_now && !failed_q;

  // ===========================================================================
  // Sequence classification
  // ===========================================================================

  logic                   partition_bad;
  logic                   hdr_arrived;
  logic                   classify_now;
  logic       [SEQ_W-1:0] hdr_seq;
  msg_count_t             hdr_count;
  logic                   hdr_restart;
  logic                   class_dup;
  logic                   class_partial;
  logic                   class_gapped;
  msg_count_t             class_skip;
  logic                   class_format;
  logic                   class_done;

  assign partition_bad = beat_ok && (stage_beat == '0)
                      && (hdr_now[PARTITION_BYTE] >= 8'(PARTITIONS));
  assign hdr_arrived = arrived(hdr_end, stage_beat, stage_fill);
  assign classify_now = beat_ok && !classified_q && !format_q && (stage_beat == hdr_beat)
                     && hdr_arrived;

  assign hdr_seq = hdr_now[SEQ_LO+:8];
  assign hdr_count = hdr_now[COUNT_LO+:2];
  assign hdr_restart = hdr_now[FLAG_BYTE][0];

  // First message start, from the payload length
  always_comb begin
    class_format = 1'b0;
    class_done   = 1'b0;
    if (!class_dup) begin
      if (hdr_count == '0) begin
        class_done   = payload_len_q == PAY_LEN_W'(PKT_HDR_BYTES);
        class_format = !class_done;
      end else begin
        class_format = payload_len_q < PAY_LEN_W'(PKT_HDR_BYTES + MSG_MIN_BYTES);
      end
    end
  end

  // ===========================================================================
  // Current message
  // ===========================================================================

  logic                  msg_open;
  logic                  msg_en;
  logic                  skipped;
  logic                  len_ready;
  logic [          15:0] len_field;
  logic                  len_new;
  logic                  len_bad;
  logic                  len_ok;
  logic                  head_ready;
  logic                  head_new;
  logic                  head_open;
  logic                  msg_ok;
  logic [     LEN_W-1:0] msg_len;
  logic [MSG_BEAT_W-1:0] last_beat;
  pos_t                  msg_last;
  pos_t                  beat_start;
  pos_t                  beat_end;
  logic                  beat_last;
  logic                  beat_due;
  logic                  last_arrived;
  logic                  tail_due;
  logic                  msg_end;
  logic                  started;
  pos_t                  next_start;
  logic                  last_of_count;

  // A message is counted once its four header bytes have arrived with a good
  // LENGTH. The second pass of a cut last beat sends no full message beat and
  // only closes the message that the frame cut.
  assign msg_open = is_beat && !failed_q && classified_q && !dup_q && !format_q && !done_q;
  assign msg_en = msg_open && !fail_now;
  assign skipped = msg_count_q < skip_q;
  assign len_ready = arrived(msg_start_q + 1'b1, stage_beat, stage_fill);
  assign len_field = {
    window_byte(msg_start_q + 1'b1, cur_base, window), window_byte(msg_start_q, cur_base, window)
  };
  assign len_new = msg_open && !msg_len_valid_q && len_ready;
  assign len_bad    = len_new && (len_field < 16'(MSG_MIN_BYTES) || len_field > 16'(MSG_MAX_BYTES)
                   || (msg_start_q + pos_t'(len_field) > payload_end_q));
  assign len_ok = msg_len_valid_q || (len_new && !len_bad);
  assign head_ready = arrived(msg_start_q + pos_t'(MSG_HDR_BYTES - 1), stage_beat, stage_fill);
  assign head_new = msg_open && !msg_head_q && head_ready && len_ok;
  assign head_open = msg_open && head_ready && len_ok;
  assign msg_ok = msg_en && len_ok;
  assign msg_len = msg_len_valid_q ? msg_len_q : len_field[LEN_W-1:0];
  assign last_beat = MSG_BEAT_W'((msg_len - 1'b1) >> 3);
  assign msg_last = msg_start_q + pos_t'(msg_len) - 1'b1;
  assign beat_start = msg_start_q + pos_t'({msg_beat_q, 3'b000});
  assign beat_last = msg_beat_q == last_beat;
  assign beat_end = beat_last ? msg_last : beat_start + pos_t'(KEEP_W - 1);
  assign beat_due = msg_ok && arrived(beat_end, stage_beat, stage_fill);
  assign last_arrived = arrived(msg_last, stage_beat, stage_fill);
  assign tail_due = beat_due && !beat_last && (msg_beat_q + 1'b1 == last_beat) && last_arrived;
  assign msg_end = beat_due && (beat_last || tail_due);
  assign started = !skipped && (msg_beat_q != '0);

  assign next_start = msg_start_q + pos_t'(len_field);
  assign last_of_count = msg_count_q + 1'b1 == hdr_count_q;

  // ===========================================================================
  // Items of the beat
  // ===========================================================================

  logic              emit_beat;
  logic              emit_tail;
  logic              emit_close;
  logic              emit_token;
  logic              token_wait;
  logic              done_after;
  logic              incomplete;
  logic              header_open;
  logic              format_new;
  logic              format_any;
  logic        [1:0] item_total;
  framer_sel_e       item_sel;
  logic              out_can_load;
  logic              item_load;
  logic              beat_done;

  assign emit_beat = beat_due && !skipped;
  assign emit_tail = tail_due && !skipped;
  assign done_after = done_q || (msg_end && next_done_q);

  // A good last beat must close the structure. Anything still open is a
  // format error, and a message already begun gets a closing beat.
  assign incomplete  = is_eop && !fail_now && !failed_q && classified_q && !dup_q && !format_q
                    && !done_after && !(msg_end && next_bad_q);
  assign header_open = is_eop && !classified_q && !format_q && !fail_now && !failed_q
                    && !classify_now;
  assign format_new  = partition_bad || len_bad || (msg_end && next_bad_q) || incomplete
                    || header_open || (classify_now && class_format && !class_dup);
  assign format_any = format_q || format_new;

  // The closing beat of a cut message carries the bytes that arrived
  assign emit_close = is_beat && !failed_q && !skipped && !msg_end
                   && ((fail_now && (started || head_open))
                    || (is_eop && !fail_now && (started || beat_due)));
  assign token_wait = classify_now && is_eop;
  assign emit_token = is_eop && !(classified_q && dup_q);

  assign item_total = stage_host ? 2'd1
                    : 2'(emit_beat) + 2'(emit_tail) + 2'(emit_close) + 2'(emit_token);

  // Beat, then tail or closing beat, then token
  always_comb begin
    item_sel = FRAMER_SEL_NONE;
    if (stage_valid) begin
      if (stage_host) begin
        item_sel = FRAMER_SEL_HOST;
      end else begin
        unique case (step)
          2'd0: begin
            if (emit_beat) begin
              item_sel = FRAMER_SEL_BEAT;
            end else if (emit_close) begin
              item_sel = FRAMER_SEL_CLOSE;
            end else if (emit_token) begin
              item_sel = FRAMER_SEL_TOKEN;
            end
          end
          2'd1: begin
            if (emit_tail) begin
              item_sel = FRAMER_SEL_TAIL;
            end else if (emit_beat && emit_close) begin
              item_sel = FRAMER_SEL_CLOSE;
            end else if (emit_token) begin
              item_sel = FRAMER_SEL_TOKEN;
            end
          end
          default: begin
            if (emit_token) begin
              item_sel = FRAMER_SEL_TOKEN;
            end
          end
        endcase
      end
    end
  end

  assign out_can_load = !item_valid_o || item_ready_i;
  assign item_load    = (item_sel != FRAMER_SEL_NONE) && out_can_load
                     && !(item_sel == FRAMER_SEL_TOKEN && token_wait);
  assign beat_done    = stage_valid && ((item_total == '0)
                     || (item_load && (step == item_total - 1'b1)));

  // ===========================================================================
  // Item contents
  // ===========================================================================

  logic                   commit;
  frm_item_t              item_d;
  msg_tag_t               tag;
  logic      [KEEP_W-1:0] beat_landed;

  assign commit = classified_q && !dup_q && !format_any && !failed_q && !fail_now
               && !stage_status.tuser_error && !stage_status.ecc_error;

  // Bytes of the current message beat that arrived
  always_comb begin
    for (int unsigned i = 0; i < KEEP_W; i++) begin
      beat_landed[i] = arrived(beat_start + pos_t'(i), stage_beat, stage_fill);
    end
  end

  always_comb begin
    tag            = '0;
    tag.pkt_id     = pkt_id_q;
    tag.msg_idx    = msg_count_q[MSG_IDX_W-1:0];
    tag.partition  = partition_q[PART_W-1:0];
    tag.gapped     = classified_q && gapped_q;
    tag.model_slot = slot_q;
  end

  always_comb begin
    pos_t                  start;
    logic [MSG_BEAT_W-1:0] index;
    logic [           3:0] offset;
    pos_t                  remain;

    item_d     = '0;
    item_d.tag = tag;
    start      = beat_start;
    index      = msg_beat_q;
    if (item_sel == FRAMER_SEL_TAIL) begin
      start = beat_start + pos_t'(KEEP_W);
      index = msg_beat_q + 1'b1;
    end
    offset = 4'(start + pos_t'(KEEP_W) - cur_base);
    remain = pos_t'(msg_len) - pos_t'({index, 3'b000});

    unique case (item_sel)
      FRAMER_SEL_BEAT, FRAMER_SEL_TAIL: begin
        item_d.kind  = ITEM_MSG;
        item_d.beat  = index;
        item_d.first = index == '0;
        item_d.last  = index == last_beat;
        for (int unsigned i = 0; i < KEEP_W; i++) begin
          item_d.data[8*i+:8] = (32'(offset) + i < WINDOW) ? window[offset+4'(i)] : 8'h00;
          item_d.keep[i]      = pos_t'(i) < remain;
        end
      end
      FRAMER_SEL_CLOSE: begin
        item_d.kind  = ITEM_MSG;
        item_d.beat  = msg_beat_q;
        item_d.first = fail_now && (msg_beat_q == '0);
        item_d.last  = 1'b1;
        for (int unsigned i = 0; i < KEEP_W; i++) begin
          item_d.data[8*i+:8] = (32'(offset) + i < WINDOW) ? window[offset+4'(i)] : 8'h00;
          item_d.keep[i]      = fail_now && beat_landed[i] && (pos_t'(i) < remain);
        end
      end
      FRAMER_SEL_TOKEN: begin
        item_d.kind        = ITEM_TOKEN;
        item_d.tag.msg_idx = '0;
        item_d.commit      = commit;
      end
      FRAMER_SEL_HOST: begin
        item_d.kind       = ITEM_HOST;
        item_d.tag        = '0;
        item_d.data[31:0] = stage_host_op.symbol;
        item_d.host_op    = stage_host_op.op;
      end
      default: begin
        item_d.kind = ITEM_MSG;
      end
    endcase
  end

  // ===========================================================================
  // Output register
  // ===========================================================================

  frm_item_t item_q;
  logic      item_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      item_valid_q <= 1'b0;
    end else if (out_can_load) begin
      item_valid_q <= item_load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (item_load) begin
      item_q <= item_d;
    end
  end

  assign item_o       = item_q;
  assign item_valid_o = item_valid_q;

  // ===========================================================================
  // Input stage
  // ===========================================================================

  logic       packet_start;
  logic [2:0] sop_lane;

  sgb_msg_stage #(
    .BEAT_W(BEAT_W)
  ) u_stage (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .beat_i         (beat_i),
    .beat_valid_i   (beat_valid_i),
    .beat_ready_o   (beat_ready_o),
    .host_op_i      (host_op_i),
    .host_op_valid_i(host_op_valid_i),
    .host_op_ready_o(host_op_ready_o),
    .beat_done_i    (beat_done),
    .item_load_i    (item_load),
    .start_o        (packet_start),
    .sop_lane_o     (sop_lane),
    .valid_o        (stage_valid),
    .host_o         (stage_host),
    .data_o         (stage_data),
    .eop_o          (stage_eop),
    .empty_o        (stage_empty),
    .body_o         (stage_body),
    .fill_o         (stage_fill),
    .status_o       (stage_status),
    .host_op_o      (stage_host_op),
    .beat_o         (stage_beat),
    .step_o         (step),
    .prev_data_o    (prev_data),
    .in_pkt_o       (in_pkt)
  );

  // ===========================================================================
  // Packet and message state
  // ===========================================================================

  logic       seq_commit;
  logic       length_cut;
  logic       format_set;
  logic [7:0] fault_partition;

  assign seq_commit = item_load && (item_sel == FRAMER_SEL_TOKEN) && commit;

  // A frame cut short of its IPv4 total length also counts as a format error
  assign length_cut = is_eop && stage_status.length_error && !(classified_q && dup_q);
  assign format_set = !format_q && ((classify_now && class_format && !class_dup)
                                 || (beat_done && (format_new || length_cut)));

  // partition_q loads only at the end of a good first beat, so a fault in the
  // first beat takes the PARTITION byte from the stage, or 0 from an empty beat.
  assign fault_partition = (stage_beat != '0) ? partition_q
                         : stage_empty ? 8'h00 : hdr_now[PARTITION_BYTE];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sop_lane_q      <= '0;
      payload_end_q   <= '0;
      payload_len_q   <= '0;
      pkt_id_q        <= '0;
      slot_q          <= 1'b0;
      partition_q     <= '0;
      hdr_q           <= '0;
      classified_q    <= 1'b0;
      dup_q           <= 1'b0;
      gapped_q        <= 1'b0;
      skip_q          <= '0;
      hdr_count_q     <= '0;
      msg_start_q     <= '0;
      msg_len_valid_q <= 1'b0;
      msg_len_q       <= '0;
      msg_head_q      <= 1'b0;
      msg_beat_q      <= '0;
      msg_count_q     <= '0;
      next_start_q    <= '0;
      next_done_q     <= 1'b0;
      next_bad_q      <= 1'b0;
      format_q        <= 1'b0;
      failed_q        <= 1'b0;
      done_q          <= 1'b0;
    end else if (packet_start) begin
      sop_lane_q      <= sop_lane;
      payload_end_q   <= pos_t'(sop_lane) + pos_t'(beat_i.length);
      payload_len_q   <= beat_i.length;
      pkt_id_q        <= beat_i.pkt_id;
      slot_q          <= beat_i.model_slot;
      partition_q     <= '0;
      classified_q    <= 1'b0;
      dup_q           <= 1'b0;
      gapped_q        <= 1'b0;
      skip_q          <= '0;
      msg_start_q     <= pos_t'(sop_lane) + pos_t'(PKT_HDR_BYTES);
      msg_len_valid_q <= 1'b0;
      msg_head_q      <= 1'b0;
      msg_beat_q      <= '0;
      msg_count_q     <= '0;
      format_q        <= 1'b0;
      failed_q        <= 1'b0;
      done_q          <= 1'b0;
    end else if (is_beat) begin
      hdr_q <= hdr_now;

      if (beat_ok && stage_beat == '0) begin
        partition_q <= hdr_now[PARTITION_BYTE];
      end

      // Classification loads in the beat's first cycle, because a token in
      // the same beat waits for it.
      if (classify_now) begin
        classified_q <= 1'b1;
        dup_q        <= class_dup;
        gapped_q     <= class_gapped;
        skip_q       <= class_skip;
        hdr_count_q  <= hdr_count;
        done_q       <= class_done;
        if (class_format) begin
          format_q <= 1'b1;
        end
      end

      if (beat_done) begin
        if (format_new) begin
          format_q <= 1'b1;
        end
        if (fail_now) begin
          failed_q <= 1'b1;
        end

        // Checks of the next message start, ready before this message ends
        if (len_new && !len_bad) begin
          msg_len_valid_q <= 1'b1;
          msg_len_q       <= len_field[LEN_W-1:0];
          next_start_q    <= next_start;
          next_done_q     <= last_of_count && (next_start == payload_end_q);
          if (last_of_count) begin
            next_bad_q <= next_start != payload_end_q;
          end else begin
            next_bad_q <= payload_end_q - next_start < pos_t'(MSG_MIN_BYTES);
          end
        end

        if (msg_end) begin
          msg_start_q     <= next_start_q;
          msg_len_valid_q <= 1'b0;
          msg_head_q      <= 1'b0;
          msg_beat_q      <= '0;
          msg_count_q     <= msg_count_q + 1'b1;
          done_q          <= next_done_q;
        end else begin
          if (head_new) begin
            msg_head_q <= 1'b1;
          end
          if (beat_due) begin
            msg_beat_q <= msg_beat_q + 1'b1;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Sequence state and declared gaps
  // ===========================================================================

  gap_declare_t gap;
  logic         tracker_busy;

  sgb_msg_tracker u_tracker (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .start_i           (packet_start),
    .first_beat_i      (beat_ok && (stage_beat == '0)),
    .partition_i       (hdr_now[PARTITION_BYTE][PART_W-1:0]),
    .classify_i        (classify_now),
    .seq_i             (hdr_seq),
    .count_i           (hdr_count),
    .restart_i         (hdr_restart),
    .class_dup_o       (class_dup),
    .class_partial_o   (class_partial),
    .class_gapped_o    (class_gapped),
    .class_skip_o      (class_skip),
    .commit_i          (seq_commit),
    .commit_partition_i(partition_q[PART_W-1:0]),
    .commit_gapped_i   (gapped_q),
    .commit_pkt_id_i   (pkt_id_q),
    .format_fault_i    (format_set),
    .gap_declare_i     (gap_declare_i),
    .gap_o             (gap),
    .busy_o            (tracker_busy),
    .reg_req_i         (reg_req_i),
    .reg_rsp_o         (reg_rsp_o)
  );

  // ===========================================================================
  // Counters, faults and gap events
  // ===========================================================================

  logic       token_out;
  logic       discard;
  count_inc_t count_q;
  fault_t     fault_q;
  logic       gap_q;
  logic       discard_q;
  logic       discard_slot_q;

  assign token_out = item_load && (item_sel == FRAMER_SEL_TOKEN);

  // A duplicate ends at its last beat without a token
  assign discard   = beat_done && is_eop && classified_q && dup_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q        <= '0;
      fault_q        <= '0;
      gap_q          <= 1'b0;
      discard_q      <= 1'b0;
      discard_slot_q <= 1'b0;
    end else begin
      count_q                            <= '0;
      count_q[CNT_PKT_TUSER_ERROR]       <= token_out && stage_status.tuser_error;
      count_q[CNT_PKT_FORMAT_ERROR]      <= format_set;
      count_q[CNT_PKT_DUPLICATE]         <= classify_now && class_dup;
      count_q[CNT_PKT_PARTIAL_DUPLICATE] <= classify_now && class_partial;
      count_q[CNT_MSG_DUPLICATE]         <= beat_done && head_new && skipped;
      count_q[CNT_GAPS]                  <= gap.valid;
      count_q[CNT_MESSAGES]              <= beat_done && head_new && !skipped;

      gap_q                              <= gap.valid;
      discard_q                          <= discard;
      discard_slot_q                     <= slot_q;

      fault_q                            <= '0;
      if (format_set) begin
        fault_q.valid  <= 1'b1;
        fault_q.code   <= FAULT_FORMAT;
        fault_q.index  <= FAULT_INDEX_W'(fault_partition);
        fault_q.pkt_id <= pkt_id_q;
      end else if (gap.valid) begin
        fault_q.valid  <= 1'b1;
        fault_q.code   <= FAULT_GAP;
        fault_q.index  <= FAULT_INDEX_W'(gap.partition);
        fault_q.pkt_id <= gap.pkt_id;
      end
    end
  end

  assign count_inc_o           = count_q;
  assign fault_o               = fault_q;
  assign gap_event_o           = gap_q;

  assign packet_discard_o      = discard_q;
  assign packet_discard_slot_o = discard_slot_q;

  // Busy until the model store has taken the discard
  assign busy_o                = in_pkt || stage_valid || item_valid_q || tracker_busy || discard_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SGB_ASSERT(item_held, item_valid_o && !item_ready_i |=> item_valid_o && $stable(item_o))
  `SGB_ASSERT(tail_follows_beat, emit_tail |-> emit_beat)
  `SGB_ASSERT(close_excludes_tail, emit_close |-> !emit_tail)
  `SGB_ASSERT(no_message_in_token_wait, token_wait |-> !beat_due)
  `SGB_ASSERT(length_from_window, len_new |-> msg_start_q + pos_t'(KEEP_W) >= cur_base)
  `SGB_ASSERT(beat_from_window, beat_due |-> beat_start + pos_t'(KEEP_W) > cur_base)
  `SGB_ASSERT(classified_before_message, beat_due |-> classified_q)
  `SGB_ASSERT(no_message_beat_at_cut, fail_now |-> !beat_due)
  `SGB_ASSERT(header_before_message_end, msg_end |-> msg_head_q || head_new)
  `SGB_COVER(two_beats_from_one, item_load && item_sel == FRAMER_SEL_TAIL)
  `SGB_COVER(closing_beat, item_load && item_sel == FRAMER_SEL_CLOSE)
  `SGB_COVER(closing_beat_with_bytes,
             item_load && item_sel == FRAMER_SEL_CLOSE && item_d.keep != '0)
  `SGB_COVER(header_in_cut_beat, fail_now && head_new)
  `SGB_COVER(message_ends_in_cut_beat, stage_body && msg_end)
  `SGB_COVER(token_waits_for_header, token_wait)
  `SGB_COVER(partial_duplicate, classify_now && class_partial)
  `SGB_COVER(duplicate, classify_now && class_dup)
  `SGB_COVER(host_item, item_load && item_sel == FRAMER_SEL_HOST)
  `SGB_ASSERT(commit_of_new_packet, seq_commit |-> classified_q && !dup_q)
  `SGB_ASSERT(packet_end_reported, beat_done && is_eop |-> token_out != discard)
  `SGB_ASSERT(skip_only_partial, (skip_q != '0) |-> classified_q && !dup_q)
  `SGB_ASSERT_KNOWN(item_valid_known, item_valid_o)

endmodule
