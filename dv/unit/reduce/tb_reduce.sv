// =============================================================================
// tb_reduce.sv : leaf and reduction unit test at 16 and 4 lanes
// =============================================================================

module tb_reduce;

  localparam int unsigned WATCHDOG_CYCLES = 400000;

  logic clk;
  logic done_full;
  logic done_reduced;
  int   errors_full;
  int   errors_reduced;

  initial clk = 1'b0;
  always #1.5625 clk = !clk;

  tb_reduce_lanes #(
    .LANES    (16),
    .SEED     (11)
  ) u_full (
    .clk_i    (clk),
    .done_o   (done_full),
    .errors_o (errors_full)
  );

  tb_reduce_lanes #(
    .LANES    (4),
    .SEED     (23)
  ) u_reduced (
    .clk_i    (clk),
    .done_o   (done_reduced),
    .errors_o (errors_reduced)
  );

  initial begin
    fork
      wait (done_full && done_reduced);
      begin
        repeat (WATCHDOG_CYCLES) @(posedge clk);
        $fatal(1, "watchdog: test did not finish");
      end
    join_any
    if (errors_full != 0 || errors_reduced != 0) begin
      $fatal(1, "%0d errors", errors_full + errors_reduced);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
