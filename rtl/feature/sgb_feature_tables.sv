// =============================================================================
// sgb_feature_tables.sv : update and feature programs with SECDED
// =============================================================================

module sgb_feature_tables
  import sgb_pkg::*;
  import sgb_feature_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input  reg_req_t reg_req_i,
  output reg_rsp_t reg_rsp_o,

  input  logic                            row_request_i,
  input  logic          [     TYPE_W-1:0] row_type_i,
  output logic                            row_ready_o,
  input  logic                            take_i,
  input  logic                            use_i,
  input  pkt_id_t                         use_pkt_id_i,
  output update_ctrl_t  [STATE_WORDS-1:0] update_ctrl_o,
  output update_coef_t  [STATE_WORDS-1:0] update_coef_o,
  output feature_ctrl_t [   FEATURES-1:0] feature_o,
  output logic                            use_ue_o,
  output logic                            bad_o,

  output fault_t                   fault_o,
  output ecc_counts_t              ecc_count_o,
  input  scrub_cfg_t               scrub_cfg_i,
  input  ecc_inject_t              ecc_inject_i,
  output logic                     inject_done_o,
  output logic                     init_done_o,
  output logic        [ARRAYS-1:0] scrub_wrap_o
);

  `include "sgb_assert.svh"

  localparam int unsigned FEAT_CODE_W = FEATURE_CTRL_W + secded_check_w(FEATURE_CTRL_W);

  typedef logic [FEAT_CODE_W-1:0] feat_code_t;

  // ===========================================================================
  // Storage
  // ===========================================================================

  // The update program sits in RAM below. The feature program (64 words of 20
  // bits) stays in flops, and since the all-zero codeword is valid, reset
  // leaves every feature word initialized.
  feat_code_t [      FEATURES-1:0] feat_q;
  logic       [UPDATE_ENTRIES-1:0] ctrl_bad_q;
  logic       [UPDATE_ENTRIES-1:0] coef_bad_q;
  logic       [      FEATURES-1:0] feat_bad_q;

  assign bad_o = |{ctrl_bad_q, coef_bad_q, feat_bad_q};

  // ===========================================================================
  // Update program RAM
  // ===========================================================================

  logic                           wb_pending_q;
  logic         [     TYPE_W-1:0] wb_type_q;
  pick_e                          wb_pick_q;
  logic         [    FIELD_W-1:0] wb_word_q;
  logic         [STATE_WORDS-1:0] wb_ctrl_ce_q;
  logic         [STATE_WORDS-1:0] wb_coef_ce_q;
  ctrl_code_t   [STATE_WORDS-1:0] wb_ctrl_code_q;
  coef_code_t   [STATE_WORDS-1:0] wb_coef_code_q;

  reg_rsp_t                       rsp_q;
  logic                           host_request;
  logic                           host_update;
  logic         [     TYPE_W-1:0] row_type;
  update_row_t                    use_row;
  logic                           upd_scrub_wrap;
  logic                           check;
  logic                           check_host;
  logic                           check_write;
  logic                           check_coef;
  logic         [ENTRY_IDX_W-1:0] check_entry;
  update_ctrl_t                   ctrl_port_data;
  update_coef_t                   coef_port_data;
  logic                           ctrl_port_ce;
  logic                           ctrl_port_ue;
  logic                           coef_port_ce;
  logic                           coef_port_ue;
  logic                           update_inject_done;

  assign reg_rsp_o    = rsp_q;
  assign host_request = reg_req_i.valid && !rsp_q.ready;
  assign host_update  = reg_req_i.addr[15:11] == REG_BASE_UPDATE[15:11];

  sgb_feature_update_ram u_update_ram (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .row_request_i (row_request_i),
    .row_type_i    (row_type_i),
    .row_ready_o   (row_ready_o),
    .row_type_o    (row_type),
    .row_o         (use_row),
    .take_i        (take_i),
    .wb_pending_i  (wb_pending_q),
    .wb_type_i     (wb_type_q),
    .wb_pick_i     (wb_pick_q),
    .wb_word_i     (wb_word_q),
    .wb_ctrl_ce_i  (wb_ctrl_ce_q),
    .wb_coef_ce_i  (wb_coef_ce_q),
    .wb_ctrl_code_i(wb_ctrl_code_q),
    .wb_coef_code_i(wb_coef_code_q),
    .host_request_i(host_request && host_update),
    .reg_req_i     (reg_req_i),
    .scrub_cfg_i   (scrub_cfg_i),
    .scrub_wrap_o  (upd_scrub_wrap),
    .check_o       (check),
    .check_host_o  (check_host),
    .check_write_o (check_write),
    .check_coef_o  (check_coef),
    .check_entry_o (check_entry),
    .ctrl_data_o   (ctrl_port_data),
    .ctrl_ce_o     (ctrl_port_ce),
    .ctrl_ue_o     (ctrl_port_ue),
    .coef_data_o   (coef_port_data),
    .coef_ce_o     (coef_port_ce),
    .coef_ue_o     (coef_port_ue),
    .ecc_inject_i  (ecc_inject_i),
    .inject_done_o (update_inject_done),
    .init_done_o   (init_done_o)
  );

  // ===========================================================================
  // Decode at use
  // ===========================================================================

  logic [STATE_WORDS-1:0][ENTRY_IDX_W-1:0] use_entry;
  logic [STATE_WORDS-1:0]                  ctrl_use_ce;
  logic [STATE_WORDS-1:0]                  ctrl_use_ue;
  logic [STATE_WORDS-1:0]                  coef_use_ce;
  logic [STATE_WORDS-1:0]                  coef_use_ue;
  logic [   FEATURES-1:0]                  feat_use_ce;
  logic [   FEATURES-1:0]                  feat_use_ue;

  for (genvar w = 0; w < STATE_WORDS; w++) begin : g_update_use
    assign use_entry[w] = {row_type, WORD_IDX_W'(w)};

    sgb_secded_dec #(
      .DATA_W(UPDATE_CTRL_W)
    ) u_ctrl_dec (
      .code_i(use_row[w].ctrl),
      .data_o(update_ctrl_o[w]),
      .ce_o  (ctrl_use_ce[w]),
      .ue_o  (ctrl_use_ue[w])
    );

    sgb_secded_dec #(
      .DATA_W(UPDATE_COEF_W)
    ) u_coef_dec (
      .code_i(use_row[w].coef),
      .data_o(update_coef_o[w]),
      .ce_o  (coef_use_ce[w]),
      .ue_o  (coef_use_ue[w])
    );
  end

  for (genvar j = 0; j < FEATURES; j++) begin : g_feature_use
    sgb_secded_dec #(
      .DATA_W(FEATURE_CTRL_W)
    ) u_feat_dec (
      .code_i(feat_q[j]),
      .data_o(feature_o[j]),
      .ce_o  (feat_use_ce[j]),
      .ue_o  (feat_use_ue[j])
    );
  end

  assign use_ue_o = use_i && |{ctrl_use_ue, coef_use_ue, feat_use_ue};

  // ===========================================================================
  // Write-back of every corrected word, one cycle after the use
  // ===========================================================================

  ctrl_code_t [STATE_WORDS-1:0] ctrl_use_code;
  coef_code_t [STATE_WORDS-1:0] coef_use_code;
  feat_code_t [   FEATURES-1:0] feat_use_code;

  for (genvar w = 0; w < STATE_WORDS; w++) begin : g_update_fix
    sgb_secded_enc #(
      .DATA_W(UPDATE_CTRL_W)
    ) u_ctrl_enc (
      .data_i(update_ctrl_o[w]),
      .code_o(ctrl_use_code[w])
    );

    sgb_secded_enc #(
      .DATA_W(UPDATE_COEF_W)
    ) u_coef_enc (
      .data_i(update_coef_o[w]),
      .code_o(coef_use_code[w])
    );
  end

  for (genvar j = 0; j < FEATURES; j++) begin : g_feature_fix
    sgb_secded_enc #(
      .DATA_W(FEATURE_CTRL_W)
    ) u_feat_enc (
      .data_i(feature_o[j]),
      .code_o(feat_use_code[j])
    );
  end

  // ===========================================================================
  // Word picked at use
  // ===========================================================================

  // The lowest correctable word of each array takes an armed flip at its
  // write-back. The fault names an uncorrectable word that is not yet marked
  // bad first.
  // Flags in priority order: control then coefficient of each word, then
  // the feature words.
  logic       [2*STATE_WORDS-1:0] update_ue_flags;
  logic       [2*STATE_WORDS-1:0] update_ce_flags;
  logic       [     FEATURES-1:0] feature_ue_flags;
  first_one_t                     ue_first;
  first_one_t                     ce_first;
  first_one_t                     ce_feature_first;
  pick_e                          ue_pick;
  pick_e                          ce_pick;
  logic                           ce_feature_found;
  logic       [      FIELD_W-1:0] ue_word;
  logic       [      FIELD_W-1:0] ce_word;
  logic       [    FEATURE_W-1:0] ue_feature;
  logic       [    FEATURE_W-1:0] ce_feature;

  always_comb begin
    for (int unsigned w = 0; w < STATE_WORDS; w++) begin
      update_ue_flags[2*w]   = ctrl_use_ue[w] && !ctrl_bad_q[use_entry[w]];
      update_ue_flags[2*w+1] = coef_use_ue[w] && !coef_bad_q[use_entry[w]];
      update_ce_flags[2*w]   = ctrl_use_ce[w];
      update_ce_flags[2*w+1] = coef_use_ce[w];
    end
    feature_ue_flags = feat_use_ue & ~feat_bad_q;
  end

  assign ue_first         = first_one(COUNT_ONES_N'({feature_ue_flags, update_ue_flags}));
  assign ce_first         = first_one(COUNT_ONES_N'(update_ce_flags));
  assign ce_feature_first = first_one(COUNT_ONES_N'(feat_use_ce));

  always_comb begin
    ue_pick = PICK_NONE;
    if (use_i && ue_first.found) begin
      if (ue_first.index >= FIRST_ONE_W'(2 * STATE_WORDS)) begin
        ue_pick = PICK_FEAT;
      end else begin
        ue_pick = ue_first.index[0] ? PICK_COEF : PICK_CTRL;
      end
    end
    ce_pick = PICK_NONE;
    if (use_i && ce_first.found) begin
      ce_pick = ce_first.index[0] ? PICK_COEF : PICK_CTRL;
    end
    ce_feature_found = use_i && ce_feature_first.found;
  end

  assign ue_word    = ue_first.index[1+:FIELD_W];
  assign ce_word    = ce_first.index[1+:FIELD_W];
  assign ue_feature = FEATURE_W'(ue_first.index - FIRST_ONE_W'(2 * STATE_WORDS));
  assign ce_feature = ce_feature_first.index[FEATURE_W-1:0];

  // ===========================================================================
  // Pending write-back
  // ===========================================================================

  // Correcting and writing in the cycle of the use is too long a path, so the
  // corrected words are written in the next cycle. Update words are held
  // corrected and written with the rest of their row as it was read, and
  // feature words are decoded again then. Nothing else writes the tables in
  // either cycle, so the words still hold the data that was read.
  logic                 wb_feature_found_q;
  logic [FEATURE_W-1:0] wb_feature_q;
  logic                 use_ce;

  assign use_ce = use_i && |{ctrl_use_ce, coef_use_ce, feat_use_ce};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_pending_q       <= 1'b0;
      wb_type_q          <= '0;
      wb_pick_q          <= PICK_NONE;
      wb_word_q          <= '0;
      wb_feature_found_q <= 1'b0;
      wb_feature_q       <= '0;
      wb_ctrl_ce_q       <= '0;
      wb_coef_ce_q       <= '0;
    end else begin
      wb_pending_q <= use_ce;
      if (use_ce) begin
        wb_type_q          <= row_type;
        wb_pick_q          <= ce_pick;
        wb_word_q          <= ce_word;
        wb_feature_found_q <= ce_feature_found;
        wb_feature_q       <= ce_feature;
        wb_ctrl_ce_q       <= ctrl_use_ce;
        wb_coef_ce_q       <= coef_use_ce;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (use_ce) begin
      wb_ctrl_code_q <= ctrl_use_code;
      wb_coef_code_q <= coef_use_code;
    end
  end

  // ===========================================================================
  // Feature port
  // ===========================================================================

  // A host access waits while a message reads the tables and while the port
  // writes back that message's corrected words
  logic                          host_feature;
  logic                          feat_scrub_req;
  logic          [FEATURE_W-1:0] feat_scrub_addr;
  logic                          feat_scrub_wrap;
  logic                          feat_idle;
  logic          [FEATURE_W-1:0] feat_port_addr;
  feature_ctrl_t                 feat_port_data;
  logic                          feat_port_ce;
  logic                          feat_port_ue;

  assign host_feature = host_request && !host_update && !use_i && !wb_pending_q && !check;
  assign feat_idle    = init_done_o && !use_i && !wb_pending_q && !check && !host_request;

  sgb_scrub_walker #(
    .DEPTH(FEATURES)
  ) u_feature_scrub (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .cfg_i (scrub_cfg_i),
    .idle_i(feat_idle),
    .req_o (feat_scrub_req),
    .addr_o(feat_scrub_addr),
    .wrap_o(feat_scrub_wrap)
  );

  // Registered, so that the port arbitration does not reach the error manager
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_wrap_o <= '0;
    end else begin
      scrub_wrap_o <= (ARRAYS'(upd_scrub_wrap) << ARR_UPDATE)
                      | (ARRAYS'(feat_scrub_wrap) << ARR_FEATURE);
    end
  end

  always_comb begin
    if (wb_pending_q) begin
      feat_port_addr = wb_feature_q;
    end else if (host_request) begin
      feat_port_addr = reg_req_i.addr[FEATURE_W+1:2];
    end else begin
      feat_port_addr = feat_scrub_addr;
    end
  end

  sgb_secded_dec #(
    .DATA_W(FEATURE_CTRL_W)
  ) u_feat_port_dec (
    .code_i(feat_q[feat_port_addr]),
    .data_o(feat_port_data),
    .ce_o  (feat_port_ce),
    .ue_o  (feat_port_ue)
  );

  // ===========================================================================
  // Port checks
  // ===========================================================================

  // Words read through a port without a use: a host read or the scrub. The
  // update RAM checks its word in the cycle after the read.
  logic ctrl_read;
  logic coef_read;
  logic feat_read;
  logic update_fixed;
  logic feat_checked;
  logic feat_fix;
  logic ctrl_ue_new;
  logic coef_ue_new;
  logic feat_ue_new;

  assign ctrl_read    = check && !check_write && !check_coef;
  assign coef_read    = check && !check_write && check_coef;
  assign feat_read    = host_feature ? !reg_req_i.write : feat_scrub_req;

  assign update_fixed = (ctrl_read && ctrl_port_ce) || (coef_read && coef_port_ce);

  // The feature words picked at the use being written back, or the port read
  assign feat_checked = wb_pending_q ? wb_feature_found_q : feat_read;
  assign feat_fix     = feat_checked && feat_port_ce;

  assign ctrl_ue_new  = ctrl_read && ctrl_port_ue && !ctrl_bad_q[check_entry];
  assign coef_ue_new  = coef_read && coef_port_ue && !coef_bad_q[check_entry];
  assign feat_ue_new  = feat_read && feat_port_ue && !feat_bad_q[feat_port_addr];

  // ===========================================================================
  // ECC events
  // ===========================================================================

  // A use reads every word of its type's update program and every feature
  // word. Words already marked bad are counted again at each read.
  logic        [ECC_COUNT_W-1:0] update_ce_count;
  logic        [ECC_COUNT_W-1:0] update_ue_count;
  logic        [ECC_COUNT_W-1:0] feature_ce_count;
  logic        [ECC_COUNT_W-1:0] feature_ue_count;
  ecc_counts_t                   ecc_count_q;

  always_comb begin
    if (use_i) begin
      update_ce_count  = count_ones(COUNT_ONES_N'({ctrl_use_ce, coef_use_ce}));
      update_ue_count  = count_ones(COUNT_ONES_N'({ctrl_use_ue, coef_use_ue}));
      feature_ce_count = count_ones(COUNT_ONES_N'(feat_use_ce));
      feature_ue_count = count_ones(COUNT_ONES_N'(feat_use_ue));
    end else begin
      update_ce_count  = ECC_COUNT_W'(ctrl_read && ctrl_port_ce)
                       + ECC_COUNT_W'(coef_read && coef_port_ce);
      update_ue_count  = ECC_COUNT_W'(ctrl_read && ctrl_port_ue)
                       + ECC_COUNT_W'(coef_read && coef_port_ue);
      feature_ce_count = ECC_COUNT_W'(feat_read && feat_port_ce);
      feature_ue_count = ECC_COUNT_W'(feat_read && feat_port_ue);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_count_q <= '0;
    end else begin
      ecc_count_q                          <= '0;
      ecc_count_q[ARR_UPDATE].corrected    <= update_ce_count;
      ecc_count_q[ARR_UPDATE].uncorrected  <= update_ue_count;
      ecc_count_q[ARR_FEATURE].corrected   <= feature_ce_count;
      ecc_count_q[ARR_FEATURE].uncorrected <= feature_ue_count;
    end
  end

  assign ecc_count_o = ecc_count_q;

  // ===========================================================================
  // Feature port writes
  // ===========================================================================

  feature_ctrl_t feat_port_wdata;
  feat_code_t    feat_port_code;
  feat_code_t    feat_port_fix;
  logic          ctrl_host_write;
  logic          coef_host_write;
  logic          feat_host_write;
  logic          feat_write;
  logic          feat_inject_done;

  assign ctrl_host_write = check && check_write && !check_coef;
  assign coef_host_write = check && check_write && check_coef;
  assign feat_host_write = host_feature && reg_req_i.write;
  assign feat_write      = feat_host_write || feat_fix;

  always_comb begin
    feat_port_wdata = feat_port_data;
    if (!wb_pending_q && host_request && reg_req_i.write) begin
      feat_port_wdata = reg_req_i.wdata[FEATURE_CTRL_W-1:0];
    end
  end

  sgb_secded_enc #(
    .DATA_W(FEATURE_CTRL_W)
  ) u_feat_port_enc (
    .data_i(feat_port_wdata),
    .code_o(feat_port_code)
  );

  sgb_ecc_inject #(
    .CODE_W(FEAT_CODE_W),
    .ARRAY (ARR_FEATURE)
  ) u_feat_inject (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .inject_i(ecc_inject_i),
    .write_i (feat_write),
    .code_i  (feat_port_code),
    .code_o  (feat_port_fix),
    .done_o  (feat_inject_done)
  );

  assign inject_done_o = update_inject_done || feat_inject_done;

  // ===========================================================================
  // Fault report
  // ===========================================================================

  // A word corrected at use enters its fault in the use's cycle, so its
  // write-back enters none.
  fault_t fault_d;
  fault_t fault_q;

  assign fault_o = fault_q;

  always_comb begin
    fault_d        = '0;
    fault_d.pkt_id = use_i ? use_pkt_id_i : '0;
    if (ue_pick != PICK_NONE) begin
      fault_d.valid = 1'b1;
      fault_d.code = FAULT_TABLE_CORRUPT;
      fault_d.array = (ue_pick == PICK_FEAT) ? FAULT_ARRAY_W'(ARR_FEATURE)
          : FAULT_ARRAY_W'(ARR_UPDATE);
      fault_d.index = (ue_pick == PICK_FEAT) ? FAULT_INDEX_W'(ue_feature)
          : FAULT_INDEX_W'({row_type, ue_word});
    end else if (ce_pick != PICK_NONE) begin
      fault_d.valid = 1'b1;
      fault_d.code  = FAULT_ECC_CORRECTED;
      fault_d.array = FAULT_ARRAY_W'(ARR_UPDATE);
      fault_d.index = FAULT_INDEX_W'({row_type, ce_word});
    end else if (ce_feature_found) begin
      fault_d.valid = 1'b1;
      fault_d.code  = FAULT_ECC_CORRECTED;
      fault_d.array = FAULT_ARRAY_W'(ARR_FEATURE);
      fault_d.index = FAULT_INDEX_W'(ce_feature);
    end else if (ctrl_ue_new || coef_ue_new) begin
      fault_d.valid = 1'b1;
      fault_d.code  = FAULT_TABLE_CORRUPT;
      fault_d.array = FAULT_ARRAY_W'(ARR_UPDATE);
      fault_d.index = FAULT_INDEX_W'(check_entry);
    end else if (feat_ue_new) begin
      fault_d.valid = 1'b1;
      fault_d.code  = FAULT_TABLE_CORRUPT;
      fault_d.array = FAULT_ARRAY_W'(ARR_FEATURE);
      fault_d.index = FAULT_INDEX_W'(feat_port_addr);
    end else if (update_fixed) begin
      fault_d.valid = 1'b1;
      fault_d.code  = FAULT_ECC_CORRECTED;
      fault_d.array = FAULT_ARRAY_W'(ARR_UPDATE);
      fault_d.index = FAULT_INDEX_W'(check_entry);
    end else if (feat_fix && !wb_pending_q) begin
      fault_d.valid = 1'b1;
      fault_d.code  = FAULT_ECC_CORRECTED;
      fault_d.array = FAULT_ARRAY_W'(ARR_FEATURE);
      fault_d.index = FAULT_INDEX_W'(feat_port_addr);
    end
  end

  // ===========================================================================
  // Feature words, marks and host response
  // ===========================================================================

  // Host writes and the scrub wait for a pending write-back, so no other write
  // can fall between a use and its write-back.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      feat_q     <= '0;
      ctrl_bad_q <= '0;
      coef_bad_q <= '0;
      feat_bad_q <= '0;
      fault_q    <= '0;
      rsp_q      <= '0;
    end else begin
      fault_q <= fault_d;
      rsp_q   <= '0;

      // Uncorrectable words at use
      if (use_i) begin
        for (int unsigned w = 0; w < STATE_WORDS; w++) begin
          if (ctrl_use_ue[w]) begin
            ctrl_bad_q[use_entry[w]] <= 1'b1;
          end
          if (coef_use_ue[w]) begin
            coef_bad_q[use_entry[w]] <= 1'b1;
          end
        end
        for (int unsigned j = 0; j < FEATURES; j++) begin
          if (feat_use_ue[j]) begin
            feat_bad_q[j] <= 1'b1;
          end
        end
      end

      // Uncorrectable words found by a host read or the scrub
      if (ctrl_ue_new) begin
        ctrl_bad_q[check_entry] <= 1'b1;
      end
      if (coef_ue_new) begin
        coef_bad_q[check_entry] <= 1'b1;
      end
      if (feat_ue_new) begin
        feat_bad_q[feat_port_addr] <= 1'b1;
      end

      // Corrected feature words of the previous use. The lowest is written
      // again below through the port, which applies an armed flip.
      if (wb_pending_q) begin
        for (int unsigned j = 0; j < FEATURES; j++) begin
          if (feat_use_ce[j]) begin
            feat_q[j] <= feat_use_code[j];
          end
        end
      end

      // Host writes and port write-backs
      if (feat_write) begin
        feat_q[feat_port_addr] <= feat_port_fix;
      end
      if (ctrl_host_write) begin
        ctrl_bad_q[check_entry] <= 1'b0;
      end
      if (coef_host_write) begin
        coef_bad_q[check_entry] <= 1'b0;
      end
      if (feat_host_write) begin
        feat_bad_q[feat_port_addr] <= 1'b0;
      end

      if (host_feature) begin
        rsp_q.ready <= 1'b1;
        if (!reg_req_i.write) begin
          rsp_q.rdata <= 32'(feat_port_data);
        end
      end
      if (check && check_host) begin
        rsp_q.ready <= 1'b1;
        if (!check_write) begin
          if (check_coef) begin
            rsp_q.rdata <= coef_port_data;
          end else begin
            rsp_q.rdata <= {24'd0, ctrl_port_data.src, 1'b0, ctrl_port_data.op};
          end
        end
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SGB_ASSERT(feature_scrub_when_free,
              feat_scrub_req |-> !use_i && !wb_pending_q && !check && !host_feature)
  `SGB_ASSERT(no_use_at_write_back, wb_pending_q |-> !use_i)
  `SGB_ASSERT(no_use_at_check, check |-> !use_i)
  `SGB_ASSERT(write_back_feature, wb_pending_q && wb_feature_found_q |-> feat_fix)
  `SGB_ASSERT(ready_is_one_cycle, rsp_q.ready |=> !rsp_q.ready)
  `SGB_ASSERT(request_window,
              reg_req_i.valid |-> host_update || (reg_req_i.addr[15:8] == REG_BASE_FEATURE[15:8]))
  `SGB_ASSERT(no_host_during_use, !(use_i && host_feature))
  `SGB_ASSERT(one_host_write, $onehot0({ctrl_host_write, coef_host_write, feat_host_write}))
  `SGB_ASSERT(one_port_event, !(check && (feat_read || host_feature)))
  `SGB_ASSERT_KNOWN(use_known, use_i)
  `SGB_ASSERT_KNOWN(request_known, reg_req_i.valid)

`ifndef SYNTHESIS
  // The scrub waits for a host write and then reads the new word, so a host
  // write never meets a scrub write-back
  logic host_replaces_error;

  assign host_replaces_error = feat_host_write && feat_port_ce
                               && (feat_port_addr == feat_scrub_addr);

  `SGB_COVER(feature_write_before_scrub, feat_scrub_req && $past(host_replaces_error))
`endif

endmodule
