// =============================================================================
// tb_leaf_token_props.sv : random stimulus for the token FIFO properties
// =============================================================================

module tb_leaf_token_props;

  import sgb_pkg::*;

  localparam int unsigned LANES = 16;
  localparam int unsigned SLOTS = TREES / LANES;
  localparam int unsigned CYCLES = 100000;
  localparam int unsigned RESET_AT = 48611;
  localparam int unsigned DRAIN_CYCLES = 400;
  localparam int unsigned QUEUE_TOKENS = 32;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  leaf_slot_t                                  leaf_slot;
  logic           [ LANES-1:0][LEAF_IDX_W-1:0] leaf_idx;
  token_t                                      token;
  logic                                        token_valid;
  logic                                        token_free;
  score_t                                      score;
  leaf_bank_req_t                              leaf_req;
  logic                                        leaf_req_ready;
  leaf_bank_rsp_t                              leaf_rsp;
  logic                                        leaf_wait;
  logic                                        ue_event;
  logic                                        ue_slot;
  pkt_id_t                                     ue_pkt_id;
  logic                                        busy;
  fault_t                                      fault;
  ecc_counts_t                                 ecc_count;
  scrub_cfg_t                                  scrub_cfg;
  ecc_inject_t                                 ecc_inject;
  logic                                        inject_done;
  logic                                        init_done;
  logic           [ARRAYS-1:0]                 scrub_wrap;

  sgb_leaf_reduce #(
    .LANES(LANES)
  ) u_dut (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .leaf_slot_i     (leaf_slot),
    .leaf_idx_i      (leaf_idx),
    .token_i         (token),
    .token_valid_i   (token_valid),
    .token_free_o    (token_free),
    .score_o         (score),
    .leaf_req_i      (leaf_req),
    .leaf_req_ready_o(leaf_req_ready),
    .leaf_rsp_o      (leaf_rsp),
    .leaf_wait_o     (leaf_wait),
    .ue_event_o      (ue_event),
    .ue_slot_o       (ue_slot),
    .ue_pkt_id_o     (ue_pkt_id),
    .busy_o          (busy),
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

  int unsigned tokens_in = 0;
  int unsigned tokens_out = 0;
  int unsigned full_cycles = 0;
  int unsigned credit_waits = 0;

  // Tokens in flight at a reset are lost on purpose, so the counts restart
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tokens_in  <= 0;
      tokens_out <= 0;
    end else begin
      tokens_in   <= tokens_in + 32'(token_valid);
      tokens_out  <= tokens_out + 32'(score.valid && score.is_token);
      full_cycles <= full_cycles + 32'(u_dut.token_count == LEAF_TOKEN_DEPTH);
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  // The testbench issues evaluations and tokens as the tree array does. Slots
  // of one evaluation are contiguous, and a token goes out between
  // evaluations or beside the first slot of the next one, while fewer than
  // LEAF_TOKEN_DEPTH tokens are owed a credit.
  int unsigned owed;
  int unsigned waiting;
  int unsigned next_slot;
  logic        active;
  pkt_id_t     packet;
  int unsigned eval_percent;
  int unsigned token_percent;
  logic        want_token;
  logic        send_token;

  task automatic start_up();
    leaf_slot   = '0;
    token       = '0;
    token_valid = 1'b0;
    rst_n       = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    wait (init_done);
    owed      = 0;
    waiting   = 0;
    active    = 1'b0;
    next_slot = 0;
  endtask

  initial begin
    leaf_idx   = '0;
    leaf_req   = '0;
    ecc_inject = '0;
    scrub_cfg  = '{enable: 1'b1, interval: 16'd3};
    packet     = '0;

    for (int unsigned cycle = 0; cycle < CYCLES + DRAIN_CYCLES; cycle++) begin
      if ((cycle == 0) || (cycle == RESET_AT)) begin
        start_up();
      end
      // Half of the phases send a token in every cycle that evaluations
      // leave free, which fills the FIFO behind each evaluation
      if (cycle % 300 == 0) begin
        if ($urandom_range(0, 1) == 0) begin
          eval_percent  = $urandom_range(1, 8);
          token_percent = 100;
        end else begin
          eval_percent  = $urandom_range(0, 60);
          token_percent = $urandom_range(20, 100);
        end
      end
      @(negedge clk);
      leaf_slot   = '0;
      token_valid = 1'b0;
      for (int l = 0; l < int'(LANES); l++) begin
        leaf_idx[l] = LEAF_IDX_W'($urandom);
      end

      // Packet ends waiting in the evaluation queue, none after the run
      want_token = $urandom_range(0, 99) < token_percent;
      if ((cycle < CYCLES) && (waiting < QUEUE_TOKENS) && want_token) begin
        waiting++;
      end

      // Next slot, or the first slot of a new evaluation
      if (!active && (cycle < CYCLES) && ($urandom_range(0, 99) < eval_percent)) begin
        active    = 1'b1;
        next_slot = 0;
      end
      send_token = (waiting > 0) && (owed < LEAF_TOKEN_DEPTH) && (!active || (next_slot == 0));
      if ((waiting > 0) && (owed == LEAF_TOKEN_DEPTH) && (!active || (next_slot == 0))) begin
        credit_waits++;
      end
      if (active) begin
        leaf_slot.valid           = 1'b1;
        leaf_slot.slot_idx        = ISSUE_SLOT_W'(next_slot);
        leaf_slot.last_slot       = next_slot == SLOTS - 1;
        leaf_slot.etag.tag.pkt_id = packet;
        leaf_slot.etag.instrument = instr_t'($urandom);
        leaf_slot.node_ue         = $urandom_range(0, 63) == 0;
        next_slot++;
        if (next_slot == SLOTS) begin
          active = 1'b0;
        end
      end
      if (send_token) begin
        token_valid  = 1'b1;
        token.pkt_id = packet;
        token.commit = 1'($urandom);
        packet++;
        waiting--;
      end

      // Credit as the tree array counts it
      owed = owed + 32'(send_token) - 32'(token_free);
    end

    $display("tokens in %0d, out %0d, cycles full %0d, waits for credit %0d", tokens_in,
             tokens_out, full_cycles, credit_waits);
    if (tokens_out != tokens_in) begin
      $fatal(1, "tokens lost");
    end
    if ((tokens_in < 10000) || (full_cycles < 400) || (credit_waits < 800)) begin
      $fatal(1, "too little activity");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
