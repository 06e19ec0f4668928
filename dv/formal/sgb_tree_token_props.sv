// =============================================================================
// sgb_tree_token_props.sv : packet-end token credit of the tree array
// =============================================================================

module sgb_tree_token_props
  import sgb_pkg::*;
  import sgb_tree_pkg::*;
#(
  localparam int unsigned CREDIT_W = $clog2(LEAF_TOKEN_DEPTH + 1),
  localparam int unsigned STAGES   = DEPTH + 3
) (
  input logic clk_i,
  input logic rst_ni,

  input logic token_valid_o,
  input logic token_free_i,

  // Launch and credit
  input logic                        launch_token,
  input logic         [CREDIT_W-1:0] tokens_out_q,
  input token_stage_t [  STAGES-1:0] token_pipe_q
);

  `include "sgb_formal.svh"

`SGB_FORMAL_START

  localparam logic [CREDIT_W-1:0] CREDITS = CREDIT_W'(LEAF_TOKEN_DEPTH);

  // ===========================================================================
  // Tokens in the pipe and at the leaf unit
  // ===========================================================================

  // Tokens delivered to the leaf unit and not yet returned as credit
  logic [CREDIT_W-1:0] held_q;
  logic [CREDIT_W-1:0] in_pipe;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      held_q <= held_q + CREDIT_W'(token_valid_o) - CREDIT_W'(token_free_i);
    end
  end

  always_comb begin
    in_pipe = '0;
    for (int j = 0; j < STAGES; j++) begin
      in_pipe = in_pipe + CREDIT_W'(token_pipe_q[j].valid);
    end
  end

  // ===========================================================================
  // Environment
  // ===========================================================================

  // The leaf unit returns a credit only for a token it holds, which the
  // leaf_token harness proves
  `SGB_ENV(env_free_for_held_token, !token_free_i || (held_q != '0))

  // ===========================================================================
  // Properties
  // ===========================================================================

  // Counter bounds
  `SGB_PROVE(credit_bound, tokens_out_q <= CREDITS)
  `SGB_PROVE(credit_no_underflow, !token_free_i || (tokens_out_q != '0))
  `SGB_PROVE(launch_with_credit, !launch_token || (tokens_out_q < CREDITS))

  // Every counted token is in the pipe or at the leaf unit
  `SGB_PROVE(credit_exact,
             (CREDIT_W + 1)'(tokens_out_q) == (CREDIT_W + 1)'(in_pipe) + (CREDIT_W + 1)'(held_q))
  `SGB_PROVE(token_sent_with_credit, !token_valid_o || (held_q < CREDITS))

endmodule

bind sgb_tree_array sgb_tree_token_props u_token_props (.*);
