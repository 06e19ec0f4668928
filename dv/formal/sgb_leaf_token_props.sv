// =============================================================================
// sgb_leaf_token_props.sv : token FIFO room in the leaf and reduction unit
// =============================================================================

module sgb_leaf_token_props
  import sgb_pkg::*;
#(
  localparam int unsigned COUNT_W = $clog2(LEAF_TOKEN_DEPTH + 1)
) (
  input logic clk_i,
  input logic rst_ni,

  input logic token_valid_i,
  input logic token_free_o,

  // Token FIFO
  input logic               token_in_ready,
  input logic               token_go,
  input logic [COUNT_W-1:0] token_count
);

  `include "sgb_formal.svh"

`SGB_FORMAL_START

  localparam logic [COUNT_W-1:0] FULL = COUNT_W'(LEAF_TOKEN_DEPTH);

  // ===========================================================================
  // Credit seen at the ports
  // ===========================================================================

  // Tokens taken and not yet returned as credit
  logic [COUNT_W-1:0] owed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
    end else begin
      owed_q <= owed_q + COUNT_W'(token_valid_i) - COUNT_W'(token_free_o);
    end
  end

  // ===========================================================================
  // Environment
  // ===========================================================================

  // The tree array's credit rule, which the tree_token harness proves
  `SGB_ENV(env_credit_rule, !token_valid_i || (owed_q < FULL))

  // ===========================================================================
  // Properties
  // ===========================================================================

  // FIFO room
  `SGB_PROVE(token_write_not_full, !token_valid_i || (token_count < FULL))
  `SGB_PROVE(token_write_ready, !token_valid_i || token_in_ready)
  `SGB_PROVE(token_read_not_empty, !token_go || (token_count != '0))
  `SGB_PROVE(token_count_bound, token_count <= FULL)

  // Credit
  `SGB_PROVE(owed_exact,
             (COUNT_W + 1)'(owed_q) == (COUNT_W + 1)'(token_count) + (COUNT_W + 1)'(token_free_o))
  `SGB_PROVE(free_for_held_token, !token_free_o || (owed_q != '0))

  // ===========================================================================
  // Reach
  // ===========================================================================

  `SGB_REACH(reach_last_entry, token_valid_i && (token_count == FULL - 1'b1))
  `SGB_REACH(reach_read_full, token_go && (token_count == FULL))
  `SGB_REACH(reach_write_beside_read, token_valid_i && token_go && (owed_q == FULL - 1'b1))

endmodule

bind sgb_leaf_reduce sgb_leaf_token_props u_token_props (.*);
