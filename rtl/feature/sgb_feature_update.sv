// =============================================================================
// sgb_feature_update.sv : state word update and write-back
// =============================================================================

module sgb_feature_update
  import sgb_pkg::*;
  import sgb_feature_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input logic [STAGE_AFTER:1] stage_i,
  input logic                 take_i,

  input fld_kind_e                                kind_i,
  input logic                                     snapshot_i,
  input logic                                     clear_i,
  input logic                                     skip_i,
  input logic                                     same_i,
  input logic                                     stale_i,
  input logic                                     unreadable_i,
  input logic         [     FIELDS-1:0]           present_i,
  input logic         [     FIELDS-1:0][FP_W-1:0] value_i,
  input logic         [  SCB_IDX_W-1:0]           ctx_id_i,
  input instr_t                                   instrument_i,
  input logic         [    EPOCH_W-1:0]           epoch_eff_i,
  input context_t                                 ctx_i,
  input update_ctrl_t [STATE_WORDS-1:0]           ctrl_i,
  input update_coef_t [STATE_WORDS-1:0]           coef_i,
  input words_t                                   product_i,

  output words_t                   lane_word_o,
  output logic   [STATE_WORDS-1:0] lane_word_missing_o,
  output words_t                   after_word_o,
  output logic   [STATE_WORDS-1:0] after_missing_o,
  output instr_t                   instrument_o,

  output ctx_wb_t wb_o,
  output logic    wb_valid_o
);

  `include "sgb_assert.svh"

  // ===========================================================================
  // Stage copies
  // ===========================================================================

  // Every state word, and the epoch, has its own copies of stage bits 1 and 5
  // for its selects, so that no select waits for the buffer tree of a stage_i
  // bit with more than 500 loads. The copies load exactly as the feature unit
  // loads stage_q, and keep stops synthesis from merging them.
  logic [STATE_WORDS-1:0] pass_copy_q;
  logic [STATE_WORDS-1:0] after_copy_q;
  logic                   epoch_after_q;

  for (genvar w = 0; w < STATE_WORDS; w++) begin : g_copy
    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pass_copy_q[w] <= 1'b0;
      end else begin
        pass_copy_q[w] <= take_i;
      end
    end

    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        after_copy_q[w] <= 1'b0;
      end else begin
        after_copy_q[w] <= stage_i[STAGE_AFTER-1];
      end
    end
  end

  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_after_q <= 1'b0;
    end else begin
      epoch_after_q <= stage_i[STAGE_AFTER-1];
    end
  end

  // ===========================================================================
  // Words before the update, stage 1
  // ===========================================================================

  context_t                   latest_q;
  context_t                   after;
  logic                       back_keep_q;
  logic     [STATE_WORDS-1:0] forward;
  logic                       forward_epoch;
  context_t                   prior;
  logic                       stale;
  logic                       frozen;
  logic     [STATE_WORDS-1:0] before_missing;

  context_t                   before_q;
  logic     [STATE_WORDS-1:0] before_missing_q;
  logic                       frozen_q;

  // The previous item is in stage 5 exactly when it is four cycles ahead, and
  // its words then come straight from the FMA.
  assign forward       = after_copy_q & {STATE_WORDS{back_keep_q}};
  assign forward_epoch = epoch_after_q && back_keep_q;

  always_comb begin
    if (!same_i) begin
      prior.epoch = ctx_i.epoch;
    end else if (forward_epoch) begin
      prior.epoch = after.epoch;
    end else begin
      prior.epoch = latest_q.epoch;
    end

    for (int unsigned w = 0; w < STATE_WORDS; w++) begin
      if (!same_i) begin
        prior.valid[w] = ctx_i.valid[w];
        prior.word[w]  = ctx_i.word[w];
      end else if (forward[w]) begin
        prior.valid[w] = after.valid[w];
        prior.word[w]  = after.word[w];
      end else begin
        prior.valid[w] = latest_q.valid[w];
        prior.word[w]  = latest_q.word[w];
      end
    end
  end

  // A forwarded version carries the epoch that decides staleness. A message
  // whose version was unreadable updates nothing, a snapshot included.
  assign stale  = same_i ? (prior.epoch != epoch_eff_i) : stale_i;
  assign frozen = (kind_i == FLD_MSG) && ((stale && !snapshot_i) || unreadable_i);

  always_comb begin
    for (int unsigned w = 0; w < STATE_WORDS; w++) begin
      before_missing[w] = !prior.valid[w] || frozen || snapshot_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frozen_q <= 1'b0;
    end else if (stage_i[STAGE_PASS0]) begin
      frozen_q <= frozen;
    end
  end

  // The word registers load on the copies to share their selects with the
  // lane words below.
  always_ff @(posedge clk_i) begin
    if (stage_i[STAGE_PASS0]) begin
      before_q.epoch <= prior.epoch;
    end
    for (int unsigned w = 0; w < STATE_WORDS; w++) begin
      if (pass_copy_q[w]) begin
        before_q.valid[w]   <= prior.valid[w];
        before_q.word[w]    <= prior.word[w];
        before_missing_q[w] <= before_missing[w];
      end
    end
  end

  // Pass 0 reads the words before they are registered
  always_comb begin
    for (int unsigned w = 0; w < STATE_WORDS; w++) begin
      lane_word_o[w]         = pass_copy_q[w] ? prior.word[w] : before_q.word[w];
      lane_word_missing_o[w] = pass_copy_q[w] ? before_missing[w] : before_missing_q[w];
    end
  end

  // ===========================================================================
  // Update, stage 2
  // ===========================================================================

  logic                     updating;
  logic                     clearing;
  logic   [STATE_WORDS-1:0] apply;
  words_t                   new_word;
  logic   [STATE_WORDS-1:0] new_valid;
  logic   [STATE_WORDS-1:0] use_fma;
  logic   [STATE_WORDS-1:0] x_lt_s;
  words_t                   source_value;
  logic   [STATE_WORDS-1:0] source_present;

  assign updating = (kind_i == FLD_MSG) && !skip_i && !frozen_q;
  assign clearing = ((kind_i == FLD_MSG) && snapshot_i && !frozen_q) || clear_i;

  for (genvar w = 0; w < STATE_WORDS; w++) begin : g_update
    assign source_value[w]   = value_i[ctrl_i[w].src];
    assign source_present[w] = present_i[ctrl_i[w].src];

    sgb_fp_lt_total u_compare (
      .a_i (source_value[w]),
      .b_i (before_q.word[w]),
      .lt_o(x_lt_s[w])
    );
  end

  always_comb begin
    for (int unsigned w = 0; w < STATE_WORDS; w++) begin
      logic  known_op;
      fp32_t x;
      fp32_t s;
      x            = source_value[w];
      s            = before_q.word[w];
      known_op     = ctrl_i[w].op inside {UPD_STORE, UPD_MIN, UPD_MAX, UPD_EWMA};
      apply[w]     = updating && known_op && source_present[w];

      use_fma[w]   = 1'b0;
      new_valid[w] = 1'b1;
      if (apply[w]) begin
        if (before_missing_q[w]) begin
          new_word[w] = x;
        end else begin
          unique case (ctrl_i[w].op)
            UPD_MIN: new_word[w] = x_lt_s[w] ? x : s;
            UPD_MAX: new_word[w] = x_lt_s[w] ? s : x;
            UPD_EWMA: begin
              new_word[w] = s;
              use_fma[w]  = 1'b1;
            end
            default: new_word[w] = x;
          endcase
        end
      end else if (clearing) begin
        new_word[w]  = '0;
        new_valid[w] = 1'b0;
      end else begin
        // Host reads and stale messages pass their words on unchanged
        new_word[w]  = s;
        new_valid[w] = before_q.valid[w];
      end
    end
  end

  logic      [STATE_WORDS-1:0]           blend_valid;
  logic      [STATE_WORDS-1:0][FP_W-1:0] blend;
  fp_flags_t [STATE_WORDS-1:0]           blend_flags;

  for (genvar w = 0; w < STATE_WORDS; w++) begin : g_blend
    sgb_fp_fma_bf16 u_fma (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (stage_i[STAGE_FMA]),
      .a_i     (coef_i[w].beta),
      .b_i     (before_q.word[w]),
      .c_i     (product_i[w]),
      .valid_o (blend_valid[w]),
      .result_o(blend[w]),
      .flags_o (blend_flags[w])
    );
  end

  // ===========================================================================
  // Back registers, stages 3 to 5
  // ===========================================================================

  words_t                   back_word_q;
  logic   [STATE_WORDS-1:0] back_valid_q;
  logic   [STATE_WORDS-1:0] back_fma_q;
  logic   [    EPOCH_W-1:0] back_epoch_q;
  logic                     back_modified_q;
  logic                     back_wb_q;
  logic                     back_frozen_q;
  logic   [  SCB_IDX_W-1:0] back_ctx_id_q;
  instr_t                   back_instrument_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      back_keep_q <= 1'b0;
      back_wb_q   <= 1'b0;
    end else if (stage_i[STAGE_FMA]) begin
      back_keep_q <= !skip_i;
      back_wb_q   <= !skip_i && ((kind_i == FLD_MSG) || clear_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_i[STAGE_FMA]) begin
      back_word_q       <= new_word;
      back_valid_q      <= new_valid;
      back_fma_q        <= use_fma;
      back_epoch_q      <= clearing ? epoch_eff_i : before_q.epoch;
      back_modified_q   <= clearing || (|apply);
      back_frozen_q     <= frozen_q;
      back_ctx_id_q     <= ctx_id_i;
      back_instrument_q <= instrument_i;
    end
  end

  assign instrument_o = back_instrument_q;

  // ===========================================================================
  // Words after the update, stage 5
  // ===========================================================================

  words_t                    after_word_q;
  logic    [STATE_WORDS-1:0] after_missing_q;
  ctx_wb_t                   wb_q;
  logic                      wb_valid_q;

  always_comb begin
    after.valid = back_valid_q;
    after.epoch = back_epoch_q;
    for (int unsigned w = 0; w < STATE_WORDS; w++) begin
      after.word[w] = back_fma_q[w] ? blend[w] : back_word_q[w];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_valid_q <= 1'b0;
    end else begin
      wb_valid_q <= stage_i[STAGE_AFTER] && back_wb_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_i[STAGE_AFTER]) begin
      wb_q.ctx_id     <= back_ctx_id_q;
      wb_q.instrument <= back_instrument_q;
      wb_q.modified   <= back_modified_q;
      wb_q.ctx        <= after;
      after_word_q    <= after.word;
      for (int unsigned w = 0; w < STATE_WORDS; w++) begin
        after_missing_q[w] <= !back_valid_q[w] || back_frozen_q;
      end
    end
  end

  // Kept version, loaded on the forwarding copies
  always_ff @(posedge clk_i) begin
    if (forward_epoch) begin
      latest_q.epoch <= after.epoch;
    end
    for (int unsigned w = 0; w < STATE_WORDS; w++) begin
      if (forward[w]) begin
        latest_q.valid[w] <= after.valid[w];
        latest_q.word[w]  <= after.word[w];
      end
    end
  end

  assign wb_o            = wb_q;
  assign wb_valid_o      = wb_valid_q;
  assign after_word_o    = after_word_q;
  assign after_missing_o = after_missing_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SGB_ASSERT(items_spaced, $onehot0(stage_i[4:1]))
  `SGB_ASSERT(blend_aligned, blend_valid == {STATE_WORDS{stage_i[STAGE_AFTER]}})
  `SGB_ASSERT(frozen_changes_nothing, stage_i[STAGE_FMA] && frozen_q |-> !clearing && !(|apply))
  `SGB_ASSERT(blend_only_applied, stage_i[STAGE_FMA] |-> (use_fma & ~apply) == '0)
  `SGB_ASSERT(write_back_of_item, wb_valid_o |-> $past(stage_i[STAGE_AFTER]))
  `SGB_ASSERT(clear_by_host, clear_i |-> (kind_i == FLD_HOST) && !snapshot_i)
  `SGB_ASSERT(pass_copies_match, pass_copy_q == {STATE_WORDS{stage_i[STAGE_PASS0]}})
  `SGB_ASSERT(after_copies_match,
              {epoch_after_q, after_copy_q} == {(STATE_WORDS + 1) {stage_i[STAGE_AFTER]}})
  `SGB_ASSERT_KNOWN(stage_known, stage_i)
  `SGB_ASSERT_KNOWN(take_known, take_i)

  logic unused_flags;
  assign unused_flags = ^blend_flags;

endmodule
