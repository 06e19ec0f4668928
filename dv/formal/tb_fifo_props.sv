// =============================================================================
// tb_fifo_props.sv : random stimulus for the sgb_fifo properties
// =============================================================================

module tb_fifo_props;

  localparam int unsigned WIDTH = 8;
  localparam int unsigned CYCLES = 20000;
  localparam int unsigned RESET_EVERY = 4999;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ===========================================================================
  // Two depths, one a power of two
  // ===========================================================================

  logic [1:0][WIDTH-1:0] in_data;
  logic [1:0]            in_valid;
  logic [1:0]            in_ready;
  logic [1:0][WIDTH-1:0] out_data;
  logic [1:0]            out_valid;
  logic [1:0]            out_ready;
  logic [1:0][      2:0] count;

  sgb_fifo #(
    .WIDTH(WIDTH),
    .DEPTH(4)
  ) u_fifo_4 (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .in_i       (in_data[0]),
    .in_valid_i (in_valid[0]),
    .in_ready_o (in_ready[0]),
    .out_o      (out_data[0]),
    .out_valid_o(out_valid[0]),
    .out_ready_i(out_ready[0]),
    .count_o    (count[0])
  );

  sgb_fifo #(
    .WIDTH(WIDTH),
    .DEPTH(3)
  ) u_fifo_3 (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .in_i       (in_data[1]),
    .in_valid_i (in_valid[1]),
    .in_ready_o (in_ready[1]),
    .out_o      (out_data[1]),
    .out_valid_o(out_valid[1]),
    .out_ready_i(out_ready[1]),
    .count_o    (count[1][1:0])
  );

  assign count[1][2] = 1'b0;

  // ===========================================================================
  // Activity
  // ===========================================================================

  // Watched words that left, so that a run that checked nothing shows up
  int unsigned watched_out = 0;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      watched_out <= watched_out + 32'(u_fifo_4.u_props.watched_leaves)
          + 32'(u_fifo_3.u_props.watched_leaves);
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  // Each phase of 500 cycles picks its own push and pop rates, so the FIFOs
  // spend time both full and empty
  int unsigned push_percent;
  int unsigned pop_percent;

  initial begin
    rst_n     = 1'b0;
    in_data   = '0;
    in_valid  = '0;
    out_ready = '0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle % 500 == 0) begin
        push_percent = $urandom_range(10, 90);
        pop_percent  = $urandom_range(10, 90);
      end
      @(negedge clk);
      rst_n = (cycle % RESET_EVERY) != RESET_EVERY - 1;
      for (int f = 0; f < 2; f++) begin
        in_data[f]   = WIDTH'($urandom);
        in_valid[f]  = $urandom_range(0, 99) < push_percent;
        out_ready[f] = $urandom_range(0, 99) < pop_percent;
      end
    end

    $display("watched words out %0d", watched_out);
    if (watched_out < 1000) begin
      $fatal(1, "too little activity");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
