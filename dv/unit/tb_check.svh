// =============================================================================
// tb_check.svh : error count, watchdog and verdict of unit testbenches
// =============================================================================

// Included in a testbench module that declares clk and WATCHDOG_CYCLES

  int unsigned errors = 0;
  int unsigned cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no progress after %0d cycles", cycle);
    end
  end

  task automatic check(input bit condition, input string what);
    if (!condition) begin
      errors++;
      $error("check failed: %s", what);
    end
  endtask

  task automatic finish_test();
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED with %0d errors", errors);
    end
    $finish;
  endtask
