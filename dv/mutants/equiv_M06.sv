// =============================================================================
// equiv_M06.sv : framer against its reset-value mutant
// =============================================================================

module equiv_miter
  import sgb_pkg::*;
(
  input logic           clk_i,
  input logic           rst_ni,
  input pay_beat_t      beat_i,
  input logic           beat_valid_i,
  input host_state_op_t host_op_i,
  input logic           host_op_valid_i,
  input logic           item_ready_i,
  input gap_declare_t   gap_declare_i,
  input reg_req_t       reg_req_i
);

  // ===========================================================================
  // Beat protocol
  // ===========================================================================

  // sop is driven from the packet state, so every stream obeys the rule that
  // sop marks exactly the first beat of a packet
  pay_beat_t beat;
  logic      in_pkt_q;
  logic      gold_beat_ready;

  always_comb begin
    beat     = beat_i;
    beat.sop = !in_pkt_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_pkt_q <= 1'b0;
    end else if (beat_valid_i && gold_beat_ready) begin
      in_pkt_q <= !beat_i.eop;
    end
  end

  // ===========================================================================
  // Original and mutant
  // ===========================================================================

  logic       gate_beat_ready;
  logic       gold_host_ready;
  logic       gate_host_ready;
  frm_item_t  gold_item;
  frm_item_t  gate_item;
  logic       gold_item_valid;
  logic       gate_item_valid;
  logic       gold_gap;
  logic       gate_gap;
  logic       gold_busy;
  logic       gate_busy;
  reg_rsp_t   gold_rsp;
  reg_rsp_t   gate_rsp;
  count_inc_t gold_count;
  count_inc_t gate_count;
  fault_t     gold_fault;
  fault_t     gate_fault;

  sgb_msg_framer u_gold (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .beat_i         (beat),
    .beat_valid_i   (beat_valid_i),
    .beat_ready_o   (gold_beat_ready),
    .host_op_i      (host_op_i),
    .host_op_valid_i(host_op_valid_i),
    .host_op_ready_o(gold_host_ready),
    .item_o         (gold_item),
    .item_valid_o   (gold_item_valid),
    .item_ready_i   (item_ready_i),
    .gap_declare_i  (gap_declare_i),
    .gap_event_o    (gold_gap),
    .busy_o         (gold_busy),
    .reg_req_i      (reg_req_i),
    .reg_rsp_o      (gold_rsp),
    .count_inc_o    (gold_count),
    .fault_o        (gold_fault)
  );

  sgb_msg_framer_gate u_gate (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .beat_i         (beat),
    .beat_valid_i   (beat_valid_i),
    .beat_ready_o   (gate_beat_ready),
    .host_op_i      (host_op_i),
    .host_op_valid_i(host_op_valid_i),
    .host_op_ready_o(gate_host_ready),
    .item_o         (gate_item),
    .item_valid_o   (gate_item_valid),
    .item_ready_i   (item_ready_i),
    .gap_declare_i  (gap_declare_i),
    .gap_event_o    (gate_gap),
    .busy_o         (gate_busy),
    .reg_req_i      (reg_req_i),
    .reg_rsp_o      (gate_rsp),
    .count_inc_o    (gate_count),
    .fault_o        (gate_fault)
  );

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always @(*) begin
    if (!started_q) begin
      assume (!rst_ni);
    end else begin
      assert (gold_beat_ready == gate_beat_ready);
      assert (gold_host_ready == gate_host_ready);
      assert (gold_item_valid == gate_item_valid);
      assert (!gold_item_valid || (gold_item == gate_item));
      assert (gold_gap == gate_gap);
      assert (gold_busy == gate_busy);
      assert (gold_rsp == gate_rsp);
      assert (gold_count == gate_count);
      assert (gold_fault == gate_fault);
    end
  end

  // Induction invariant: both copies power up alike, and every register
  // matches except the mutated one, which may differ only until the first beat
  // of the first packet is taken
`define SAME(r) \
    if (!started_q) assume (u_gold.r == u_gate.r); \
    else assert (u_gold.r == u_gate.r);

  always @(*) begin
    `SAME(classified_q)
    `SAME(count_q)
    `SAME(done_q)
    `SAME(dup_q)
    `SAME(failed_q)
    `SAME(fault_q)
    `SAME(format_q)
    `SAME(gap_q)
    `SAME(gapped_q)
    `SAME(hdr_count_q)
    `SAME(hdr_q)
    `SAME(item_q)
    `SAME(item_valid_q)
    `SAME(msg_beat_q)
    `SAME(msg_count_q)
    `SAME(msg_head_q)
    `SAME(msg_len_q)
    `SAME(msg_start_q)
    `SAME(next_bad_q)
    `SAME(next_done_q)
    `SAME(next_start_q)
    `SAME(partition_q)
    `SAME(payload_end_q)
    `SAME(payload_len_q)
    `SAME(pkt_id_q)
    `SAME(skip_q)
    `SAME(slot_q)
    `SAME(sop_lane_q)
    `SAME(u_stage.in_pkt_q)
    `SAME(u_stage.prev_data_q)
    `SAME(u_stage.stage_beat_q)
    `SAME(u_stage.stage_body_q)
    `SAME(u_stage.stage_data_q)
    `SAME(u_stage.stage_empty_q)
    `SAME(u_stage.stage_eop_q)
    `SAME(u_stage.stage_fill_q)
    `SAME(u_stage.stage_host_op_q)
    `SAME(u_stage.stage_host_q)
    `SAME(u_stage.stage_status_q)
    `SAME(u_stage.stage_valid_q)
    `SAME(u_stage.step_q)
    `SAME(u_tracker.expected_q)
    `SAME(u_tracker.next_expected_q)
    `SAME(u_tracker.synced_q)
    `SAME(u_tracker.u_sequence.epoch_q)
    `SAME(u_tracker.u_sequence.expected_q)
    `SAME(u_tracker.u_sequence.rsp_q)
    `SAME(u_tracker.u_sequence.synced_q)
    `SAME(u_tracker.u_declare_fifo.entry_q)
    `SAME(u_tracker.u_declare_fifo.write_ptr_q)
    `SAME(u_tracker.u_declare_fifo.read_ptr_q)
    `SAME(u_tracker.u_declare_fifo.count_q)
    if (started_q) begin
      assert (in_pkt_q == u_gold.u_stage.in_pkt_q);
      assert ((u_gold.msg_len_valid_q == u_gate.msg_len_valid_q)
              || (!u_gold.u_stage.in_pkt_q
                  && !(u_gold.u_stage.stage_valid_q && !u_gold.u_stage.stage_host_q)));
    end
  end
`undef SAME

endmodule
