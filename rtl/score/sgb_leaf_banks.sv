// =============================================================================
// sgb_leaf_banks.sv : leaf pair banks, fetch, host port and scrub
// =============================================================================

module sgb_leaf_banks
  import sgb_pkg::*;
#(
  parameter int unsigned LANES = 16
) (
  input logic clk_i,
  input logic rst_ni,

  // Evaluation reads
  input  leaf_slot_t                             leaf_slot_i,
  input  logic       [LANES-1:0][LEAF_IDX_W-1:0] leaf_idx_i,
  output leaf_slot_t                             fetch_slot_o,
  output logic       [LANES-1:0][      FP_W-1:0] fetch_leaf_o,

  // Host and CRC walk
  input  leaf_bank_req_t leaf_req_i,
  output logic           leaf_req_ready_o,
  output leaf_bank_rsp_t leaf_rsp_o,
  output logic           leaf_wait_o,

  // Errors
  output logic        ue_event_o,
  output logic        ue_slot_o,
  output pkt_id_t     ue_pkt_id_o,
  output fault_t      fault_o,
  output ecc_counts_t ecc_count_o,

  // Scrub, injection and initialization
  input  scrub_cfg_t  scrub_cfg_i,
  input  ecc_inject_t ecc_inject_i,
  output logic        inject_done_o,
  output logic        init_done_o,
  output logic        scrub_wrap_o
);

  `include "sgb_assert.svh"

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned SLOTS = TREES / LANES;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned TREE_PAIRS = LEAVES_PER_TREE / 2;
  localparam int unsigned PAIR_W = $clog2(TREE_PAIRS);
  localparam int unsigned BANK_WORDS = SLOTS * TREE_PAIRS;
  localparam int unsigned WORD_W = $clog2(BANK_WORDS);
  localparam int unsigned CODE_W = LEAF_PAIR_W + secded_check_w(LEAF_PAIR_W);
  localparam int unsigned MODEL_SLOTS = 2;
  localparam int unsigned SCRUB_WORDS = MODEL_SLOTS * BANK_WORDS;
  localparam int unsigned SCRUB_W = $clog2(SCRUB_WORDS);

  localparam logic [WORD_W-1:0] LAST_WORD = WORD_W'(BANK_WORDS - 1);

  // ===========================================================================
  // Port owners
  // ===========================================================================

  logic                   init_done_q;
  logic [     WORD_W-1:0] init_addr_q;

  logic [MODEL_SLOTS-1:0] eval_busy;
  logic                   host_go;
  logic                   host_write;

  logic                   wb_valid_q;
  logic                   wb_slot_q;
  logic [     LANE_W-1:0] wb_lane_q;
  logic [     WORD_W-1:0] wb_word_q;
  logic [LEAF_PAIR_W-1:0] wb_data_q;
  logic                   wb_go;

  logic                   scrub_idle;
  logic                   scrub_go;
  logic [    SCRUB_W-1:0] scrub_addr;
  logic                   scrub_slot;
  logic [     WORD_W-1:0] scrub_word;

  logic                   side_go;
  logic                   side_we;
  logic                   side_slot;
  logic [     LANE_W-1:0] side_lane;
  logic [      LANES-1:0] side_lanes;
  logic [     WORD_W-1:0] side_word;
  logic [LEAF_PAIR_W-1:0] side_wdata;
  logic [     CODE_W-1:0] side_code;
  logic [     CODE_W-1:0] side_code_injected;

  for (genvar s = 0; s < MODEL_SLOTS; s++) begin : g_eval_busy
    assign eval_busy[s] = leaf_slot_i.valid && (leaf_slot_i.model_slot == 1'(s));
  end

  // A scrub read takes one word of every lane's bank of one slot
  assign scrub_slot = scrub_addr[SCRUB_W-1];
  assign scrub_word = scrub_addr[WORD_W-1:0];

  // Host first, then the write-back, then the scrub. Evaluation owns its
  // slot's banks outright in the cycle it reads them.
  assign leaf_req_ready_o = init_done_q && !eval_busy[leaf_req_i.slot];
  assign host_go = leaf_req_i.valid && leaf_req_ready_o;
  assign host_write = host_go && leaf_req_i.write;
  assign wb_go = wb_valid_q && init_done_q && !host_go && !eval_busy[wb_slot_q];
  assign scrub_idle = init_done_q && !leaf_req_i.valid && !wb_valid_q && !eval_busy[scrub_slot];

  sgb_scrub_walker #(
    .DEPTH(SCRUB_WORDS)
  ) u_scrub_walker (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .cfg_i (scrub_cfg_i),
    .idle_i(scrub_idle),
    .req_o (scrub_go),
    .addr_o(scrub_addr),
    .wrap_o(scrub_wrap_o)
  );

  // Bubble request toward the tree array: a host access, a write-back or a
  // late scrub read that finds its slot's banks taken by evaluation.
  logic [SCRUB_INTERVAL_W:0] scrub_age_q;
  logic                      scrub_late;

  assign scrub_late = scrub_cfg_i.enable && (scrub_age_q > {1'b0, scrub_cfg_i.interval});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_age_q <= '0;
      leaf_wait_o <= 1'b0;
    end else begin
      if (scrub_go) begin
        scrub_age_q <= '0;
      end else if (scrub_age_q != '1) begin
        scrub_age_q <= scrub_age_q + 1'b1;
      end
      leaf_wait_o <= (leaf_req_i.valid && !host_go) || (wb_valid_q && !wb_go)
                     || (scrub_late && !scrub_go);
    end
  end

  always_comb begin
    side_go    = 1'b0;
    side_we    = 1'b0;
    side_slot  = 1'b0;
    side_lane  = '0;
    side_lanes = '1;
    side_word  = init_addr_q;
    side_wdata = '0;
    if (!init_done_q) begin
      side_go = 1'b1;
      side_we = 1'b1;
    end else if (host_go) begin
      side_go    = 1'b1;
      side_we    = leaf_req_i.write;
      side_slot  = leaf_req_i.slot;
      side_lane  = LANE_W'(leaf_req_i.lane);
      side_lanes = LANES'(1) << side_lane;
      side_word  = WORD_W'(leaf_req_i.addr);
      side_wdata = leaf_req_i.wdata;
    end else if (wb_go) begin
      side_go    = 1'b1;
      side_we    = 1'b1;
      side_slot  = wb_slot_q;
      side_lane  = wb_lane_q;
      side_lanes = LANES'(1) << side_lane;
      side_word  = wb_word_q;
      side_wdata = wb_data_q;
    end else if (scrub_go) begin
      side_go   = 1'b1;
      side_slot = scrub_slot;
      side_word = scrub_word;
    end
  end

  sgb_secded_enc #(
    .DATA_W(LEAF_PAIR_W)
  ) u_side_enc (
    .data_i(side_wdata),
    .code_o(side_code)
  );

  sgb_ecc_inject #(
    .CODE_W(CODE_W),
    .ARRAY (ARR_LEAF)
  ) u_inject (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .inject_i(ecc_inject_i),
    .write_i (side_go && side_we),
    .code_i  (side_code),
    .code_o  (side_code_injected),
    .done_o  (inject_done_o)
  );

  // ===========================================================================
  // Banks
  // ===========================================================================

  logic [WORD_W-1:0] eval_word [      LANES];
  logic [CODE_W-1:0] bank_rdata[MODEL_SLOTS] [LANES];

  for (genvar l = 0; l < LANES; l++) begin : g_eval_addr
    assign eval_word[l] = {leaf_slot_i.slot_idx[SLOT_W-1:0], leaf_idx_i[l][LEAF_IDX_W-1:1]};
  end

  for (genvar s = 0; s < MODEL_SLOTS; s++) begin : g_slot
    for (genvar l = 0; l < LANES; l++) begin : g_lane
      logic              side_hit;
      logic              bank_req;
      logic [WORD_W-1:0] bank_addr;
      logic [CODE_W-1:0] bank_wdata;

      assign side_hit  = side_go && (!init_done_q || ((side_slot == 1'(s)) && side_lanes[l]));
      assign bank_req  = eval_busy[s] || side_hit;
      assign bank_addr = eval_busy[s] ? eval_word[l] : side_word;

      // Initialization writes every bank at once, and an armed flip lands in one
      if ((s == 0) && (l == 0)) begin : g_injected
        assign bank_wdata = side_code_injected;
      end else begin : g_clean
        assign bank_wdata = init_done_q ? side_code_injected : side_code;
      end

      sgb_ram_1rw #(
        .WIDTH(CODE_W),
        .DEPTH(BANK_WORDS)
      ) u_bank (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (bank_req),
        .we_i   (side_we && !eval_busy[s]),
        .addr_i (bank_addr),
        .wdata_i(bank_wdata),
        .rdata_o(bank_rdata[s][l])
      );
    end
  end

  // ===========================================================================
  // Initialization
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
      init_addr_q <= '0;
    end else if (!init_done_q) begin
      init_addr_q <= init_addr_q + 1'b1;
      if (init_addr_q == LAST_WORD) begin
        init_done_q <= 1'b1;
      end
    end
  end

  assign init_done_o = init_done_q;

  // ===========================================================================
  // Read tracking
  // ===========================================================================

  leaf_slot_t                          read_slot_q;
  logic       [ LANES-1:0]             read_half_q;
  logic       [ LANES-1:0][WORD_W-1:0] read_word_q;
  logic                                side_read_q;
  logic                                side_host_q;
  logic                                side_slot_q;
  logic       [LANE_W-1:0]             side_lane_q;
  logic       [ LANES-1:0]             side_lanes_q;
  logic       [WORD_W-1:0]             side_word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_slot_q <= '0;
      side_read_q <= 1'b0;
      side_host_q <= 1'b0;
    end else begin
      read_slot_q <= leaf_slot_i;
      side_read_q <= side_go && !side_we;
      side_host_q <= host_go && !leaf_req_i.write;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned l = 0; l < LANES; l++) begin
      read_half_q[l] <= leaf_idx_i[l][0];
      read_word_q[l] <= eval_word[l];
    end
    side_slot_q  <= side_slot;
    side_lane_q  <= side_lane;
    side_lanes_q <= side_lanes;
    side_word_q  <= side_word;
  end

  // ===========================================================================
  // Evaluation check and select
  // ===========================================================================

  logic [LANES-1:0][LEAF_PAIR_W-1:0] eval_pair;
  logic [LANES-1:0]                  eval_ce;
  logic [LANES-1:0]                  eval_ue;
  logic [LANES-1:0][       FP_W-1:0] eval_leaf;

  for (genvar l = 0; l < LANES; l++) begin : g_eval_dec
    sgb_secded_dec #(
      .DATA_W(LEAF_PAIR_W)
    ) u_dec (
      .code_i(bank_rdata[read_slot_q.model_slot][l]),
      .data_o(eval_pair[l]),
      .ce_o  (eval_ce[l]),
      .ue_o  (eval_ue[l])
    );

    assign eval_leaf[l] = read_half_q[l] ? eval_pair[l][LEAF_PAIR_W-1:FP_W]
                                         : eval_pair[l][FP_W-1:0];
  end

  logic              eval_any_ce;
  logic              eval_any_ue;
  logic [LANE_W-1:0] eval_ce_lane;
  logic [LANE_W-1:0] eval_ue_lane;

  assign eval_any_ce = read_slot_q.valid && (|eval_ce);
  assign eval_any_ue = read_slot_q.valid && (|eval_ue);

  // Lowest lane first
  always_comb begin
    eval_ce_lane = '0;
    eval_ue_lane = '0;
    for (int l = LANES - 1; l >= 0; l--) begin
      if (eval_ce[l]) begin
        eval_ce_lane = LANE_W'(l);
      end
      if (eval_ue[l]) begin
        eval_ue_lane = LANE_W'(l);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_slot_o <= '0;
    end else begin
      fetch_slot_o         <= read_slot_q;
      fetch_slot_o.node_ue <= read_slot_q.node_ue || eval_any_ue;
    end
  end

  always_ff @(posedge clk_i) begin
    fetch_leaf_o <= eval_leaf;
  end

  // ===========================================================================
  // Host and scrub check
  // ===========================================================================

  logic [ LANES-1:0][LEAF_PAIR_W-1:0] side_pair;
  logic [ LANES-1:0]                  side_ce_raw;
  logic [ LANES-1:0]                  side_ue_raw;
  logic [ LANES-1:0]                  side_ce;
  logic [ LANES-1:0]                  side_ue;
  logic                               side_any_ce;
  logic                               side_any_ue;
  logic [LANE_W-1:0]                  side_ce_lane;
  logic [LANE_W-1:0]                  side_ue_lane;

  for (genvar l = 0; l < LANES; l++) begin : g_side_dec
    sgb_secded_dec #(
      .DATA_W(LEAF_PAIR_W)
    ) u_side_dec (
      .code_i(bank_rdata[side_slot_q][l]),
      .data_o(side_pair[l]),
      .ce_o  (side_ce_raw[l]),
      .ue_o  (side_ue_raw[l])
    );
  end

  assign side_ce     = (side_read_q ? side_lanes_q : '0) & side_ce_raw;
  assign side_ue     = (side_read_q ? side_lanes_q : '0) & side_ue_raw;
  assign side_any_ce = |side_ce;
  assign side_any_ue = |side_ue;

  // Lowest lane first
  always_comb begin
    side_ce_lane = '0;
    side_ue_lane = '0;
    for (int l = LANES - 1; l >= 0; l--) begin
      if (side_ce[l]) begin
        side_ce_lane = LANE_W'(l);
      end
      if (side_ue[l]) begin
        side_ue_lane = LANE_W'(l);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      leaf_rsp_o <= '0;
    end else begin
      leaf_rsp_o.valid <= side_host_q;
      leaf_rsp_o.ue    <= side_host_q && side_ue_raw[side_lane_q];
      leaf_rsp_o.rdata <= side_pair[side_lane_q];
    end
  end

  // ===========================================================================
  // Write-back of corrected words
  // ===========================================================================

  // One write-back is held at a time. A correctable word found while it is
  // busy, or beside a lower lane's in one scrub read, is left for the scrub
  // to repair, so nothing is lost but time.
  logic                   wb_load;
  logic                   wb_load_slot;
  logic [     LANE_W-1:0] wb_load_lane;
  logic [     WORD_W-1:0] wb_load_word;
  logic [LEAF_PAIR_W-1:0] wb_load_data;
  logic                   wb_load_clash;
  logic                   wb_clash;

  always_comb begin
    wb_load_slot = side_slot_q;
    wb_load_lane = side_ce_lane;
    wb_load_word = side_word_q;
    wb_load_data = side_pair[side_ce_lane];
    if (!side_any_ce && eval_any_ce) begin
      wb_load_slot = read_slot_q.model_slot;
      wb_load_lane = eval_ce_lane;
      wb_load_word = read_word_q[eval_ce_lane];
      wb_load_data = eval_pair[eval_ce_lane];
    end
  end

  // A host write that lands between the read and the write-back wins
  assign wb_load_clash = host_write && (leaf_req_i.slot == wb_load_slot)
                         && (LANE_W'(leaf_req_i.lane) == wb_load_lane)
                         && (WORD_W'(leaf_req_i.addr) == wb_load_word);
  assign wb_clash      = host_write && (leaf_req_i.slot == wb_slot_q)
                         && (LANE_W'(leaf_req_i.lane) == wb_lane_q)
                         && (WORD_W'(leaf_req_i.addr) == wb_word_q);
  assign wb_load = (side_any_ce || eval_any_ce) && !wb_load_clash
                   && (!wb_valid_q || wb_go || wb_clash);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_valid_q <= 1'b0;
    end else if (wb_load) begin
      wb_valid_q <= 1'b1;
    end else if (wb_go || wb_clash) begin
      wb_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wb_load) begin
      wb_slot_q <= wb_load_slot;
      wb_lane_q <= wb_load_lane;
      wb_word_q <= wb_load_word;
      wb_data_q <= wb_load_data;
    end
  end

  // ===========================================================================
  // Faults and slot events
  // ===========================================================================

  logic    [MODEL_SLOTS-1:0] ue_pending_q;
  logic    [MODEL_SLOTS-1:0] ue_new;
  logic    [MODEL_SLOTS-1:0] ue_all;
  pkt_id_t [MODEL_SLOTS-1:0] ue_pkt_new;
  pkt_id_t [MODEL_SLOTS-1:0] ue_pkt_all;
  pkt_id_t [MODEL_SLOTS-1:0] ue_pkt_pending_q;

  // The evaluation's packet, or 0 when only a host or scrub read found one
  always_comb begin
    ue_new     = '0;
    ue_pkt_new = '0;
    if (side_any_ue) begin
      ue_new[side_slot_q] = 1'b1;
    end
    if (eval_any_ue) begin
      ue_new[read_slot_q.model_slot]     = 1'b1;
      ue_pkt_new[read_slot_q.model_slot] = read_slot_q.etag.tag.pkt_id;
    end
    for (int m = 0; m < MODEL_SLOTS; m++) begin
      ue_pkt_all[m] = ue_pending_q[m] ? ue_pkt_pending_q[m] : ue_pkt_new[m];
    end
  end

  assign ue_all = ue_pending_q | ue_new;

  // Slot 0 goes first when both slots report in one cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ue_pending_q     <= '0;
      ue_pkt_pending_q <= '0;
      ue_event_o       <= 1'b0;
      ue_slot_o        <= 1'b0;
      ue_pkt_id_o      <= '0;
    end else begin
      ue_event_o       <= |ue_all;
      ue_slot_o        <= !ue_all[0];
      ue_pkt_id_o      <= ue_all[0] ? ue_pkt_all[0] : ue_pkt_all[1];
      ue_pending_q     <= ue_all & ~(ue_all[0] ? 2'b01 : 2'b10);
      ue_pkt_pending_q <= ue_pkt_all;
    end
  end

  // Lower lane, then lower slot, between the evaluation and a host or scrub read
  logic side_first_ue;
  logic side_first_ce;

  assign side_first_ue = (side_ue_lane < eval_ue_lane)
                         || ((side_ue_lane == eval_ue_lane)
                             && (side_slot_q < read_slot_q.model_slot));
  assign side_first_ce = (side_ce_lane < eval_ce_lane)
                         || ((side_ce_lane == eval_ce_lane)
                             && (side_slot_q < read_slot_q.model_slot));

  // Fault index in MODEL_ADDR layout, naming the even leaf of the pair
  function automatic logic [FAULT_INDEX_W-1:0] leaf_index(logic slot, logic [LANE_W-1:0] lane,
                                                          logic [WORD_W-1:0] word);
    return FAULT_INDEX_W'({slot, 1'b1, word[WORD_W-1:PAIR_W], lane, word[PAIR_W-1:0], 1'b0});
  endfunction

  fault_t fault_d;

  always_comb begin
    fault_d       = '0;
    fault_d.array = FAULT_ARRAY_W'(ARR_LEAF);
    if (eval_any_ue && !(side_any_ue && side_first_ue)) begin
      fault_d.valid  = 1'b1;
      fault_d.code   = FAULT_ECC_UNCORRECTED;
      fault_d.index  = leaf_index(read_slot_q.model_slot, eval_ue_lane, read_word_q[eval_ue_lane]);
      fault_d.pkt_id = read_slot_q.etag.tag.pkt_id;
    end else if (side_any_ue) begin
      fault_d.valid = 1'b1;
      fault_d.code  = FAULT_ECC_UNCORRECTED;
      fault_d.index = leaf_index(side_slot_q, side_ue_lane, side_word_q);
    end else if (eval_any_ce && !(side_any_ce && side_first_ce)) begin
      fault_d.valid  = 1'b1;
      fault_d.code   = FAULT_ECC_CORRECTED;
      fault_d.index  = leaf_index(read_slot_q.model_slot, eval_ce_lane, read_word_q[eval_ce_lane]);
      fault_d.pkt_id = read_slot_q.etag.tag.pkt_id;
    end else if (side_any_ce) begin
      fault_d.valid = 1'b1;
      fault_d.code  = FAULT_ECC_CORRECTED;
      fault_d.index = leaf_index(side_slot_q, side_ce_lane, side_word_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_o <= '0;
    end else begin
      fault_o <= fault_d;
    end
  end

  // ===========================================================================
  // ECC counts
  // ===========================================================================

  // Every checked word adds. The lanes are summed as a balanced tree in the
  // cycle after the check, so the count leaves one cycle after the fault entry.
  function automatic logic [ECC_COUNT_W-1:0] lane_total(logic [LANES-1:0] events);
    logic [LANES-1:0][ECC_COUNT_W-1:0] partial;
    for (int l = 0; l < LANES; l++) begin
      partial[l] = ECC_COUNT_W'(events[l]);
    end
    for (int width = LANES; width > 1; width = width >> 1) begin
      for (int i = 0; i < (width >> 1); i++) begin
        partial[i] = partial[2*i] + partial[2*i+1];
      end
    end
    return partial[0];
  endfunction

  logic [LANES-1:0] count_ce_q;
  logic [LANES-1:0] count_ue_q;
  logic [LANES-1:0] count_side_ce_q;
  logic [LANES-1:0] count_side_ue_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_ce_q      <= '0;
      count_ue_q      <= '0;
      count_side_ce_q <= '0;
      count_side_ue_q <= '0;
      ecc_count_o     <= '0;
    end else begin
      count_ce_q                        <= read_slot_q.valid ? eval_ce : '0;
      count_ue_q                        <= read_slot_q.valid ? eval_ue : '0;
      count_side_ce_q                   <= side_ce;
      count_side_ue_q                   <= side_ue;
      ecc_count_o[ARR_LEAF].corrected   <= lane_total(count_ce_q) + lane_total(count_side_ce_q);
      ecc_count_o[ARR_LEAF].uncorrected <= lane_total(count_ue_q) + lane_total(count_side_ue_q);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SGB_ASSERT(side_bank_apart,
              side_read_q && read_slot_q.valid |-> side_slot_q != read_slot_q.model_slot)
  `SGB_ASSERT(write_back_held, wb_valid_q && !wb_go && !wb_clash |=> wb_valid_q)

  `SGB_ASSERT(no_eval_before_init, leaf_slot_i.valid |-> init_done_q)
  `SGB_ASSERT(host_request_held,
              leaf_req_i.valid && !leaf_req_ready_o |=> leaf_req_i.valid && $stable(leaf_req_i))
  `SGB_ASSERT(host_lane_in_range, leaf_req_i.valid |-> (32'(leaf_req_i.lane) < LANES))
  `SGB_ASSERT(host_addr_in_range, leaf_req_i.valid |-> (32'(leaf_req_i.addr) < BANK_WORDS))
  `SGB_ASSERT(slot_in_range, leaf_slot_i.valid |-> (32'(leaf_slot_i.slot_idx) < SLOTS))
  `SGB_ASSERT(side_excludes_eval, side_go && init_done_q |-> !eval_busy[side_slot])
  `SGB_ASSERT_KNOWN(slot_valid_known, leaf_slot_i.valid)
  `SGB_ASSERT_KNOWN(req_valid_known, leaf_req_i.valid)

endmodule
