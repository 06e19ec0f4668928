// =============================================================================
// sgb_feature_unit.sv : state update and feature computation
// =============================================================================

module sgb_feature_unit
  import sgb_pkg::*;
  import sgb_feature_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input  fld_item_t fld_i,
  input  logic      fld_valid_i,
  output logic      fld_ready_o,

  input  ctx_rsp_t rsp_i,
  input  logic     rsp_valid_i,
  output logic     rsp_ready_o,

  output ctx_wb_t wb_o,
  output logic    wb_valid_o,

  output ctx_token_t token_o,
  output logic       token_valid_o,
  input  logic       token_ready_i,

  output eval_item_t eval_o,
  output logic       eval_valid_o,
  input  logic       eval_ready_i,

  output logic busy_o,

  input  reg_req_t                 reg_req_i,
  output reg_rsp_t                 reg_rsp_o,
  output count_inc_t               count_inc_o,
  output fault_t                   fault_o,
  output ecc_counts_t              ecc_count_o,
  input  scrub_cfg_t               scrub_cfg_i,
  input  ecc_inject_t              ecc_inject_i,
  output logic                     inject_done_o,
  output logic                     init_done_o,
  output logic        [ARRAYS-1:0] scrub_wrap_o
);

  `include "sgb_assert.svh"

  // ===========================================================================
  // Intake
  // ===========================================================================

  logic [FEATURE_STAGES:1] stage_q;
  logic                    token_valid_q;
  logic                    eval_valid_q;
  logic                    eval_token_q;
  logic                    table_bad;

  logic                    token_in;
  logic                    token_held;
  logic                    pipe_empty;
  logic                    spacing_ok;
  logic                    take_token;
  logic                    take_item;
  logic                    row_ready;

  assign token_in = fld_i.kind == FLD_TOKEN;
  assign token_held = token_valid_q || (eval_valid_q && eval_token_q);
  assign pipe_empty = !(|stage_q) && !eval_valid_q && !wb_valid_o;

  // One item every four cycles keeps the lanes and the FMA free of overlap
  assign spacing_ok = !stage_q[1] && !stage_q[2] && !stage_q[3];

  // A token waits until every earlier write-back and evaluation has left
  assign take_token = fld_valid_i && token_in && pipe_empty && !token_held;
  assign take_item   = fld_valid_i && !token_in && rsp_valid_i && row_ready && spacing_ok
                    && !token_held;

  assign fld_ready_o = take_token || take_item;
  assign rsp_ready_o = take_item;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
    end else begin
      stage_q <= {stage_q[FEATURE_STAGES-1:1], take_item};
    end
  end

  // ===========================================================================
  // Program tables
  // ===========================================================================

  logic                            use_tables;
  update_ctrl_t  [STATE_WORDS-1:0] update_ctrl;
  update_coef_t  [STATE_WORDS-1:0] update_coef;
  feature_ctrl_t [   FEATURES-1:0] feature_prog;
  logic                            use_ue;

  assign use_tables = take_item && (fld_i.kind == FLD_MSG) && !rsp_i.skip;

  // The program row of a response is read as soon as the response is
  // presented, because it belongs to the next item taken
  sgb_feature_tables u_tables (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .reg_req_i    (reg_req_i),
    .reg_rsp_o    (reg_rsp_o),
    .row_request_i(rsp_valid_i),
    .row_type_i   (rsp_i.msg_type),
    .row_ready_o  (row_ready),
    .take_i       (take_item),
    .use_i        (use_tables),
    .use_pkt_id_i (fld_i.tag.pkt_id),
    .update_ctrl_o(update_ctrl),
    .update_coef_o(update_coef),
    .feature_o    (feature_prog),
    .use_ue_o     (use_ue),
    .bad_o        (table_bad),
    .fault_o      (fault_o),
    .ecc_count_o  (ecc_count_o),
    .scrub_cfg_i  (scrub_cfg_i),
    .ecc_inject_i (ecc_inject_i),
    .inject_done_o(inject_done_o),
    .init_done_o  (init_done_o),
    .scrub_wrap_o (scrub_wrap_o)
  );

  // ===========================================================================
  // Front registers, stages 1 to 4
  // ===========================================================================

  fld_kind_e                                  front_kind_q;
  logic                                       front_snapshot_q;
  logic                                       front_clear_q;
  logic                                       front_skip_q;
  logic                                       front_same_q;
  logic                                       front_stale_q;
  logic                                       front_unreadable_q;
  logic                                       front_do_eval_q;
  logic                                       front_suppressed_q;
  eval_msg_t                                  front_tag_q;
  logic          [      FIELDS-1:0]           front_present_q;
  logic          [      FIELDS-1:0][FP_W-1:0] front_value_q;
  logic          [   SCB_IDX_W-1:0]           front_ctx_id_q;
  instr_t                                     front_instrument_q;
  logic          [SYMBOL_IDX_W-1:0]           front_symbol_q;
  logic          [     EPOCH_W-1:0]           front_epoch_eff_q;
  context_t                                   front_ctx_q;
  update_ctrl_t  [ STATE_WORDS-1:0]           front_ctrl_q;
  update_coef_t  [ STATE_WORDS-1:0]           front_coef_q;
  feature_ctrl_t [    FEATURES-1:0]           front_prog_q;

  logic                                       evaluating;
  logic                                       suppressed;

  assign evaluating = (fld_i.kind == FLD_MSG) && !rsp_i.skip && fld_i.evaluate;
  assign suppressed = rsp_i.suppress_eval || table_bad || use_ue || fld_i.suppress;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      front_kind_q       <= FLD_MSG;
      front_snapshot_q   <= 1'b0;
      front_clear_q      <= 1'b0;
      front_skip_q       <= 1'b1;
      front_same_q       <= 1'b0;
      front_stale_q      <= 1'b0;
      front_unreadable_q <= 1'b0;
      front_do_eval_q    <= 1'b0;
      front_suppressed_q <= 1'b0;
    end else if (take_item) begin
      front_kind_q       <= fld_i.kind;
      front_snapshot_q   <= (fld_i.kind == FLD_MSG) && fld_i.snapshot;
      front_clear_q      <= (fld_i.kind == FLD_HOST) && (fld_i.host_op == HOST_OP_CLEAR);
      front_skip_q       <= rsp_i.skip;
      front_same_q       <= rsp_i.same_as_prev;
      front_stale_q      <= rsp_i.stale;
      front_unreadable_q <= rsp_i.suppress_eval;
      front_do_eval_q    <= evaluating && !suppressed;
      front_suppressed_q <= evaluating && suppressed;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_item) begin
      front_tag_q.pkt_id     <= fld_i.tag.pkt_id;
      front_tag_q.msg_idx    <= fld_i.tag.msg_idx;
      front_tag_q.model_slot <= fld_i.tag.model_slot;
      front_present_q        <= fld_i.present;
      front_value_q          <= fld_i.value;
      front_ctx_id_q         <= rsp_i.ctx_id;
      front_instrument_q     <= rsp_i.instrument;
      front_symbol_q         <= rsp_i.symbol;
      front_epoch_eff_q      <= rsp_i.epoch_eff;
      front_ctx_q            <= rsp_i.ctx;
      front_ctrl_q           <= update_ctrl;
      front_coef_q           <= update_coef;
      front_prog_q           <= feature_prog;
    end
  end

  // ===========================================================================
  // Coefficient products, stages 0 to 2
  // ===========================================================================

  // ALPHA times the source field starts as the fields arrive
  logic      [STATE_WORDS-1:0]           product_valid;
  logic      [STATE_WORDS-1:0][FP_W-1:0] product;
  fp_flags_t [STATE_WORDS-1:0]           product_flags;

  for (genvar w = 0; w < STATE_WORDS; w++) begin : g_product
    sgb_fp_mul_bf16 u_mul (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (take_item),
      .a_i     (fld_i.value[update_ctrl[w].src]),
      .b_i     (update_coef[w].alpha),
      .valid_o (product_valid[w]),
      .result_o(product[w]),
      .flags_o (product_flags[w])
    );
  end

  // ===========================================================================
  // State word update and write-back, stages 1 to 5
  // ===========================================================================

  words_t                   lane_word;
  logic   [STATE_WORDS-1:0] lane_word_missing;
  words_t                   after_word;
  logic   [STATE_WORDS-1:0] after_missing;
  instr_t                   back_instrument;

  sgb_feature_update u_update (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .stage_i            (stage_q[STAGE_AFTER:1]),
    .take_i             (take_item),
    .kind_i             (front_kind_q),
    .snapshot_i         (front_snapshot_q),
    .clear_i            (front_clear_q),
    .skip_i             (front_skip_q),
    .same_i             (front_same_q),
    .stale_i            (front_stale_q),
    .unreadable_i       (front_unreadable_q),
    .present_i          (front_present_q),
    .value_i            (front_value_q),
    .ctx_id_i           (front_ctx_id_q),
    .instrument_i       (front_instrument_q),
    .epoch_eff_i        (front_epoch_eff_q),
    .ctx_i              (front_ctx_q),
    .ctrl_i             (front_ctrl_q),
    .coef_i             (front_coef_q),
    .product_i          (product),
    .lane_word_o        (lane_word),
    .lane_word_missing_o(lane_word_missing),
    .after_word_o       (after_word),
    .after_missing_o    (after_missing),
    .instrument_o       (back_instrument),
    .wb_o               (wb_o),
    .wb_valid_o         (wb_valid_o)
  );

  // ===========================================================================
  // Evaluation registers, stages 3 to 6
  // ===========================================================================

  logic                         back_do_eval_q;
  logic                         back_suppressed_q;
  eval_msg_t                    back_tag_q;
  logic      [SYMBOL_IDX_W-1:0] back_symbol_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      back_do_eval_q    <= 1'b0;
      back_suppressed_q <= 1'b0;
    end else if (stage_q[STAGE_FMA]) begin
      back_do_eval_q    <= front_do_eval_q;
      back_suppressed_q <= front_suppressed_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_q[STAGE_FMA]) begin
      back_tag_q    <= front_tag_q;
      back_symbol_q <= front_symbol_q;
    end
  end

  // ===========================================================================
  // Shared feature lanes, stages 1 to 6
  // ===========================================================================

  logic                                 pass_valid;
  logic [       PASS_W-1:0]             pass;
  logic [FEATURE_LANES-1:0]             lane_valid;
  logic [FEATURE_LANES-1:0][PASS_W-1:0] lane_pass;
  logic [FEATURE_LANES-1:0][  FP_W-1:0] lane_value;
  logic [FEATURE_LANES-1:0]             lane_missing;

  assign pass_valid = |stage_q[4:1];

  always_comb begin
    unique casez (stage_q[4:1])
      4'b???1: pass = PASS_W'(0);
      4'b??10: pass = PASS_W'(1);
      4'b?100: pass = PASS_W'(2);
      default: pass = PASS_W'(3);
    endcase
  end

  for (genvar l = 0; l < FEATURE_LANES; l++) begin : g_lane
    sgb_feature_lane u_lane (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .valid_i        (pass_valid),
      .pass_i         (pass),
      .program_i      (front_prog_q[FEATURE_LANES*pass+l]),
      .field_i        (front_value_q),
      .field_missing_i(~front_present_q),
      .word_i         (lane_word),
      .word_missing_i (lane_word_missing),
      .valid_o        (lane_valid[l]),
      .pass_o         (lane_pass[l]),
      .value_o        (lane_value[l]),
      .missing_o      (lane_missing[l])
    );
  end

  // ===========================================================================
  // Feature registers, one group per lane
  // ===========================================================================

  // Lane l computes features l, l+16, l+32 and l+48, one in each pass
  logic [FEATURES-1:0][FP_W-1:0] eval_feature;
  logic [FEATURES-1:0]           eval_missing;

  for (genvar l = 0; l < FEATURE_LANES; l++) begin : g_results
    feature_ctrl_t [FEATURE_PASSES-1:0]           pass_program;
    logic          [FEATURE_PASSES-1:0][FP_W-1:0] pass_feature;
    logic          [FEATURE_PASSES-1:0]           pass_missing;

    for (genvar p = 0; p < FEATURE_PASSES; p++) begin : g_pass
      assign pass_program[p]                 = front_prog_q[FEATURE_LANES*p+l];
      assign eval_feature[FEATURE_LANES*p+l] = pass_feature[p];
      assign eval_missing[FEATURE_LANES*p+l] = pass_missing[p];
    end

    sgb_feature_results u_results (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .load_i         (stage_q[STAGE_FMA]),
      .program_i      (pass_program),
      .lane_valid_i   (lane_valid[l]),
      .lane_pass_i    (lane_pass[l]),
      .lane_value_i   (lane_value[l]),
      .lane_missing_i (lane_missing[l]),
      .copy_i         (stage_q[STAGE_EVAL]),
      .after_word_i   (after_word),
      .after_missing_i(after_missing),
      .feature_o      (pass_feature),
      .missing_o      (pass_missing)
    );
  end

  // ===========================================================================
  // Evaluation output
  // ===========================================================================

  token_t     eval_token_value_q;
  eval_tag_t  eval_tag_q;
  count_inc_t count_q;
  ctx_token_t token_q;
  ctx_token_t token_in_value;

  assign token_in_value.pkt_id    = fld_i.tag.pkt_id;
  assign token_in_value.partition = fld_i.tag.partition;
  assign token_in_value.gapped    = fld_i.tag.gapped;
  assign token_in_value.commit    = fld_i.commit && !table_bad;
  assign token_in_value.lost      = fld_i.lost || (fld_i.commit && table_bad);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eval_valid_q  <= 1'b0;
      eval_token_q  <= 1'b0;
      token_valid_q <= 1'b0;
      count_q       <= '0;
    end else begin
      count_q <= '0;

      if (eval_valid_q && eval_ready_i) begin
        eval_valid_q <= 1'b0;
      end
      if (token_valid_q && token_ready_i) begin
        token_valid_q <= 1'b0;
      end

      if (stage_q[STAGE_EVAL]) begin
        eval_valid_q                 <= back_do_eval_q;
        eval_token_q                 <= 1'b0;
        count_q[CNT_EVALUATIONS]     <= back_do_eval_q;
        count_q[CNT_EVAL_SUPPRESSED] <= back_suppressed_q;
      end

      if (take_token) begin
        eval_valid_q  <= 1'b1;
        eval_token_q  <= 1'b1;
        token_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_token) begin
      token_q                   <= token_in_value;
      eval_token_value_q        <= '{pkt_id: token_in_value.pkt_id, commit: token_in_value.commit};
      eval_tag_q                <= '0;
      eval_tag_q.tag.pkt_id     <= fld_i.tag.pkt_id;
      eval_tag_q.tag.msg_idx    <= fld_i.tag.msg_idx;
      eval_tag_q.tag.model_slot <= fld_i.tag.model_slot;
    end
    if (stage_q[STAGE_EVAL]) begin
      eval_token_value_q    <= '0;
      eval_tag_q.tag        <= back_tag_q;
      eval_tag_q.instrument <= back_instrument;
      eval_tag_q.symbol     <= back_symbol_q;
    end
  end

  assign eval_o.is_token = eval_token_q;
  assign eval_o.token    = eval_token_value_q;
  assign eval_o.etag     = eval_tag_q;
  assign eval_o.missing  = eval_missing;
  assign eval_o.feature  = eval_feature;
  assign eval_valid_o    = eval_valid_q;

  assign token_o         = token_q;
  assign token_valid_o   = token_valid_q;

  assign count_inc_o     = count_q;
  assign busy_o          = (|stage_q) || token_valid_q || eval_valid_q || wb_valid_o;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SGB_ASSERT(response_with_item, rsp_ready_o |-> fld_ready_o && rsp_valid_i)
  `SGB_ASSERT(response_of_message,
              take_item && (fld_i.kind == FLD_MSG) |-> rsp_i.msg_type == fld_i.msg_type)
  `SGB_ASSERT(items_spaced, $onehot0(stage_q[4:1]))
  `SGB_ASSERT(products_aligned, product_valid == {STATE_WORDS{stage_q[STAGE_FMA]}})
  `SGB_ASSERT(evaluation_never_waits, eval_valid_o && !eval_o.is_token |-> eval_ready_i)
  `SGB_ASSERT(eval_held, eval_valid_o && !eval_ready_i |=> eval_valid_o && $stable(eval_o))
  `SGB_ASSERT(token_held_stable, token_valid_o && !token_ready_i |=> token_valid_o && $stable
                                 (token_o))
  `SGB_ASSERT(token_after_write_backs, token_valid_o |-> !(|stage_q) && !wb_valid_o)
  `SGB_ASSERT(eval_token_after_evals, eval_valid_o && eval_o.is_token |-> !(|stage_q))
  `SGB_ASSERT(write_backs_spaced, wb_valid_o |=> !wb_valid_o [* 3])
  `SGB_ASSERT(one_count_kind, !(count_q[CNT_EVALUATIONS] && count_q[CNT_EVAL_SUPPRESSED]))
  `SGB_ASSERT_KNOWN(fld_valid_known, fld_valid_i)
  `SGB_ASSERT_KNOWN(rsp_valid_known, rsp_valid_i)
  `SGB_ASSERT_KNOWN(eval_ready_known, eval_ready_i)
  `SGB_ASSERT_KNOWN(token_ready_known, token_ready_i)
  `SGB_ASSERT_KNOWN(wb_valid_known, wb_valid_o)

  logic unused_flags;
  assign unused_flags = ^{product_flags, fld_i.msg_type};

endmodule
