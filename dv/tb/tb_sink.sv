// =============================================================================
// tb_sink.sv : order-entry sink model with seeded backpressure
// =============================================================================

module tb_sink (
  input  logic clk_i,
  output logic tready_o
);

  localparam int MODE_READY   = 0;
  localparam int MODE_RANDOM  = 1;
  localparam int MODE_STALLED = 2;

  int          mode;
  int          percent;
  logic [31:0] state;

  task automatic configure(input int new_mode, input int new_percent, input int seed);
    mode    = new_mode;
    percent = new_percent;
    state   = (seed == 0) ? 32'h1 : seed;
  endtask

  // xorshift32 keeps the pattern fixed for a seed whatever the simulator
  function automatic logic [31:0] step(logic [31:0] value);
    logic [31:0] next;
    next = value ^ (value << 13);
    next = next ^ (next >> 17);
    next = next ^ (next << 5);
    return next;
  endfunction

  initial begin
    mode     = MODE_READY;
    percent  = 100;
    state    = 32'h1;
    tready_o = 1'b1;
    forever begin
      @(negedge clk_i);
      drive();
    end
  end

  task automatic drive();
    case (mode)
      MODE_READY:   tready_o = 1'b1;
      MODE_STALLED: tready_o = 1'b0;
      default: begin
        state    = step(state);
        tready_o = (state % 100) < percent;
      end
    endcase
  endtask

endmodule
