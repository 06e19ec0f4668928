// =============================================================================
// sgb_msg_stage.sv : framer input acceptance and processing stage
// =============================================================================

module sgb_msg_stage
  import sgb_pkg::*;
#(
  parameter int unsigned BEAT_W = 9
) (
  input logic clk_i,
  input logic rst_ni,

  input  pay_beat_t beat_i,
  input  logic      beat_valid_i,
  output logic      beat_ready_o,

  input  host_state_op_t host_op_i,
  input  logic           host_op_valid_i,
  output logic           host_op_ready_o,

  input  logic       beat_done_i,
  input  logic       item_load_i,
  output logic       start_o,
  output logic [2:0] sop_lane_o,

  output logic                        valid_o,
  output logic                        host_o,
  output logic           [DATA_W-1:0] data_o,
  output logic                        eop_o,
  output logic                        empty_o,
  output logic                        body_o,
  output logic           [       3:0] fill_o,
  output pkt_status_t                 status_o,
  output host_state_op_t              host_op_o,
  output logic           [BEAT_W-1:0] beat_o,
  output logic           [       1:0] step_o,
  output logic           [DATA_W-1:0] prev_data_o,
  output logic                        in_pkt_o
);

  `include "sgb_assert.svh"

  logic                        stage_valid_q;
  logic                        stage_host_q;
  logic           [DATA_W-1:0] stage_data_q;
  logic                        stage_eop_q;
  logic                        stage_empty_q;
  logic                        stage_body_q;
  logic           [       3:0] stage_fill_q;
  pkt_status_t                 stage_status_q;
  host_state_op_t              stage_host_op_q;
  logic           [BEAT_W-1:0] stage_beat_q;
  logic           [       1:0] step_q;
  logic           [DATA_W-1:0] prev_data_q;
  logic                        in_pkt_q;

  // ===========================================================================
  // Input acceptance
  // ===========================================================================

  logic                        take_host;
  logic                        take_beat;
  logic                        stage_free;
  logic                        cut_in;

  // A last beat that fails with bytes in it is processed twice. The first pass
  // takes its bytes as a beat inside the packet, and the second closes the
  // message that the frame cut and sends the token, because one message can
  // end and the next begin in that beat.
  assign cut_in          = beat_i.eop && (beat_i.status.overrun || beat_i.status.length_error);
  assign stage_free      = !stage_valid_q || (beat_done_i && !stage_body_q);
  assign take_host       = host_op_valid_i && !in_pkt_q && stage_free;
  assign beat_ready_o    = stage_free && !take_host;
  assign host_op_ready_o = take_host;
  assign take_beat       = beat_valid_i && beat_ready_o;
  assign start_o         = take_beat && beat_i.sop;

  logic [2:0] sop_lane;
  logic [3:0] fill;

  always_comb begin
    sop_lane = '0;
    for (int i = KEEP_W - 1; i >= 0; i--) begin
      if (beat_i.keep[i]) begin
        sop_lane = 3'(i);
      end
    end
  end

  assign sop_lane_o = sop_lane;

  // Lanes up to the last byte of a cut beat, every lane of any other beat
  always_comb begin
    fill = 4'(KEEP_W);
    if (cut_in) begin
      fill = '0;
      for (int i = 0; i < KEEP_W; i++) begin
        if (beat_i.keep[i]) begin
          fill = 4'(i + 1);
        end
      end
    end
  end

  // ===========================================================================
  // Stage registers
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
      stage_host_q  <= 1'b0;
      stage_body_q  <= 1'b0;
      stage_beat_q  <= '0;
      in_pkt_q      <= 1'b0;
      step_q        <= '0;
    end else begin
      if (take_beat) begin
        stage_valid_q <= 1'b1;
        stage_host_q  <= 1'b0;
        stage_body_q  <= cut_in && (beat_i.keep != '0);
        in_pkt_q      <= !beat_i.eop;
        if (beat_i.sop) begin
          stage_beat_q <= '0;
        end else if (stage_beat_q != '1) begin
          stage_beat_q <= stage_beat_q + 1'b1;
        end
      end else if (take_host) begin
        stage_valid_q <= 1'b1;
        stage_host_q  <= 1'b1;
      end else if (beat_done_i && stage_body_q) begin
        stage_body_q <= 1'b0;
      end else if (beat_done_i) begin
        stage_valid_q <= 1'b0;
      end

      if (beat_done_i) begin
        step_q <= '0;
      end else if (item_load_i) begin
        step_q <= step_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_beat) begin
      stage_data_q   <= beat_i.data;
      stage_eop_q    <= beat_i.eop;
      stage_empty_q  <= beat_i.keep == '0;
      stage_fill_q   <= fill;
      stage_status_q <= beat_i.status;
    end
    if (take_host) begin
      stage_host_op_q <= host_op_i;
    end
    if (beat_done_i && stage_valid_q && !stage_host_q && !stage_body_q) begin
      prev_data_q <= stage_data_q;
    end
  end

  assign valid_o     = stage_valid_q;
  assign host_o      = stage_host_q;
  assign data_o      = stage_data_q;
  assign eop_o       = stage_eop_q;
  assign empty_o     = stage_empty_q;
  assign body_o      = stage_body_q;
  assign fill_o      = stage_fill_q;
  assign status_o    = stage_status_q;
  assign host_op_o   = stage_host_op_q;
  assign beat_o      = stage_beat_q;
  assign step_o      = step_q;
  assign prev_data_o = prev_data_q;
  assign in_pkt_o    = in_pkt_q;

  // The framer takes the packet fields of a first beat straight from the port
  logic unused_packet_fields;
  assign unused_packet_fields = ^{beat_i.pkt_id, beat_i.model_slot, beat_i.length};

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SGB_ASSERT(beat_starts_packet, beat_valid_i && !in_pkt_q |-> beat_i.sop)
  `SGB_ASSERT(no_sop_inside_packet, beat_valid_i && in_pkt_q |-> !beat_i.sop)
  `SGB_ASSERT(host_between_packets, take_host |-> !in_pkt_q)
  `SGB_ASSERT(done_only_when_valid, beat_done_i |-> stage_valid_q)
  `SGB_ASSERT(body_pass_then_close, stage_body_q |-> stage_valid_q && !stage_host_q && stage_eop_q)
  `SGB_ASSERT_KNOWN(ready_known, beat_ready_o)
  `SGB_ASSERT_KNOWN(done_known, beat_done_i)

endmodule
