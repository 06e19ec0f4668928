// =============================================================================
// tb_decision_props.sv : random stimulus for the reservation properties
// =============================================================================

module tb_decision_props;

  import sgb_pkg::*;

  localparam int unsigned INSTRUMENTS = 4;
  localparam int unsigned PENDING = 8;
  localparam int unsigned CYCLES = 100000;
  localparam int unsigned RESET_AT = 51234;

  localparam logic [REG_ADDR_W-1:0] OFF_UPPER = REG_ADDR_W'(8'h00);
  localparam logic [REG_ADDR_W-1:0] OFF_LOWER = REG_ADDR_W'(8'h04);
  localparam logic [REG_ADDR_W-1:0] OFF_INSTR = REG_ADDR_W'(8'h08);

  localparam fp32_t PLUS_ONE = 32'h3F80_0000;
  localparam fp32_t MINUS_ONE = 32'hBF80_0000;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  score_t                     score;
  logic          [       1:0] slot_usable;
  logic                       issue_suppress;
  thr_prefetch_t              prefetch;
  logic          [DATA_W-1:0] tdata;
  logic          [KEEP_W-1:0] tkeep;
  logic                       tvalid;
  logic                       tlast;
  logic                       tready;
  logic                       busy;
  reg_req_t                   reg_req;
  reg_rsp_t                   reg_rsp;
  count_inc_t                 count_inc;
  fault_t                     fault;
  ecc_counts_t                ecc_count;
  scrub_cfg_t                 scrub_cfg;
  ecc_inject_t                ecc_inject;
  logic                       inject_done;
  logic                       init_done;
  logic          [ARRAYS-1:0] scrub_wrap;

  sgb_decision #(
    .INSTRUMENTS(INSTRUMENTS)
  ) u_dut (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .score_i          (score),
    .slot_usable_i    (slot_usable),
    .issue_suppress_i (issue_suppress),
    .prefetch_i       (prefetch),
    .m_axis_tdata_o   (tdata),
    .m_axis_tkeep_o   (tkeep),
    .m_axis_tvalid_o  (tvalid),
    .m_axis_tlast_o   (tlast),
    .m_axis_tready_i  (tready),
    .busy_o           (busy),
    .reg_req_i        (reg_req),
    .reg_rsp_o        (reg_rsp),
    .count_inc_o      (count_inc),
    .fault_o          (fault),
    .ecc_count_o      (ecc_count),
    .scrub_cfg_i      (scrub_cfg),
    .ecc_inject_i     (ecc_inject),
    .inject_done_o    (inject_done),
    .init_done_o      (init_done),
    .scrub_wrap_o     (scrub_wrap)
  );

  // ===========================================================================
  // Activity
  // ===========================================================================

  int unsigned closes = 0;
  int unsigned drops = 0;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      closes <= closes + 32'(count_inc[CNT_CONFIRMS]) + 32'(count_inc[CNT_RETRACTS]);
      drops  <= drops + 32'(count_inc[CNT_RECORDS_DROPPED]);
    end
  end

  // ===========================================================================
  // Host
  // ===========================================================================

  task automatic host_write(input logic [REG_ADDR_W-1:0] addr, input logic [REG_DATA_W-1:0] data);
    @(negedge clk);
    reg_req = '{valid: 1'b1, write: 1'b1, addr: addr, wdata: data};
    do @(posedge clk); while (!reg_rsp.ready);
    #1 reg_req = '0;
  endtask

  // Thresholds of +-1, so that scores of +-2 signal
  task automatic start_up();
    score    = '0;
    prefetch = '0;
    rst_n    = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    wait (init_done);
    for (int unsigned i = 0; i < INSTRUMENTS; i++) begin
      host_write(OFF_UPPER, PLUS_ONE);
      host_write(OFF_LOWER, MINUS_ONE);
      host_write(OFF_INSTR, REG_DATA_W'(i));
    end
  endtask

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  pkt_id_t     packet;
  int unsigned to_issue;
  int unsigned outstanding;
  instr_t      instruments   [$];
  int unsigned ready_percent;
  int unsigned issue_percent;
  int unsigned unusable_cycles [2];

  function automatic fp32_t pick_score();
    unique case ($urandom_range(
      0, 4
    ))
      0:       return 32'h4000_0000;
      1:       return 32'hC000_0000;
      2:       return 32'h7FC0_0000;
      default: return 32'h0000_0000;
    endcase
  endfunction

  initial begin
    score      = '0;
    prefetch   = '0;
    tready     = 1'b0;
    reg_req    = '0;
    ecc_inject = '0;
    scrub_cfg  = '{enable: 1'b1, interval: 16'd3};
    slot_usable    = 2'b11;
    issue_suppress = 1'b0;
    unusable_cycles = '{0, 0};

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      if ((cycle == 0) || (cycle == RESET_AT)) begin
        start_up();
        packet      = '0;
        to_issue    = 0;
        outstanding = 0;
        instruments.delete();
      end
      if (cycle % 500 == 0) begin
        ready_percent = $urandom_range(2, 95);
        issue_percent = $urandom_range(20, 90);
      end
      @(negedge clk);
      tready   = $urandom_range(0, 99) < ready_percent;
      prefetch = '0;
      score    = '0;

      // A slot that lost a word is verified again after a while
      for (int m = 0; m < 2; m++) begin
        if (unusable_cycles[m] > 0) begin
          unusable_cycles[m]--;
        end
        slot_usable[m] = unusable_cycles[m] == 0;
      end
      issue_suppress = $urandom_range(0, 15) == 0;

      // Prefetch of the next message of the packet
      if ((to_issue > 0) && (outstanding < PENDING) && ($urandom_range(
          0, 99
        ) < issue_percent)) begin
        prefetch.valid      = 1'b1;
        prefetch.instrument = instr_t'($urandom_range(0, INSTRUMENTS - 1));
        prefetch.pkt_id     = packet;
        instruments.push_back(prefetch.instrument);
        to_issue--;
        outstanding++;
      end

      // Score of the oldest message, then the token once all have scored
      if (u_dut.pending_valid && ($urandom_range(0, 99) < issue_percent)) begin
        score.valid            = 1'b1;
        score.etag.tag.pkt_id  = packet;
        score.etag.tag.msg_idx = MSG_IDX_W'($urandom);
        score.etag.instrument  = instruments.pop_front();
        score.etag.tag.model_slot = 1'($urandom);
        score.ue               = $urandom_range(0, 31) == 0;
        if (score.ue) begin
          unusable_cycles[score.etag.tag.model_slot] = $urandom_range(2, 40);
        end
        score.score            = pick_score();
        outstanding--;
      end else if ((to_issue == 0) && (outstanding == 0) && ($urandom_range(0, 3) == 0)) begin
        score.valid        = 1'b1;
        score.is_token     = 1'b1;
        score.token.pkt_id = packet;
        score.token.commit = 1'($urandom);
        packet++;
        to_issue = $urandom_range(0, 6);
      end
    end

    $display("closing records %0d, drops %0d", closes, drops);
    if ((closes < 1000) || (drops < 100)) begin
      $fatal(1, "too little activity");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
