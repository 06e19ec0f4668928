// =============================================================================
// tb_tree_lane.sv : tree array testbench at 16 and 4 lanes
// =============================================================================

module tb_tree_lane;

  logic clk;
  logic done_full;
  logic done_reduced;
  int   errors_full;
  int   errors_reduced;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  tb_tree_env #(
    .LANES(16)
  ) u_full (
    .clk_i   (clk),
    .done_o  (done_full),
    .errors_o(errors_full)
  );

  tb_tree_env #(
    .LANES(4)
  ) u_reduced (
    .clk_i   (clk),
    .done_o  (done_reduced),
    .errors_o(errors_reduced)
  );

  initial begin
    wait (done_full && done_reduced);
    if (errors_full == 0 && errors_reduced == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED: %0d errors at 16 lanes, %0d at 4 lanes", errors_full, errors_reduced);
    end
    $finish;
  end

  // Watchdog
  initial begin
    repeat (400000) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

endmodule
