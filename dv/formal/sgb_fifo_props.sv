// =============================================================================
// sgb_fifo_props.sv : order, occupancy and hold properties of sgb_fifo
// =============================================================================

module sgb_fifo_props #(
  parameter  int unsigned WIDTH   = 8,
  parameter  int unsigned DEPTH   = 4,
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
  input logic clk_i,
  input logic rst_ni,

  input logic [WIDTH-1:0] in_i,
  input logic             in_valid_i,
  input logic             in_ready_o,

  input logic [WIDTH-1:0] out_o,
  input logic             out_valid_o,
  input logic             out_ready_i,

  input logic [COUNT_W-1:0] count_o,

  // Free choice, left open in the proof
  input logic watch_i
);

  `include "sgb_formal.svh"

`SGB_FORMAL_START

  localparam logic [COUNT_W-1:0] FULL = COUNT_W'(DEPTH);

  // ===========================================================================
  // Watched word choice
  // ===========================================================================

  // Any pushed word can become the watched one, so a proof for the watched
  // word holds for every word
  logic watch;

`ifdef FORMAL
  assign watch = watch_i;
`else
  always_ff @(posedge clk_i) watch <= 1'($urandom_range(0, 3) == 0);
`endif

  // ===========================================================================
  // Occupancy model
  // ===========================================================================

  logic               push;
  logic               pop;
  logic [COUNT_W-1:0] held_q;

  assign push = in_valid_i && in_ready_o;
  assign pop  = out_valid_o && out_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      held_q <= held_q + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  // ===========================================================================
  // Watched word
  // ===========================================================================

  logic               watching_q;
  logic [  WIDTH-1:0] watched_q;
  logic [COUNT_W-1:0] ahead_q;
  logic               watched_leaves;

  assign watched_leaves = watching_q && pop && (ahead_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watching_q <= 1'b0;
      watched_q  <= '0;
      ahead_q    <= '0;
    end else if (watching_q) begin
      if (watched_leaves) begin
        watching_q <= 1'b0;
      end else if (pop) begin
        ahead_q <= ahead_q - 1'b1;
      end
    end else if (watch && push) begin
      watching_q <= 1'b1;
      watched_q  <= in_i;
      ahead_q    <= held_q - COUNT_W'(pop);
    end
  end

  // ===========================================================================
  // Hold model
  // ===========================================================================

  logic             stalled_q;
  logic [WIDTH-1:0] stalled_word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stalled_q      <= 1'b0;
      stalled_word_q <= '0;
    end else begin
      stalled_q      <= out_valid_o && !out_ready_i;
      stalled_word_q <= out_o;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  `SGB_PROVE(count_exact, count_o == held_q)
  `SGB_PROVE(full_exact, in_ready_o == (held_q != FULL))
  `SGB_PROVE(empty_exact, out_valid_o == (held_q != '0))
  `SGB_PROVE(watched_inside, !watching_q || (ahead_q < held_q))
  `SGB_PROVE(watched_in_order, !watched_leaves || (out_o == watched_q))
  `SGB_PROVE(output_held, !stalled_q || (out_valid_o && (out_o == stalled_word_q)))

endmodule

bind sgb_fifo sgb_fifo_props #(
  .WIDTH(WIDTH),
  .DEPTH(DEPTH)
) u_props (
  .watch_i(),
  .*
);
