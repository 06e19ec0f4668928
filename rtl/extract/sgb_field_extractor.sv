// =============================================================================
// sgb_field_extractor.sv : message fields to FP32, symbol requests
// =============================================================================

module sgb_field_extractor
  import sgb_pkg::*;
  import sgb_extract_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input  frm_item_t item_i,
  input  logic      item_valid_i,
  output logic      item_ready_o,

  output sym_req_t sym_o,
  output logic     sym_valid_o,
  input  logic     sym_ready_i,

  output fld_item_t fld_o,
  output logic      fld_valid_o,
  input  logic      fld_ready_i,

  output logic busy_o,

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

  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned END_W = 7;
  localparam logic [3:0] FIRST_BEAT_START = {1'b1, 3'(MSG_HDR_BYTES)};

  // ===========================================================================
  // Tables
  // ===========================================================================

  logic                                     accept;
  logic                                     first_beat;
  logic [            7:0]                   type_byte;
  logic                                     lookup;
  logic [TYPE_DATA_W-1:0]                   type_data;
  logic                                     fields_valid;
  logic [     FIELDS-1:0][FIELD_DATA_W-1:0] field_data;
  logic                                     table_bad;
  logic                                     init_done;

  assign accept     = item_valid_i && item_ready_o;
  assign first_beat = accept && (item_i.kind == ITEM_MSG) && item_i.first;
  assign type_byte  = item_i.data[23:16];
  assign lookup     = first_beat && (type_byte < 8'(TYPES));

  sgb_field_tables u_tables (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .lookup_i       (lookup),
    .lookup_type_i  (type_byte[TYPE_W-1:0]),
    .lookup_pkt_id_i(item_i.tag.pkt_id),
    .type_o         (type_data),
    .fields_valid_o (fields_valid),
    .fields_o       (field_data),
    .table_bad_o    (table_bad),
    .reg_req_i      (reg_req_i),
    .reg_rsp_o      (reg_rsp_o),
    .fault_o        (fault_o),
    .ecc_count_o    (ecc_count_o),
    .scrub_cfg_i    (scrub_cfg_i),
    .ecc_inject_i   (ecc_inject_i),
    .inject_done_o  (inject_done_o),
    .init_done_o    (init_done),
    .scrub_wrap_o   (scrub_wrap_o)
  );

  assign init_done_o = init_done;

  // ===========================================================================
  // Lookup results of the current message
  // ===========================================================================

  // The type entry is registered at the first beat. The field row arrives
  // from the RAM while the first beat is processed, which uses it directly,
  // and is registered for the later beats.
  logic [            7:0]                   type_byte_q;
  logic [           15:0]                   msg_length_q;
  logic [TYPE_DATA_W-1:0]                   type_data_q;
  logic [     FIELDS-1:0][FIELD_DATA_W-1:0] field_data_q;

  always_ff @(posedge clk_i) begin
    if (first_beat) begin
      type_byte_q  <= type_byte;
      msg_length_q <= item_i.data[15:0];
      type_data_q  <= type_data;
    end
    if (fields_valid) begin
      field_data_q <= field_data;
    end
  end

  // ===========================================================================
  // Input stage
  // ===========================================================================

  logic                   in_valid_q;
  frm_item_t              in_item_q;
  logic      [DATA_W-1:0] previous_q;
  logic                   in_message_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q   <= 1'b0;
      in_message_q <= 1'b0;
    end else begin
      in_valid_q <= accept;
      if (accept && (item_i.kind == ITEM_MSG)) begin
        in_message_q <= !item_i.last;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      in_item_q <= item_i;
    end
    if (in_valid_q && (in_item_q.kind == ITEM_MSG)) begin
      previous_q <= in_item_q.data;
    end
  end

  // ===========================================================================
  // Message plan
  // ===========================================================================

  type_entry_t                          type_entry;
  field_entry_t [FIELDS-1:0]            field_entry;
  logic         [FIELDS-1:0]            field_legal;
  logic         [FIELDS-1:0][END_W-1:0] field_end;
  logic         [ END_W-1:0]            symbol_end;
  logic         [ END_W-1:0]            marker_end;
  logic         [ END_W-1:0]            handover;
  field_entry_t [FIELDS-1:0]            held_entry;
  logic         [FIELDS-1:0][END_W-1:0] held_end;
  logic         [FIELDS-1:0][      3:0] lane_start;
  logic         [FIELDS-1:0]            lane_size8;
  logic         [FIELDS-1:0]            lane_landed;
  logic                                 symbol_later;
  logic                                 symbol_landed;
  logic                                 handover_landed;
  msg_plan_t                            plan;

  // Beat that holds the byte before a field end
  function automatic logic [MSG_BEAT_W-1:0] last_beat(logic [END_W-1:0] field_end_byte);
    return MSG_BEAT_W'((field_end_byte - END_W'(1)) >> 3);
  endfunction

  assign type_entry = type_entry_t'(type_data_q);

  always_comb begin
    for (int unsigned f = 0; f < FIELDS; f++) begin
      field_entry[f] = field_entry_t'(in_item_q.first ? field_data[f] : field_data_q[f]);
      field_end[f] = END_W'(field_entry[f].offset) + (field_entry[f].size8 ? END_W'(8) : END_W'(4));
      // Header bytes are never a field, and raw FP32 and symbol fields are four bytes
      field_legal[f] = (field_entry[f].offset >= 6'(MSG_HDR_BYTES))
                    && !(field_entry[f].size8 && ((field_entry[f].kind == FIELD_RAW)
                                                  || (field_entry[f].kind == FIELD_SYMBOL)));
    end
  end

  // Only a four-byte field at OFFSET 4 ends in the first beat, in its upper
  // half. The lanes take that position there, so the byte select never waits
  // for the row that the RAM returns in the same cycle.
  always_comb begin
    for (int unsigned f = 0; f < FIELDS; f++) begin
      held_entry[f] = field_entry_t'(field_data_q[f]);
      if (in_item_q.first) begin
        lane_start[f] = FIRST_BEAT_START;
        lane_size8[f] = 1'b0;
      end else begin
        lane_start[f] = {
          held_entry[f].offset[5:3] == last_beat(
            END_W'(held_entry[f].offset) + (held_entry[f].size8 ? END_W'(8) : END_W'(4))
          ),
          held_entry[f].offset[2:0]
        };
        lane_size8[f] = held_entry[f].size8;
      end
    end
  end

  // Keep bit of each field's last byte, 0 where a frame cut the message before
  // that byte. The first beat takes lane 7 for the same reason as above.
  always_comb begin
    for (int unsigned f = 0; f < FIELDS; f++) begin
      held_end[f]    = END_W'(held_entry[f].offset) + (held_entry[f].size8 ? END_W'(8) : END_W'(4));
      lane_landed[f] = in_item_q.keep[3'(held_end[f]-END_W'(1))];
      if (in_item_q.first) begin
        lane_landed[f] = in_item_q.keep[KEEP_W-1];
      end
    end
  end

  // Handover point: the later end of the symbol and marker fields
  assign symbol_end      = field_end[type_entry.symbol];
  assign marker_end      = field_end[type_entry.marker];
  assign handover        = (symbol_end > marker_end) ? symbol_end : marker_end;

  // Arrival of the symbol and of the handover byte
  assign symbol_later    = held_end[type_entry.symbol] > held_end[type_entry.marker];
  assign symbol_landed   = lane_landed[type_entry.symbol];
  assign handover_landed = symbol_later ? symbol_landed : lane_landed[type_entry.marker];

  always_comb begin
    plan = '0;
    plan.skip_unknown = (type_byte_q >= 8'(TYPES)) || !type_entry.enable;
    plan.skip_format   = !plan.skip_unknown
                      && (!field_entry[type_entry.symbol].valid
                          || !field_entry[type_entry.marker].valid
                          || !field_legal[type_entry.symbol]
                          || !field_legal[type_entry.marker]
                          || (field_entry[type_entry.symbol].kind != FIELD_SYMBOL)
                          || (16'(handover) > msg_length_q));
    plan.msg_type = type_byte_q[TYPE_W-1:0];
    plan.evaluate = type_entry.evaluate;
    plan.snapshot = type_entry.snapshot;
    plan.symbol_field = type_entry.symbol;
    plan.symbol_beat = last_beat(symbol_end);
    plan.handover_beat = last_beat(handover);
    for (int unsigned f = 0; f < FIELDS; f++) begin
      plan.field[f].present = field_entry[f].valid && field_legal[f] && (field_end[f] <= handover);
      plan.field[f].beat = last_beat(field_end[f]);
      plan.field[f].start = lane_start[f];
      plan.field[f].size8 = lane_size8[f];
      plan.field[f].big_endian = field_entry[f].big_endian;
      plan.field[f].kind = field_entry[f].kind;
      plan.field[f].frac = field_entry[f].frac;
    end
  end

  // ===========================================================================
  // Field lanes
  // ===========================================================================

  logic                              is_msg;
  logic                              active;
  logic [2*DATA_W-1:0]               window;
  logic [  FIELDS-1:0]               launch;
  logic [  FIELDS-1:0][SYMBOL_W-1:0] lane_raw;
  logic [  FIELDS-1:0][    FP_W-1:0] lane_value;

  assign is_msg = in_valid_q && (in_item_q.kind == ITEM_MSG);
  assign active = is_msg && !plan.skip_unknown && !plan.skip_format;
  assign window = {in_item_q.data, previous_q};

  for (genvar f = 0; f < FIELDS; f++) begin : g_lane
    assign launch[f] = active && plan.field[f].present && (plan.field[f].beat == in_item_q.beat)
                    && lane_landed[f];

    sgb_field_lane u_lane (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .launch_i    (launch[f]),
      .window_i    (window),
      .start_i     (plan.field[f].start),
      .size8_i     (plan.field[f].size8),
      .big_endian_i(plan.field[f].big_endian),
      .kind_i      (plan.field[f].kind),
      .frac_i      (plan.field[f].frac),
      .raw_o       (lane_raw[f]),
      .value_o     (lane_value[f])
    );

    `SGB_ASSERT(a_first_beat_field,
                launch[f] && in_item_q.first |-> (field_entry[f].offset == 6'(MSG_HDR_BYTES))
                && !field_entry[f].size8)
  end

  // ===========================================================================
  // Symbol requests
  // ===========================================================================

  logic                       is_token;
  logic                       is_host;
  logic                       symbol_ready;
  logic                       sym_push;
  sym_req_t                   sym_next;
  logic                       sym_fifo_ready;
  logic     [OUT_COUNT_W-1:0] sym_count;

  logic     [TOKEN_SEQ_W-1:0] token_seq_q;

  assign is_token     = in_valid_q && (in_item_q.kind == ITEM_TOKEN);
  assign is_host      = in_valid_q && (in_item_q.kind == ITEM_HOST);
  assign symbol_ready = active && (in_item_q.beat == plan.symbol_beat) && symbol_landed;
  assign sym_push     = symbol_ready || is_host;

  // Tokens passed so far, so the context manager can hold a lookup until the
  // earlier packets, including those without any lookup, have committed
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      token_seq_q <= '0;
    end else if (is_token) begin
      token_seq_q <= token_seq_q + 1'b1;
    end
  end

  always_comb begin
    sym_next           = '0;
    sym_next.pkt_id    = in_item_q.tag.pkt_id;
    sym_next.partition = in_item_q.tag.partition;
    sym_next.gapped    = in_item_q.tag.gapped;
    sym_next.token_seq = token_seq_q;
    if (is_host) begin
      sym_next.host    = 1'b1;
      sym_next.host_op = in_item_q.host_op;
      sym_next.symbol  = in_item_q.data[SYMBOL_W-1:0];
    end else begin
      sym_next.host_op  = HOST_OP_NONE;
      sym_next.symbol   = lane_raw[plan.symbol_field];
      sym_next.msg_type = plan.msg_type;
      sym_next.snapshot = plan.snapshot;
    end
  end

  sgb_fifo #(
    .WIDTH($bits(sym_req_t)),
    .DEPTH(OUT_DEPTH)
  ) u_sym_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_i       (sym_next),
    .in_valid_i (sym_push),
    .in_ready_o (sym_fifo_ready),
    .out_o      (sym_o),
    .out_valid_o(sym_valid_o),
    .out_ready_i(sym_ready_i),
    .count_o    (sym_count)
  );

  // ===========================================================================
  // Field items
  // ===========================================================================

  // Metadata follows the converters' two cycles, so the item leaves with
  // the values of the fields completed in the handover beat.
  logic      handover_now;
  logic      lookup_open_q;
  logic      lookup_open;
  logic      cut_now;
  logic      fld_launch;
  fld_meta_t meta_next;
  logic      meta_valid_q;
  fld_meta_t meta_q;
  logic      meta_valid_d2_q;
  fld_meta_t meta_d2_q;

  assign handover_now = active && (in_item_q.beat == plan.handover_beat) && handover_landed;

  // A frame can end after the symbol request of a message and before its
  // handover byte. The message then still sends a field item, without fields
  // and without evaluation, so that the lookup's response is taken.
  assign lookup_open  = (lookup_open_q || symbol_ready) && !handover_now;
  assign cut_now      = is_msg && in_item_q.last && lookup_open;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_open_q <= 1'b0;
    end else if (is_msg) begin
      lookup_open_q <= lookup_open && !in_item_q.last;
    end
  end

  assign fld_launch = handover_now || cut_now || is_token || is_host;

  always_comb begin
    meta_next     = '0;
    meta_next.tag = in_item_q.tag;
    if (is_token) begin
      // A committing packet that aborts here has already advanced its
      // sequence state, so it is marked lost for the context manager
      meta_next.kind   = FLD_TOKEN;
      meta_next.commit = in_item_q.commit && !table_bad;
      meta_next.lost   = in_item_q.commit && table_bad;
    end else if (is_host) begin
      meta_next.kind    = FLD_HOST;
      meta_next.host_op = in_item_q.host_op;
    end else begin
      meta_next.kind     = FLD_MSG;
      meta_next.msg_type = plan.msg_type;
      meta_next.evaluate = plan.evaluate && !cut_now;
      meta_next.suppress = table_bad;
      meta_next.snapshot = plan.snapshot && !cut_now;
      for (int unsigned f = 0; f < FIELDS; f++) begin
        meta_next.present[f] = plan.field[f].present && !cut_now;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_valid_q    <= 1'b0;
      meta_valid_d2_q <= 1'b0;
    end else begin
      meta_valid_q    <= fld_launch;
      meta_valid_d2_q <= meta_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    meta_q    <= meta_next;
    meta_d2_q <= meta_q;
  end

  fld_item_t fld_next;

  always_comb begin
    fld_next          = '0;
    fld_next.kind     = meta_d2_q.kind;
    fld_next.tag      = meta_d2_q.tag;
    fld_next.msg_type = meta_d2_q.msg_type;
    fld_next.evaluate = meta_d2_q.evaluate;
    fld_next.snapshot = meta_d2_q.snapshot;
    fld_next.host_op  = meta_d2_q.host_op;
    fld_next.commit   = meta_d2_q.commit;
    fld_next.lost     = meta_d2_q.lost;
    fld_next.suppress = meta_d2_q.suppress;
    fld_next.present  = meta_d2_q.present;
    for (int unsigned f = 0; f < FIELDS; f++) begin
      fld_next.value[f] = meta_d2_q.present[f] ? lane_value[f] : '0;
    end
  end

  // Output FIFO, passed by when empty to keep the latency
  logic                        fld_push;
  logic                        fld_fifo_ready;
  fld_item_t                   fld_fifo_out;
  logic                        fld_fifo_valid;
  logic      [OUT_COUNT_W-1:0] fld_count;

  assign fld_push = meta_valid_d2_q && (fld_fifo_valid || !fld_ready_i);

  sgb_fifo #(
    .WIDTH($bits(fld_item_t)),
    .DEPTH(OUT_DEPTH)
  ) u_fld_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_i       (fld_next),
    .in_valid_i (fld_push),
    .in_ready_o (fld_fifo_ready),
    .out_o      (fld_fifo_out),
    .out_valid_o(fld_fifo_valid),
    .out_ready_i(fld_ready_i),
    .count_o    (fld_count)
  );

  assign fld_o       = fld_fifo_valid ? fld_fifo_out : fld_next;
  assign fld_valid_o = fld_fifo_valid || meta_valid_d2_q;

  // ===========================================================================
  // Flow control
  // ===========================================================================

  // Converters never stall, so a beat is taken only when both FIFOs have room
  // for everything already in flight.
  logic [OUT_COUNT_W+1:0] fld_claims;
  logic [OUT_COUNT_W+1:0] sym_claims;

  assign fld_claims   = (OUT_COUNT_W + 2)'(fld_count) + (OUT_COUNT_W + 2)'(in_valid_q)
                      + (OUT_COUNT_W + 2)'(meta_valid_q) + (OUT_COUNT_W + 2)'(meta_valid_d2_q);
  assign sym_claims = (OUT_COUNT_W + 2)'(sym_count) + (OUT_COUNT_W + 2)'(in_valid_q);

  // No beat is taken in reset or in the cycle it ends
  logic running_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  assign item_ready_o = running_q && init_done && (fld_claims < (OUT_COUNT_W + 2)'(OUT_DEPTH))
                     && (sym_claims < (OUT_COUNT_W + 2)'(OUT_DEPTH));

  assign busy_o = in_valid_q || in_message_q || meta_valid_q || meta_valid_d2_q
               || fld_fifo_valid || sym_valid_o;

  // ===========================================================================
  // Counters
  // ===========================================================================

  count_inc_t count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q                       <= '0;
      count_q[CNT_MSG_UNKNOWN_TYPE] <= is_msg && in_item_q.first && plan.skip_unknown;
      count_q[CNT_MSG_FORMAT]       <= is_msg && in_item_q.first && plan.skip_format;
    end
  end

  assign count_inc_o = count_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SGB_ASSERT_KNOWN(a_item_valid_known, item_valid_i)
  `SGB_ASSERT_KNOWN(a_sym_ready_known, sym_ready_i)
  `SGB_ASSERT_KNOWN(a_fld_ready_known, fld_ready_i)
  `SGB_ASSERT(a_item_held, item_valid_i && !item_ready_o |=> item_valid_i && $stable(item_i))
  `SGB_ASSERT(a_sym_held, sym_valid_o && !sym_ready_i |=> sym_valid_o && $stable(sym_o))
  `SGB_ASSERT(a_fld_held, fld_valid_o && !fld_ready_i |=> fld_valid_o && $stable(fld_o))
  `SGB_ASSERT(a_sym_room, sym_push |-> sym_fifo_ready)
  `SGB_ASSERT(a_fld_room, fld_push |-> fld_fifo_ready)
  `SGB_ASSERT(a_first_beat_zero,
              accept && (item_i.kind == ITEM_MSG) |-> (item_i.first == (item_i.beat == '0)))
  `SGB_ASSERT(a_beats_in_order,
              accept && (item_i.kind == ITEM_MSG) && !item_i.first |-> in_message_q)
  `SGB_ASSERT(a_no_item_inside_message, accept && (item_i.kind != ITEM_MSG) |-> !in_message_q)
  `SGB_ASSERT(a_symbol_not_after_handover,
              symbol_ready |-> (plan.symbol_beat <= plan.handover_beat))
  `SGB_ASSERT(a_lost_only_on_token, fld_valid_o && fld_o.lost |-> fld_o.kind == FLD_TOKEN)
  `SGB_ASSERT(a_lost_never_commits, fld_valid_o && fld_o.lost |-> !fld_o.commit)
  `SGB_ASSERT(a_suppress_only_on_message, fld_valid_o && fld_o.suppress |-> fld_o.kind == FLD_MSG)
  `SGB_ASSERT(a_row_at_first_beat,
              is_msg && in_item_q.first && (type_byte_q < 8'(TYPES)) |-> fields_valid)
  `SGB_ASSERT(a_symbol_field_kind,
              symbol_ready |-> plan.field[plan.symbol_field].kind == FIELD_SYMBOL)
  `SGB_ASSERT(a_lookup_closed_by_message,
              (is_msg && in_item_q.first) || is_token |-> !lookup_open_q)
  `SGB_ASSERT(a_handover_after_symbol, handover_now |-> lookup_open_q || symbol_ready)
  `SGB_COVER(c_cut_after_lookup, cut_now)

endmodule
