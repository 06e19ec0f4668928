// =============================================================================
// sgb_tree_pkg.sv : tree array and evaluation queue types
// =============================================================================

package sgb_tree_pkg;

  import sgb_pkg::*;

  // ===========================================================================
  // Evaluation queue
  // ===========================================================================

  typedef struct packed {
    eval_tag_t                     etag;
    logic [FEATURES-1:0]           missing;
    logic [FEATURES-1:0][FP_W-1:0] feature;
  } eval_word_t;

  localparam int unsigned EVAL_ORDER_W = $clog2(EVAL_QUEUE_DEPTH) + 1;

  typedef struct packed {
    logic [EVAL_ORDER_W-1:0] seq;         // evaluations accepted ahead of the token
    logic                    model_slot;  // slot of the packet that the token ends
    token_t                  token;
  } eval_token_entry_t;

  // ===========================================================================
  // Issue pipeline
  // ===========================================================================

  typedef struct packed {
    logic   valid;
    logic   model_slot;
    token_t token;
  } token_stage_t;

  // ===========================================================================
  // Fault entry
  // ===========================================================================

  typedef enum logic [2:0] {
    TREE_PICK_NONE     = 3'd0,
    TREE_PICK_DROP     = 3'd1,
    TREE_PICK_QUEUE_UE = 3'd2,
    TREE_PICK_QUEUE_CE = 3'd3,
    TREE_PICK_EVAL     = 3'd4,
    TREE_PICK_MAINT    = 3'd5
  } tree_pick_e;

endpackage
