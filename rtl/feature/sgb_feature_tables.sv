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

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned CTRL_CODE_W = UPDATE_CTRL_W + secded_check_w(UPDATE_CTRL_W);
  localparam int unsigned COEF_CODE_W = UPDATE_COEF_W + secded_check_w(UPDATE_COEF_W);
  localparam int unsigned FEAT_CODE_W = FEATURE_CTRL_W + secded_check_w(FEATURE_CTRL_W);
  localparam int unsigned ENTRY_IDX_W = $clog2(UPDATE_ENTRIES);
  localparam int unsigned UPD_ADDR_W = $clog2(UPDATE_WORDS);
  localparam int unsigned WORD_IDX_W = $clog2(STATE_WORDS);

  // The RAM wrapper keeps arrays shallower than its smallest macro in flops, so
  // the update RAM is declared with 32 rows and rows TYPES and up are never used.
  localparam int unsigned UPDATE_RAM_ROWS = 32;
  localparam int unsigned UPDATE_RAM_ADDR_W = $clog2(UPDATE_RAM_ROWS);

  typedef logic [CTRL_CODE_W-1:0] ctrl_code_t;
  typedef logic [COEF_CODE_W-1:0] coef_code_t;
  typedef logic [FEAT_CODE_W-1:0] feat_code_t;

  // One row per type, its 16 entries side by side, each word its own codeword
  typedef struct packed {
    coef_code_t coef;
    ctrl_code_t ctrl;
  } entry_code_t;

  typedef entry_code_t [STATE_WORDS-1:0] update_row_t;

  localparam int unsigned UPDATE_ROW_W = $bits(update_row_t);

  // ===========================================================================
  // Storage
  // ===========================================================================

  // The feature program (64 words of 20 bits) stays in flops. The all-zero
  // codeword is valid, so reset leaves every feature word initialized.
  feat_code_t  [         FEATURES-1:0] feat_q;
  logic        [   UPDATE_ENTRIES-1:0] ctrl_bad_q;
  logic        [   UPDATE_ENTRIES-1:0] coef_bad_q;
  logic        [         FEATURES-1:0] feat_bad_q;

  logic                                ram_req;
  logic                                ram_we;
  logic        [UPDATE_RAM_ADDR_W-1:0] ram_addr;
  update_row_t                         ram_wdata;
  update_row_t                         ram_rdata;

  sgb_ram_1rw #(
    .WIDTH(UPDATE_ROW_W),
    .DEPTH(UPDATE_RAM_ROWS)
  ) u_update_ram (
    .clk_i  (clk_i),
    .req_i  (ram_req),
    .we_i   (ram_we),
    .addr_i (ram_addr),
    .wdata_i(ram_wdata),
    .rdata_o(ram_rdata)
  );

  assign bad_o = |{ctrl_bad_q, coef_bad_q, feat_bad_q};

  // ===========================================================================
  // Initialization
  // ===========================================================================

  logic              init_done_q;
  logic [TYPE_W-1:0] init_row_q;
  logic              init_write;

  assign init_write  = !init_done_q;
  assign init_done_o = init_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
      init_row_q  <= '0;
    end else if (init_write) begin
      init_row_q <= init_row_q + 1'b1;
      if (init_row_q == TYPE_W'(TYPES - 1)) begin
        init_done_q <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Port schedule
  // ===========================================================================

  // The row of the response waiting at the feature unit is read ahead of its
  // item and held until the item is taken. A host access or scrub of the
  // update RAM reads a row and writes it back in the next cycle, and runs only
  // while no row is held, so a held row always matches the RAM. After a take
  // it goes ahead of the next row read, which the item spacing hides.
  logic                       wb_pending_q;
  logic                       rmw_check_q;
  logic                       row_loaded_q;
  logic                       row_capture_q;
  logic     [     TYPE_W-1:0] row_type_q;
  logic                       after_take_q;
  logic                       port_free;
  logic                       rmw_first;
  logic                       rmw_start;
  logic                       row_read;

  reg_rsp_t                   rsp_q;
  logic                       host_request;
  logic                       host_update;
  logic                       host_update_start;
  logic                       upd_scrub_req;
  logic     [ UPD_ADDR_W-1:0] upd_scrub_addr;
  logic                       upd_scrub_wrap;
  logic     [ENTRY_IDX_W-1:0] rmw_entry;
  logic                       rmw_coef;

  assign reg_rsp_o = rsp_q;
  assign host_request = reg_req_i.valid && !rsp_q.ready;
  assign host_update = reg_req_i.addr[15:11] == REG_BASE_UPDATE[15:11];

  assign port_free = init_done_q && !row_loaded_q && !wb_pending_q && !rmw_check_q;
  assign rmw_first = after_take_q || !row_request_i;
  assign host_update_start = host_request && host_update && port_free && rmw_first;
  assign rmw_start = host_update_start || upd_scrub_req;
  assign row_read = row_request_i && port_free && !rmw_start;

  assign rmw_entry = host_update_start ? reg_req_i.addr[UPD_ADDR_W+1:3]
                                       : upd_scrub_addr[UPD_ADDR_W-1:1];
  assign rmw_coef = host_update_start ? reg_req_i.addr[2] : upd_scrub_addr[0];

  sgb_scrub_walker #(
    .DEPTH(UPDATE_WORDS)
  ) u_update_scrub (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .cfg_i (scrub_cfg_i),
    .idle_i(port_free && rmw_first && !(host_request && host_update)),
    .req_o (upd_scrub_req),
    .addr_o(upd_scrub_addr),
    .wrap_o(upd_scrub_wrap)
  );

  // ===========================================================================
  // Row of the next message
  // ===========================================================================

  update_row_t row_q;
  update_row_t use_row;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_loaded_q  <= 1'b0;
      row_capture_q <= 1'b0;
      row_type_q    <= '0;
      after_take_q  <= 1'b0;
    end else begin
      row_capture_q <= row_read;
      if (row_read) begin
        row_loaded_q <= 1'b1;
        row_type_q   <= row_type_i;
      end else if (take_i) begin
        row_loaded_q <= 1'b0;
      end
      if (take_i) begin
        after_take_q <= 1'b1;
      end else if (row_read || rmw_start) begin
        after_take_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (row_capture_q) begin
      row_q <= ram_rdata;
    end
  end

  // The row can be used straight from the RAM in the cycle after its read
  assign use_row     = row_capture_q ? ram_rdata : row_q;
  assign row_ready_o = row_loaded_q;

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
    assign use_entry[w] = {row_type_q, WORD_IDX_W'(w)};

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
  logic                          wb_update;
  logic        [     TYPE_W-1:0] wb_type_q;
  pick_e                         wb_pick_q;
  logic        [    FIELD_W-1:0] wb_word_q;
  logic                          wb_feature_found_q;
  logic        [  FEATURE_W-1:0] wb_feature_q;
  logic        [STATE_WORDS-1:0] wb_ctrl_ce_q;
  logic        [STATE_WORDS-1:0] wb_coef_ce_q;
  ctrl_code_t  [STATE_WORDS-1:0] wb_ctrl_code_q;
  coef_code_t  [STATE_WORDS-1:0] wb_coef_code_q;
  update_row_t                   wb_row;
  logic                          use_ce;

  assign use_ce    = use_i && |{ctrl_use_ce, coef_use_ce, feat_use_ce};
  assign wb_update = wb_pending_q && (wb_pick_q != PICK_NONE);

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
        wb_type_q          <= row_type_q;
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

  // The row register still holds the used row, because no row is read before
  // the write-back
  always_comb begin
    for (int unsigned w = 0; w < STATE_WORDS; w++) begin
      wb_row[w].ctrl = wb_ctrl_ce_q[w] ? wb_ctrl_code_q[w] : row_q[w].ctrl;
      wb_row[w].coef = wb_coef_ce_q[w] ? wb_coef_code_q[w] : row_q[w].coef;
    end
  end

  // ===========================================================================
  // Update RAM read-modify-write
  // ===========================================================================

  logic                   rmw_host_q;
  logic                   rmw_write_q;
  logic                   rmw_coef_q;
  logic [ENTRY_IDX_W-1:0] rmw_entry_q;
  logic [ REG_DATA_W-1:0] rmw_wdata_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rmw_check_q <= 1'b0;
      rmw_host_q  <= 1'b0;
      rmw_write_q <= 1'b0;
      rmw_coef_q  <= 1'b0;
      rmw_entry_q <= '0;
    end else begin
      rmw_check_q <= rmw_start;
      if (rmw_start) begin
        rmw_host_q  <= host_update_start;
        rmw_write_q <= host_update_start && reg_req_i.write;
        rmw_coef_q  <= rmw_coef;
        rmw_entry_q <= rmw_entry;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rmw_start) begin
      rmw_wdata_q <= reg_req_i.wdata;
    end
  end

  entry_code_t  rmw_code;
  update_ctrl_t ctrl_port_data;
  update_coef_t coef_port_data;
  logic         ctrl_port_ce;
  logic         ctrl_port_ue;
  logic         coef_port_ce;
  logic         coef_port_ue;

  assign rmw_code = ram_rdata[rmw_entry_q[WORD_IDX_W-1:0]];

  sgb_secded_dec #(
    .DATA_W(UPDATE_CTRL_W)
  ) u_ctrl_port_dec (
    .code_i(rmw_code.ctrl),
    .data_o(ctrl_port_data),
    .ce_o  (ctrl_port_ce),
    .ue_o  (ctrl_port_ue)
  );

  sgb_secded_dec #(
    .DATA_W(UPDATE_COEF_W)
  ) u_coef_port_dec (
    .code_i(rmw_code.coef),
    .data_o(coef_port_data),
    .ce_o  (coef_port_ce),
    .ue_o  (coef_port_ue)
  );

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
  feat_code_t                    feat_port_fix;

  assign host_feature = host_request && !host_update && !use_i && !wb_pending_q && !rmw_check_q;
  assign feat_idle    = init_done_q && !use_i && !wb_pending_q && !rmw_check_q && !host_request
                     && !upd_scrub_req;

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

  always_comb begin
    scrub_wrap_o                  = '0;
    scrub_wrap_o[4'(ARR_UPDATE)]  = upd_scrub_wrap;
    scrub_wrap_o[4'(ARR_FEATURE)] = feat_scrub_wrap;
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

  logic ctrl_checked;
  logic coef_checked;
  logic feat_checked;
  logic ctrl_fix;
  logic coef_fix;
  logic feat_fix;
  logic ctrl_ue_new;
  logic coef_ue_new;
  logic feat_ue_new;

  logic ctrl_read;
  logic coef_read;
  logic feat_read;

  // Words read through a port without a use: a host read or the scrub
  assign ctrl_read    = rmw_check_q && !rmw_write_q && !rmw_coef_q;
  assign coef_read    = rmw_check_q && !rmw_write_q && rmw_coef_q;
  assign feat_read    = host_feature ? !reg_req_i.write : feat_scrub_req;

  // The feature words picked at the use being written back, or the port read
  assign ctrl_checked = ctrl_read;
  assign coef_checked = coef_read;
  assign feat_checked = wb_pending_q ? wb_feature_found_q : feat_read;

  assign ctrl_fix     = ctrl_checked && ctrl_port_ce;
  assign coef_fix     = coef_checked && coef_port_ce;
  assign feat_fix     = feat_checked && feat_port_ce;

  assign ctrl_ue_new  = ctrl_read && ctrl_port_ue && !ctrl_bad_q[rmw_entry_q];
  assign coef_ue_new  = coef_read && coef_port_ue && !coef_bad_q[rmw_entry_q];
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
    update_ce_count  = '0;
    update_ue_count  = '0;
    feature_ce_count = '0;
    feature_ue_count = '0;
    if (use_i) begin
      update_ce_count  = count_ones(COUNT_ONES_N'({ctrl_use_ce, coef_use_ce}));
      update_ue_count  = count_ones(COUNT_ONES_N'({ctrl_use_ue, coef_use_ue}));
      feature_ce_count = count_ones(COUNT_ONES_N'(feat_use_ce));
      feature_ue_count = count_ones(COUNT_ONES_N'(feat_use_ue));
    end else begin
      update_ce_count  = ECC_COUNT_W'(ctrl_read && ctrl_port_ce) + ECC_COUNT_W'(coef_read && coef_port_ce);
      update_ue_count  = ECC_COUNT_W'(ctrl_read && ctrl_port_ue) + ECC_COUNT_W'(coef_read && coef_port_ue);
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
  // Port writes
  // ===========================================================================

  update_ctrl_t  ctrl_port_wdata;
  update_coef_t  coef_port_wdata;
  feature_ctrl_t feat_port_wdata;
  ctrl_code_t    ctrl_port_code;
  coef_code_t    coef_port_code;
  feat_code_t    feat_port_code;
  logic          ctrl_host_write;
  logic          coef_host_write;
  logic          feat_host_write;
  logic          ctrl_write;
  logic          coef_write;
  logic          feat_write;

  assign ctrl_host_write = rmw_check_q && rmw_write_q && !rmw_coef_q;
  assign coef_host_write = rmw_check_q && rmw_write_q && rmw_coef_q;
  assign feat_host_write = host_feature && reg_req_i.write;

  assign ctrl_write      = ctrl_host_write || ctrl_fix;
  assign coef_write      = coef_host_write || coef_fix;
  assign feat_write      = feat_host_write || feat_fix;

  always_comb begin
    ctrl_port_wdata = ctrl_port_data;
    coef_port_wdata = coef_port_data;
    feat_port_wdata = feat_port_data;
    if (rmw_write_q) begin
      ctrl_port_wdata.src = rmw_wdata_q[7:4];
      ctrl_port_wdata.op  = rmw_wdata_q[2:0];
      coef_port_wdata     = rmw_wdata_q;
    end
    if (!wb_pending_q && host_request && reg_req_i.write) begin
      feat_port_wdata = reg_req_i.wdata[FEATURE_CTRL_W-1:0];
    end
  end

  sgb_secded_enc #(
    .DATA_W(UPDATE_CTRL_W)
  ) u_ctrl_port_enc (
    .data_i(ctrl_port_wdata),
    .code_o(ctrl_port_code)
  );

  sgb_secded_enc #(
    .DATA_W(UPDATE_COEF_W)
  ) u_coef_port_enc (
    .data_i(coef_port_wdata),
    .code_o(coef_port_code)
  );

  sgb_secded_enc #(
    .DATA_W(FEATURE_CTRL_W)
  ) u_feat_port_enc (
    .data_i(feat_port_wdata),
    .code_o(feat_port_code)
  );

  // One codeword of every update row write passes the injection: the word
  // written by the host or fixed by the scrub, the lowest corrected word of a
  // write-back, or the first control word of an initialization row.
  logic                        ctrl_insert;
  logic                        coef_insert;
  logic       [WORD_IDX_W-1:0] insert_word;
  ctrl_code_t                  ctrl_insert_code;
  coef_code_t                  coef_insert_code;
  ctrl_code_t                  ctrl_inject_code;
  coef_code_t                  coef_inject_code;

  assign ctrl_insert = init_write || (wb_update && (wb_pick_q == PICK_CTRL)) || ctrl_write;
  assign coef_insert = (wb_update && (wb_pick_q == PICK_COEF)) || coef_write;

  always_comb begin
    if (init_write) begin
      insert_word      = '0;
      ctrl_insert_code = '0;
      coef_insert_code = '0;
    end else if (wb_pending_q) begin
      insert_word      = wb_word_q;
      ctrl_insert_code = wb_ctrl_code_q[wb_word_q];
      coef_insert_code = wb_coef_code_q[wb_word_q];
    end else begin
      insert_word      = rmw_entry_q[WORD_IDX_W-1:0];
      ctrl_insert_code = ctrl_port_code;
      coef_insert_code = coef_port_code;
    end
  end

  // Error injection applies to host writes and write-backs alike. The two
  // update formats share one arming, so the first flip masks the other.
  logic        ctrl_inject_done;
  logic        coef_inject_done;
  logic        feat_inject_done;
  logic        update_inject_used_q;
  ecc_inject_t update_inject;

  always_comb begin
    update_inject = ecc_inject_i;
    update_inject.arm = ecc_inject_i.arm && !update_inject_used_q && !ctrl_inject_done
                     && !coef_inject_done;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      update_inject_used_q <= 1'b0;
    end else if (!ecc_inject_i.arm) begin
      update_inject_used_q <= 1'b0;
    end else if (ctrl_inject_done || coef_inject_done) begin
      update_inject_used_q <= 1'b1;
    end
  end

  sgb_ecc_inject #(
    .CODE_W(CTRL_CODE_W),
    .ARRAY (ARR_UPDATE)
  ) u_ctrl_inject (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .inject_i(update_inject),
    .write_i (ctrl_insert),
    .code_i  (ctrl_insert_code),
    .code_o  (ctrl_inject_code),
    .done_o  (ctrl_inject_done)
  );

  sgb_ecc_inject #(
    .CODE_W(COEF_CODE_W),
    .ARRAY (ARR_UPDATE)
  ) u_coef_inject (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .inject_i(update_inject),
    .write_i (coef_insert),
    .code_i  (coef_insert_code),
    .code_o  (coef_inject_code),
    .done_o  (coef_inject_done)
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

  assign inject_done_o = ctrl_inject_done || coef_inject_done || feat_inject_done;

  // ===========================================================================
  // Update RAM port
  // ===========================================================================

  update_row_t row_base;

  always_comb begin
    ram_req  = 1'b0;
    ram_we   = 1'b0;
    ram_addr = '0;
    row_base = ram_rdata;
    if (init_write) begin
      ram_req  = 1'b1;
      ram_we   = 1'b1;
      ram_addr = UPDATE_RAM_ADDR_W'(init_row_q);
      row_base = '0;
    end else if (wb_update) begin
      ram_req  = 1'b1;
      ram_we   = 1'b1;
      ram_addr = UPDATE_RAM_ADDR_W'(wb_type_q);
      row_base = wb_row;
    end else if (rmw_check_q) begin
      ram_req  = ctrl_write || coef_write;
      ram_we   = 1'b1;
      ram_addr = UPDATE_RAM_ADDR_W'(rmw_entry_q[ENTRY_IDX_W-1:WORD_IDX_W]);
    end else if (rmw_start) begin
      ram_req  = 1'b1;
      ram_addr = UPDATE_RAM_ADDR_W'(rmw_entry[ENTRY_IDX_W-1:WORD_IDX_W]);
    end else if (row_read) begin
      ram_req  = 1'b1;
      ram_addr = UPDATE_RAM_ADDR_W'(row_type_i);
    end
  end

  always_comb begin
    ram_wdata = row_base;
    if (ctrl_insert) begin
      ram_wdata[insert_word].ctrl = ctrl_inject_code;
    end
    if (coef_insert) begin
      ram_wdata[insert_word].coef = coef_inject_code;
    end
  end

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
      fault_d.code  = FAULT_TABLE_CORRUPT;
      fault_d.array = (ue_pick == PICK_FEAT) ? 8'(ARR_FEATURE) : 8'(ARR_UPDATE);
      fault_d.index = (ue_pick == PICK_FEAT) ? 16'(ue_feature) : 16'({row_type_q, ue_word});
    end else if (ce_pick != PICK_NONE) begin
      fault_d.valid = 1'b1;
      fault_d.code  = FAULT_ECC_CORRECTED;
      fault_d.array = 8'(ARR_UPDATE);
      fault_d.index = 16'({row_type_q, ce_word});
    end else if (ce_feature_found) begin
      fault_d.valid = 1'b1;
      fault_d.code  = FAULT_ECC_CORRECTED;
      fault_d.array = 8'(ARR_FEATURE);
      fault_d.index = 16'(ce_feature);
    end else if (ctrl_ue_new || coef_ue_new) begin
      fault_d.valid = 1'b1;
      fault_d.code  = FAULT_TABLE_CORRUPT;
      fault_d.array = 8'(ARR_UPDATE);
      fault_d.index = 16'(rmw_entry_q);
    end else if (feat_ue_new) begin
      fault_d.valid = 1'b1;
      fault_d.code  = FAULT_TABLE_CORRUPT;
      fault_d.array = 8'(ARR_FEATURE);
      fault_d.index = 16'(feat_port_addr);
    end else if (ctrl_fix || coef_fix) begin
      fault_d.valid = 1'b1;
      fault_d.code  = FAULT_ECC_CORRECTED;
      fault_d.array = 8'(ARR_UPDATE);
      fault_d.index = 16'(rmw_entry_q);
    end else if (feat_fix && !wb_pending_q) begin
      fault_d.valid = 1'b1;
      fault_d.code  = FAULT_ECC_CORRECTED;
      fault_d.array = 8'(ARR_FEATURE);
      fault_d.index = 16'(feat_port_addr);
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
        ctrl_bad_q[rmw_entry_q] <= 1'b1;
      end
      if (coef_ue_new) begin
        coef_bad_q[rmw_entry_q] <= 1'b1;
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
        ctrl_bad_q[rmw_entry_q] <= 1'b0;
      end
      if (coef_host_write) begin
        coef_bad_q[rmw_entry_q] <= 1'b0;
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
      if (rmw_check_q && rmw_host_q) begin
        rsp_q.ready <= 1'b1;
        if (!rmw_write_q) begin
          if (rmw_coef_q) begin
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

  `SGB_ASSERT(one_port_user, $onehot0({init_write, wb_update, rmw_check_q, rmw_start, row_read}))
  `SGB_ASSERT(take_needs_row, take_i |-> row_loaded_q && (row_type_q == row_type_i))
  `SGB_ASSERT(no_write_under_row, ram_req && ram_we |-> !row_loaded_q)
  `SGB_ASSERT(row_read_when_free, row_read |-> !row_loaded_q && !take_i)
  `SGB_ASSERT(update_scrub_when_free, upd_scrub_req |-> port_free && !use_i)
  `SGB_ASSERT(feature_scrub_when_free,
              feat_scrub_req |-> !use_i && !wb_pending_q && !rmw_check_q && !host_feature)
  `SGB_ASSERT(no_use_at_write_back, wb_pending_q |-> !use_i)
  `SGB_ASSERT(no_use_at_check, rmw_check_q |-> !use_i)
  `SGB_ASSERT(write_back_feature, wb_pending_q && wb_feature_found_q |-> feat_fix)
  `SGB_ASSERT(one_scrub_at_a_time, !(upd_scrub_req && feat_scrub_req))
  `SGB_ASSERT(ready_is_one_cycle, rsp_q.ready |=> !rsp_q.ready)
  `SGB_ASSERT(request_window,
              reg_req_i.valid |-> host_update || (reg_req_i.addr[15:8] == REG_BASE_FEATURE[15:8]))
  `SGB_ASSERT(no_host_during_use, !(use_i && host_feature))
  `SGB_ASSERT(one_update_port_write, $onehot0({ctrl_write, coef_write}))
  `SGB_ASSERT(one_host_write, $onehot0({ctrl_host_write, coef_host_write, feat_host_write}))
  `SGB_ASSERT(one_update_insert, !(ctrl_insert && coef_insert))
  `SGB_ASSERT_KNOWN(use_known, use_i)
  `SGB_ASSERT_KNOWN(take_known, take_i)
  `SGB_ASSERT_KNOWN(request_known, reg_req_i.valid)
  `SGB_ASSERT_KNOWN(row_request_known, row_request_i)

endmodule
