// =============================================================================
// tb_tree_token_props.sv : random stimulus for the token credit properties
// =============================================================================

module tb_tree_token_props;

  import sgb_pkg::*;

  localparam int unsigned LANES = 16;
  localparam int unsigned CYCLES = 60000;
  localparam int unsigned RESET_AT = 29989;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  eval_item_t                                  eval_item;
  logic                                        eval_valid;
  logic                                        eval_ready;
  logic           [       1:0]                 slot_usable;
  thr_prefetch_t                               prefetch;
  leaf_slot_t                                  leaf_slot;
  logic           [ LANES-1:0][LEAF_IDX_W-1:0] leaf_idx;
  token_t                                      token;
  logic                                        token_valid;
  logic                                        token_free;
  node_bank_req_t                              node_req;
  logic                                        node_req_ready;
  logic                                        leaf_wait;
  node_bank_rsp_t                              node_rsp;
  logic                                        ue_event;
  logic                                        ue_slot;
  pkt_id_t                                     ue_pkt_id;
  logic                                        busy;
  count_inc_t                                  count_inc;
  fault_t                                      fault;
  ecc_counts_t                                 ecc_count;
  scrub_cfg_t                                  scrub_cfg;
  ecc_inject_t                                 ecc_inject;
  logic                                        inject_done;
  logic                                        init_done;
  logic           [ARRAYS-1:0]                 scrub_wrap;

  sgb_tree_array #(
    .LANES(LANES)
  ) u_dut (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .eval_i          (eval_item),
    .eval_valid_i    (eval_valid),
    .eval_ready_o    (eval_ready),
    .slot_usable_i   (slot_usable),
    .prefetch_o      (prefetch),
    .leaf_slot_o     (leaf_slot),
    .leaf_idx_o      (leaf_idx),
    .token_o         (token),
    .token_valid_o   (token_valid),
    .token_free_i    (token_free),
    .node_req_i      (node_req),
    .node_req_ready_o(node_req_ready),
    .leaf_wait_i     (leaf_wait),
    .node_rsp_o      (node_rsp),
    .ue_event_o      (ue_event),
    .ue_slot_o       (ue_slot),
    .ue_pkt_id_o     (ue_pkt_id),
    .busy_o          (busy),
    .count_inc_o     (count_inc),
    .fault_o         (fault),
    .ecc_count_o     (ecc_count),
    .scrub_cfg_i     (scrub_cfg),
    .ecc_inject_i    (ecc_inject),
    .inject_done_o   (inject_done),
    .init_done_o     (init_done),
    .scrub_wrap_o    (scrub_wrap)
  );

  // ===========================================================================
  // Activity
  // ===========================================================================

  int unsigned tokens_sent = 0;
  int unsigned credit_spent = 0;
  int unsigned credit_waits = 0;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      tokens_sent <= tokens_sent + 32'(token_valid);
      credit_spent <= credit_spent + 32'(u_dut.tokens_out_q == LEAF_TOKEN_DEPTH);
      credit_waits <= credit_waits + 32'(u_dut.queue_token_valid && !u_dut.token_room
                                          && !u_dut.cur_active_q && !u_dut.init_active);
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  // The testbench feeds packets of zero to four evaluations, each closed by a
  // token, and plays the leaf unit, which returns one credit for a token it
  // holds in any later cycle
  int unsigned held;
  int unsigned to_send;
  pkt_id_t     packet;
  int unsigned feed_percent;
  int unsigned free_percent;
  logic        free;
  logic        taken;

  always_ff @(posedge clk) begin
    taken <= rst_n && eval_valid && eval_ready;
  end

  task automatic start_up();
    eval_valid = 1'b0;
    token_free = 1'b0;
    rst_n      = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    wait (init_done);
    held    = 0;
    to_send = 0;
  endtask

  initial begin
    eval_item   = '0;
    slot_usable = 2'b11;
    node_req    = '0;
    leaf_wait   = 1'b0;
    ecc_inject  = '0;
    scrub_cfg   = '{enable: 1'b1, interval: 16'd3};
    packet      = '0;

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      if ((cycle == 0) || (cycle == RESET_AT)) begin
        start_up();
      end
      if (cycle % 250 == 0) begin
        feed_percent = $urandom_range(10, 100);
        free_percent = $urandom_range(0, 100);
      end
      @(negedge clk);
      leaf_wait = $urandom_range(0, 31) == 0;

      // Next item once the previous one is taken
      if (taken) begin
        if (eval_item.is_token) begin
          packet++;
          to_send = $urandom_range(0, 4);
        end else begin
          to_send--;
        end
      end
      if (!eval_valid || taken) begin
        eval_valid = $urandom_range(0, 99) < feed_percent;
        eval_item  = '0;
        if (to_send == 0) begin
          eval_item.is_token     = 1'b1;
          eval_item.token.pkt_id = packet;
          eval_item.token.commit = 1'($urandom);
        end else begin
          eval_item.etag.tag.pkt_id  = packet;
          eval_item.etag.tag.msg_idx = MSG_IDX_W'(to_send);
          eval_item.etag.instrument  = instr_t'($urandom);
          eval_item.missing          = {$urandom, $urandom};
        end
      end

      // Credit for a token delivered in an earlier cycle
      free       = (held > 0) && ($urandom_range(0, 99) < free_percent);
      token_free = free;
      held       = held + 32'(token_valid) - 32'(free);
    end

    $display("tokens %0d, cycles without credit %0d, waits for credit %0d", tokens_sent,
             credit_spent, credit_waits);
    if ((tokens_sent < 5000) || (credit_spent < 1000) || (credit_waits < 500)) begin
      $fatal(1, "too little activity");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
