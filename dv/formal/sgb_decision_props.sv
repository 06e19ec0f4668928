// =============================================================================
// sgb_decision_props.sv : output FIFO reservation of the decision unit
// =============================================================================

module sgb_decision_props
  import sgb_pkg::*;
#(
  parameter  int unsigned INSTRUMENTS = 1024,
  localparam int unsigned OCC_W       = $clog2(OUT_FIFO_RECORDS + 1),
  localparam int unsigned PENDING     = 8
) (
  input logic clk_i,
  input logic rst_ni,

  input score_t        score_i,
  input thr_prefetch_t prefetch_i,
  input ecc_inject_t   ecc_inject_i,

  input logic m_axis_tvalid_o,
  input logic m_axis_tlast_o,
  input logic m_axis_tready_i,

  // Admission and records
  input logic                                init_done_q,
  input logic                                pending_valid,
  input logic                                is_score,
  input logic                                is_token,
  input logic                                signal,
  input logic                                admit,
  input logic                                close,
  input logic                                open_q,
  input logic [             7:0]             signal_count_q,
  input logic                                dropped_q,
  input logic [       OCC_W-1:0]             occupancy,
  input logic [RECORD_BEATS-1:0][DATA_W-1:0] record
);

  `include "sgb_formal.svh"

`SGB_FORMAL_START

  localparam logic [OCC_W:0] RECORDS = (OCC_W + 1)'(OUT_FIFO_RECORDS);

  // ===========================================================================
  // Records seen at the FIFO input
  // ===========================================================================

  record_beat0_t record_head;
  logic          queued;
  logic          queued_signal;
  logic          queued_close;
  logic          closing_kind;
  logic          record_out;

  assign record_head   = record_beat0_t'(record[0]);
  assign queued        = admit || close;
  assign queued_signal = queued && (record_head.kind == REC_SIGNAL);
  assign closing_kind  = (record_head.kind == REC_CONFIRM) || (record_head.kind == REC_RETRACT);
  assign queued_close  = queued && closing_kind;
  assign record_out    = m_axis_tvalid_o && m_axis_tready_i && m_axis_tlast_o;

  // ===========================================================================
  // Environment
  // ===========================================================================

  // Packets reach the unit one after another, each closed by exactly one
  // token, so the packet in progress is a counter
  pkt_id_t       packet_q;
  pkt_id_t       score_packet;
  logic    [3:0] outstanding_q;

  assign score_packet = score_i.is_token ? score_i.token.pkt_id : score_i.etag.tag.pkt_id;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      packet_q      <= '0;
      outstanding_q <= '0;
    end else begin
      if (is_token) begin
        packet_q <= packet_q + 1'b1;
      end
      outstanding_q <= outstanding_q + 4'(prefetch_i.valid) - 4'(is_score);
    end
  end

  `SGB_ENV(env_packet_order, !score_i.valid || (score_packet == packet_q))
  `SGB_ENV(env_score_has_pair, !is_score || pending_valid)
  `SGB_ENV(env_pending_room, !prefetch_i.valid || (outstanding_q < 4'(PENDING)))
  `SGB_ENV(env_prefetch_after_init, !prefetch_i.valid || init_done_q)
  `SGB_ENV(env_prefetch_in_range, !prefetch_i.valid || (32'(prefetch_i.instrument) < INSTRUMENTS))

  // A double flip corrupts a stored record on purpose
  `SGB_ENV(env_single_flip, !ecc_inject_i.double_bit)

  // ===========================================================================
  // Reservation model
  // ===========================================================================

  logic [OCC_W-1:0] held_q;
  logic             dropped_since_q;
  logic             signaled_q;
  logic [      7:0] signals_q;
  logic [      1:0] reserved_q;
  logic [  OCC_W:0] spare;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q          <= '0;
      dropped_since_q <= 1'b0;
      signaled_q      <= 1'b0;
      signals_q       <= '0;
      reserved_q      <= '0;
    end else begin
      held_q <= held_q + OCC_W'(queued) - OCC_W'(record_out);
      if (queued) begin
        dropped_since_q <= 1'b0;
      end else if (signal) begin
        dropped_since_q <= 1'b1;
      end
      reserved_q <= reserved_q + 2'(queued_signal && !signaled_q) - 2'(queued_close);
      if (is_token) begin
        signaled_q <= 1'b0;
        signals_q  <= '0;
      end else if (queued_signal) begin
        signaled_q <= 1'b1;
        signals_q  <= signals_q + 1'b1;
      end
    end
  end

  // Entries neither occupied nor reserved
  assign spare = RECORDS - (OCC_W + 1)'(held_q) - (OCC_W + 1)'(reserved_q);

  // ===========================================================================
  // Properties
  // ===========================================================================

  // Occupancy and reservations
  `SGB_PROVE(occupancy_exact, occupancy == held_q)
  `SGB_PROVE(reserve_bound, (OCC_W + 1)'(held_q) + (OCC_W + 1)'(reserved_q) <= RECORDS)
  `SGB_PROVE(record_fits, !queued || ((OCC_W + 1)'(held_q) < RECORDS))
  `SGB_PROVE(open_packet_reserved, reserved_q == 2'(signaled_q))
  `SGB_PROVE(open_flag_exact, open_q == signaled_q)

  // Admission rule
  `SGB_PROVE(record_kind_known, !queued || queued_signal || queued_close)
  `SGB_PROVE(first_signal_room, !(queued_signal && !signaled_q) || (spare >= 2))
  `SGB_PROVE(later_signal_room, !(queued_signal && signaled_q) || (spare >= 1))
  `SGB_PROVE(drop_only_when_full,
             !(signal && !admit) || (spare < (signaled_q ? (OCC_W + 1)'(1) : (OCC_W + 1)'(2))))

  // Drop flag
  `SGB_PROVE(dropped_exact, dropped_q == dropped_since_q)
  `SGB_PROVE(dropped_flag, !queued || (record_head.dropped == dropped_since_q))

  // Closing records
  `SGB_PROVE(close_at_token, !queued_close || is_token)
  `SGB_PROVE(close_uses_reservation, !queued_close || (reserved_q == 2'd1))
  `SGB_PROVE(close_once_if_signaled, !is_token || (queued_close == signaled_q))
  `SGB_PROVE(close_names_packet, !queued_close || (record_head.pkt_id == packet_q))
  `SGB_PROVE(no_count_without_signal, signaled_q || (signals_q == '0))
  `SGB_PROVE(signal_count_exact, signal_count_q == signals_q)
  `SGB_PROVE(close_counts_signals, !queued_close || (record[1][7:0] == signals_q))
  `SGB_PROVE(signal_names_packet, !queued_signal || (record_head.pkt_id == packet_q))

endmodule

bind sgb_decision sgb_decision_props #(.INSTRUMENTS(INSTRUMENTS)) u_props (.*);
