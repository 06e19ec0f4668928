// =============================================================================
// tb_scrub_props.sv : random stimulus for the scrub walker properties
// =============================================================================

module tb_scrub_props;

  import sgb_pkg::*;

  localparam int unsigned CYCLES = 40000;
  localparam int unsigned RESET_EVERY = 7919;
  localparam int unsigned INTERVAL_MAX = 4;
  localparam int unsigned IDLE_GAP = 3;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ===========================================================================
  // Two depths, one a power of two
  // ===========================================================================

  scrub_cfg_t       cfg;
  logic       [1:0] idle;
  logic       [1:0] req;
  logic       [1:0] wrap;
  logic       [2:0] addr_5;
  logic       [1:0] addr_4;

  sgb_scrub_walker #(
    .DEPTH(5)
  ) u_walker_5 (
    .clk_i (clk),
    .rst_ni(rst_n),
    .cfg_i (cfg),
    .idle_i(idle[0]),
    .req_o (req[0]),
    .addr_o(addr_5),
    .wrap_o(wrap[0])
  );

  sgb_scrub_walker #(
    .DEPTH(4)
  ) u_walker_4 (
    .clk_i (clk),
    .rst_ni(rst_n),
    .cfg_i (cfg),
    .idle_i(idle[1]),
    .req_o (req[1]),
    .addr_o(addr_4),
    .wrap_o(wrap[1])
  );

  // ===========================================================================
  // Activity
  // ===========================================================================

  // Completed passes, so that a run that checked nothing shows up
  int unsigned wraps = 0;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      wraps <= wraps + 32'(wrap[0]) + 32'(wrap[1]);
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  // The port is forced idle after IDLE_GAP - 1 busy cycles
  int unsigned busy_percent;
  int unsigned busy_run     [2];

  initial begin
    rst_n        = 1'b0;
    cfg          = '0;
    idle         = '0;
    busy_percent = 50;
    busy_run     = '{0, 0};
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle % 700 == 0) begin
        busy_percent = $urandom_range(0, 90);
        cfg.enable   = $urandom_range(0, 7) != 0;
        cfg.interval = 16'($urandom_range(0, INTERVAL_MAX));
      end
      @(negedge clk);
      rst_n = (cycle % RESET_EVERY) != RESET_EVERY - 1;
      for (int w = 0; w < 2; w++) begin
        idle[w]     = (busy_run[w] >= IDLE_GAP - 1) || ($urandom_range(0, 99) >= busy_percent);
        busy_run[w] = (idle[w] || !rst_n) ? 0 : busy_run[w] + 1;
      end
    end

    $display("scrub passes %0d", wraps);
    if (wraps < 1000) begin
      $fatal(1, "too little activity");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
