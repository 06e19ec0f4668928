// =============================================================================
// sgb_feature_pkg.sv : update and feature program formats
// =============================================================================

package sgb_feature_pkg;

  import sgb_pkg::*;

  // ===========================================================================
  // Update program
  // ===========================================================================

  typedef enum logic [2:0] {
    UPD_NONE  = 3'd0,
    UPD_STORE = 3'd1,
    UPD_MIN   = 3'd2,
    UPD_MAX   = 3'd3,
    UPD_EWMA  = 3'd4
  } update_op_e;

  // Word 0 keeps OP (bits 2:0) and SRC (bits 7:4)
  typedef struct packed {
    logic [FIELD_W-1:0] src;
    update_op_e         op;
  } update_ctrl_t;

  // Word 1
  typedef struct packed {
    bf16_t beta;
    bf16_t alpha;
  } update_coef_t;

  localparam int unsigned UPDATE_CTRL_W = $bits(update_ctrl_t);
  localparam int unsigned UPDATE_COEF_W = $bits(update_coef_t);
  localparam int unsigned UPDATE_ENTRIES = TYPES * STATE_WORDS;
  localparam int unsigned UPDATE_WORDS = 2 * UPDATE_ENTRIES;
  localparam int unsigned ENTRY_IDX_W = $clog2(UPDATE_ENTRIES);
  localparam int unsigned WORD_IDX_W = $clog2(STATE_WORDS);

  localparam int unsigned CTRL_CODE_W = UPDATE_CTRL_W + secded_check_w(UPDATE_CTRL_W);
  localparam int unsigned COEF_CODE_W = UPDATE_COEF_W + secded_check_w(UPDATE_COEF_W);

  typedef logic [CTRL_CODE_W-1:0] ctrl_code_t;
  typedef logic [COEF_CODE_W-1:0] coef_code_t;

  // One RAM row per type, its 16 entries side by side, each word its own codeword
  typedef struct packed {
    coef_code_t coef;
    ctrl_code_t ctrl;
  } entry_code_t;

  typedef entry_code_t [STATE_WORDS-1:0] update_row_t;

  // ===========================================================================
  // Feature program
  // ===========================================================================

  typedef enum logic [2:0] {
    FEAT_OFF       = 3'd0,
    FEAT_COPY      = 3'd1,
    FEAT_DELTA     = 3'd2,
    FEAT_MIN       = 3'd3,
    FEAT_MAX       = 3'd4,
    FEAT_IMBALANCE = 3'd5
  } feature_op_e;

  // Operand A: 0-15 field, 16-31 word before the update, 32-47 word after
  // the update, 48-63 missing. Operand B: 0-15 field, 16-31 word before.
  typedef struct packed {
    logic [4:0]  b;
    logic [5:0]  a;
    feature_op_e op;
  } feature_ctrl_t;

  localparam int unsigned FEATURE_CTRL_W = $bits(feature_ctrl_t);

  // Program word picked at a use for the fault entry and the write-back
  typedef enum logic [1:0] {
    PICK_NONE,
    PICK_CTRL,
    PICK_COEF,
    PICK_FEAT
  } pick_e;

  // Features computed by the shared lanes, one per lane in each of four passes
  localparam int unsigned FEATURE_LANES = 16;
  localparam int unsigned FEATURE_PASSES = FEATURES / FEATURE_LANES;
  localparam int unsigned PASS_W = $clog2(FEATURE_PASSES);

  // ===========================================================================
  // Item pipeline
  // ===========================================================================

  // Stage k holds an item k cycles after it was taken. Updates use the FMA
  // from stage 2 to stage 5, and the shared lanes run passes in stages 1 to 4.
  localparam int unsigned FEATURE_STAGES = 6;
  localparam int unsigned STAGE_PASS0 = 1;
  localparam int unsigned STAGE_FMA = 2;
  localparam int unsigned STAGE_AFTER = 5;
  localparam int unsigned STAGE_EVAL = 6;

  typedef logic [STATE_WORDS-1:0][FP_W-1:0] words_t;

endpackage
