// =============================================================================
// sgb_fifo.sv : flop FIFO with registered output
// =============================================================================

module sgb_fifo #(
  parameter  int unsigned WIDTH   = 8,
  parameter  int unsigned DEPTH   = 4,
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1),
  localparam int unsigned PTR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input logic clk_i,
  input logic rst_ni,

  input  logic [WIDTH-1:0] in_i,
  input  logic             in_valid_i,
  output logic             in_ready_o,

  output logic [WIDTH-1:0] out_o,
  output logic             out_valid_o,
  input  logic             out_ready_i,

  output logic [COUNT_W-1:0] count_o
);

  `include "sgb_assert.svh"

  localparam logic [PTR_W-1:0] LAST_PTR = PTR_W'(DEPTH - 1);
  localparam logic [COUNT_W-1:0] FULL = COUNT_W'(DEPTH);

  logic [  DEPTH-1:0][WIDTH-1:0] entry_q;
  logic [  PTR_W-1:0]            write_ptr_q;
  logic [  PTR_W-1:0]            read_ptr_q;
  logic [COUNT_W-1:0]            count_q;
  logic                          push;
  logic                          pop;

  assign in_ready_o  = count_q != FULL;
  assign out_valid_o = count_q != '0;
  assign push        = in_valid_i && in_ready_o;
  assign pop         = out_valid_o && out_ready_i;
  assign out_o       = entry_q[read_ptr_q];
  assign count_o     = count_q;

  // ===========================================================================
  // Pointers
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else begin
      if (push) begin
        write_ptr_q <= (write_ptr_q == LAST_PTR) ? '0 : write_ptr_q + 1'b1;
      end
      if (pop) begin
        read_ptr_q <= (read_ptr_q == LAST_PTR) ? '0 : read_ptr_q + 1'b1;
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // ===========================================================================
  // Storage
  // ===========================================================================

  always_ff @(posedge clk_i) begin
    if (push) begin
      entry_q[write_ptr_q] <= in_i;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SGB_ASSERT(count_in_range, count_q <= FULL)
  `SGB_ASSERT(no_push_when_full, (count_q == FULL) |-> !push)
  `SGB_ASSERT(no_pop_when_empty, (count_q == '0) |-> !pop)
  `SGB_ASSERT(output_held, out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_o))
  `SGB_ASSERT_KNOWN(in_valid_known, in_valid_i)
  `SGB_ASSERT_KNOWN(out_ready_known, out_ready_i)

endmodule
