// =============================================================================
// sgb_top.sv : decision-tree signal engine, one feed port
// =============================================================================

module sgb_top
  import sgb_pkg::*;
#(
  parameter int unsigned LANES       = 16,
  parameter int unsigned INSTRUMENTS = 1024
) (
  input logic clk_i,
  input logic rst_ni,

  // Frames from the MAC
  input  logic [DATA_W-1:0] s_axis_tdata_i,
  input  logic [KEEP_W-1:0] s_axis_tkeep_i,
  input  logic              s_axis_tvalid_i,
  input  logic              s_axis_tlast_i,
  input  logic              s_axis_tuser_i,
  output logic              s_axis_tready_o,

  // Records toward order entry
  output logic [DATA_W-1:0] m_axis_tdata_o,
  output logic [KEEP_W-1:0] m_axis_tkeep_o,
  output logic              m_axis_tvalid_o,
  output logic              m_axis_tlast_o,
  input  logic              m_axis_tready_i,

  // Host
  input  logic [REG_ADDR_W-1:0] s_axil_awaddr_i,
  input  logic [           2:0] s_axil_awprot_i,
  input  logic                  s_axil_awvalid_i,
  output logic                  s_axil_awready_o,
  input  logic [REG_DATA_W-1:0] s_axil_wdata_i,
  input  logic [           3:0] s_axil_wstrb_i,
  input  logic                  s_axil_wvalid_i,
  output logic                  s_axil_wready_o,
  output logic [           1:0] s_axil_bresp_o,
  output logic                  s_axil_bvalid_o,
  input  logic                  s_axil_bready_i,
  input  logic [REG_ADDR_W-1:0] s_axil_araddr_i,
  input  logic [           2:0] s_axil_arprot_i,
  input  logic                  s_axil_arvalid_i,
  output logic                  s_axil_arready_o,
  output logic [REG_DATA_W-1:0] s_axil_rdata_o,
  output logic [           1:0] s_axil_rresp_o,
  output logic                  s_axil_rvalid_o,
  input  logic                  s_axil_rready_i,

  output logic irq_o
);

  `include "sgb_assert.svh"

  // ===========================================================================
  // Reset
  // ===========================================================================

  logic rst_n;
  logic active;

  sgb_reset_sync u_reset_sync (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .rst_no  (rst_n),
    .active_o(active)
  );

  // ===========================================================================
  // Shared nets
  // ===========================================================================

  reg_req_t       [  REG_CLIENTS-1:0]                 reg_req;
  reg_rsp_t       [  REG_CLIENTS-1:0]                 reg_rsp;

  count_inc_t                                         count_parser;
  count_inc_t                                         count_buffer;
  count_inc_t                                         count_framer;
  count_inc_t                                         count_extractor;
  count_inc_t                                         count_context;
  count_inc_t                                         count_feature;
  count_inc_t                                         count_tree;
  count_inc_t                                         count_tree_rest;
  count_inc_t                                         count_decision;
  count_inc_t                                         count_all;

  fault_t         [FAULT_SOURCES-1:0]                 fault;
  ecc_counts_t    [FAULT_SOURCES-1:0]                 ecc_count;

  scrub_cfg_t                                         scrub_cfg;
  ecc_inject_t                                        ecc_inject;
  logic                                               inject_done_parser;
  logic                                               inject_done_buffer;
  logic                                               inject_done_extractor;
  logic                                               inject_done_context;
  logic                                               inject_done_feature;
  logic                                               inject_done_tree;
  logic                                               inject_done_leaf;
  logic                                               inject_done_decision;
  logic                                               inject_done;

  logic                                               init_done_parser;
  logic                                               init_done_extractor;
  logic                                               init_done_context;
  logic                                               init_done_feature;
  logic                                               init_done_tree;
  logic                                               init_done_leaf;
  logic                                               init_done_decision;
  logic                                               init_done_units;
  logic                                               init_done;

  logic           [       ARRAYS-1:0]                 scrub_wrap_parser;
  logic           [       ARRAYS-1:0]                 scrub_wrap_extractor;
  logic           [       ARRAYS-1:0]                 scrub_wrap_context;
  logic           [       ARRAYS-1:0]                 scrub_wrap_feature;
  logic           [       ARRAYS-1:0]                 scrub_wrap_tree;
  logic           [       ARRAYS-1:0]                 scrub_wrap_leaf;
  logic           [       ARRAYS-1:0]                 scrub_wrap_decision;
  logic           [       ARRAYS-1:0]                 scrub_wrap;

  logic                                               busy_parser;
  logic                                               busy_buffer;
  logic                                               busy_framer;
  logic                                               busy_extractor;
  logic                                               busy_context;
  logic                                               busy_feature;
  logic                                               busy_tree;
  logic                                               busy_leaf;
  logic                                               busy_decision;
  logic                                               pipeline_busy;

  logic                                               enable;
  logic                                               accept_frames;

  host_state_op_t                                     host_op;
  logic                                               host_op_valid;
  logic                                               host_op_ready;
  logic                                               host_op_done;

  logic                                               gap_event;
  logic                                               retired_event;
  logic                                               verify_done_event;
  logic                                               fault_pending;
  logic                                               fault_overflow;

  // ===========================================================================
  // Main path nets
  // ===========================================================================

  pay_beat_t                                          parser_beat;
  logic                                               parser_beat_valid;
  logic                                               frame_start;
  logic                                               frame_slot;
  logic                                               buffer_overrun;
  logic                                               packet_accept;

  pay_beat_t                                          buffer_beat;
  logic                                               buffer_beat_valid;
  logic                                               buffer_beat_ready;

  frm_item_t                                          framer_item;
  logic                                               framer_item_valid;
  logic                                               framer_item_ready;
  logic                                               packet_discard;
  logic                                               packet_discard_slot;

  sym_req_t                                           sym_req;
  logic                                               sym_valid;
  logic                                               sym_ready;

  fld_item_t                                          fld_item;
  logic                                               fld_valid;
  logic                                               fld_ready;

  ctx_rsp_t                                           ctx_rsp;
  logic                                               ctx_rsp_valid;
  logic                                               ctx_rsp_ready;

  ctx_wb_t                                            ctx_wb;
  logic                                               ctx_wb_valid;

  ctx_token_t                                         ctx_token;
  logic                                               ctx_token_valid;
  logic                                               ctx_token_ready;
  gap_declare_t                                       gap_declare;

  eval_item_t                                         eval_item;
  logic                                               eval_valid;
  logic                                               eval_ready;

  thr_prefetch_t                                      prefetch;
  leaf_slot_t                                         leaf_slot;
  logic           [        LANES-1:0][LEAF_IDX_W-1:0] leaf_idx;
  token_t                                             tree_token;
  logic                                               tree_token_slot;
  logic                                               tree_token_valid;
  logic                                               tree_token_free;

  score_t                                             score;

  logic           [              1:0]                 slot_usable;
  model_open_t                                        model_cmd_open;
  node_bank_req_t                                     node_req;
  logic                                               node_req_ready;
  node_bank_rsp_t                                     node_rsp;
  leaf_bank_req_t                                     leaf_req;
  logic                                               leaf_req_ready;
  logic                                               leaf_wait;
  leaf_bank_rsp_t                                     leaf_rsp;
  logic           [              1:0]                 slot_busy;
  logic                                               node_ue_event;
  logic                                               node_ue_slot;
  pkt_id_t                                            node_ue_pkt_id;
  logic                                               leaf_ue_event;
  logic                                               leaf_ue_slot;
  pkt_id_t                                            leaf_ue_pkt_id;

  // ===========================================================================
  // Host periphery
  // ===========================================================================

  sgb_regfile #(
    .INSTRUMENTS(INSTRUMENTS)
  ) u_regfile (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .active_i        (active),
    .s_axil_awaddr_i (s_axil_awaddr_i),
    .s_axil_awprot_i (s_axil_awprot_i),
    .s_axil_awvalid_i(s_axil_awvalid_i),
    .s_axil_awready_o(s_axil_awready_o),
    .s_axil_wdata_i  (s_axil_wdata_i),
    .s_axil_wstrb_i  (s_axil_wstrb_i),
    .s_axil_wvalid_i (s_axil_wvalid_i),
    .s_axil_wready_o (s_axil_wready_o),
    .s_axil_bresp_o  (s_axil_bresp_o),
    .s_axil_bvalid_o (s_axil_bvalid_o),
    .s_axil_bready_i (s_axil_bready_i),
    .s_axil_araddr_i (s_axil_araddr_i),
    .s_axil_arprot_i (s_axil_arprot_i),
    .s_axil_arvalid_i(s_axil_arvalid_i),
    .s_axil_arready_o(s_axil_arready_o),
    .s_axil_rdata_o  (s_axil_rdata_o),
    .s_axil_rresp_o  (s_axil_rresp_o),
    .s_axil_rvalid_o (s_axil_rvalid_o),
    .s_axil_rready_i (s_axil_rready_i),
    .reg_req_o       (reg_req),
    .reg_rsp_i       (reg_rsp),
    .model_cmd_open_i(model_cmd_open),
    .count_inc_i     (count_all),
    .init_done_i     (init_done),
    .pipeline_busy_i (pipeline_busy),
    .enable_o        (enable),
    .host_op_o       (host_op),
    .host_op_valid_o (host_op_valid),
    .host_op_ready_i (host_op_ready),
    .host_op_done_i  (host_op_done),
    .fault_pending_i (fault_pending),
    .fault_overflow_i(fault_overflow),
    .gap_event_i     (gap_event),
    .retired_event_i (retired_event),
    .verify_done_i   (verify_done_event),
    .irq_o           (irq_o)
  );

  sgb_error_mgr u_error_mgr (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .reg_req_i        (reg_req[REG_CLIENT_ERROR]),
    .reg_rsp_o        (reg_rsp[REG_CLIENT_ERROR]),
    .fault_i          (fault),
    .ecc_count_i      (ecc_count),
    .init_done_units_i(init_done_units),
    .scrub_wrap_i     (scrub_wrap),
    .inject_done_i    (inject_done),
    .scrub_cfg_o      (scrub_cfg),
    .ecc_inject_o     (ecc_inject),
    .init_done_o      (init_done),
    .fault_pending_o  (fault_pending),
    .fault_overflow_o (fault_overflow)
  );

  // Model reads are checked and counted by the node and leaf banks
  assign ecc_count[FSRC_MODEL] = '0;

  sgb_model_store #(
    .LANES(LANES)
  ) u_model_store (
    .clk_i                (clk_i),
    .rst_ni               (rst_n),
    .reg_req_i            (reg_req[REG_CLIENT_MODEL]),
    .reg_rsp_o            (reg_rsp[REG_CLIENT_MODEL]),
    .cmd_open_o           (model_cmd_open),
    .frame_start_i        (frame_start),
    .frame_slot_o         (frame_slot),
    .slot_usable_o        (slot_usable),
    .node_req_o           (node_req),
    .node_req_ready_i     (node_req_ready),
    .node_rsp_i           (node_rsp),
    .leaf_req_o           (leaf_req),
    .leaf_req_ready_i     (leaf_req_ready),
    .leaf_rsp_i           (leaf_rsp),
    .packet_accept_i      (packet_accept),
    .packet_accept_slot_i (parser_beat.model_slot),
    .packet_discard_i     (packet_discard),
    .packet_discard_slot_i(packet_discard_slot),
    .packet_end_i         (tree_token_valid),
    .packet_end_slot_i    (tree_token_slot),
    .slot_busy_o          (slot_busy),
    .node_ue_event_i      (node_ue_event),
    .node_ue_slot_i       (node_ue_slot),
    .node_ue_pkt_id_i     (node_ue_pkt_id),
    .leaf_ue_event_i      (leaf_ue_event),
    .leaf_ue_slot_i       (leaf_ue_slot),
    .leaf_ue_pkt_id_i     (leaf_ue_pkt_id),
    .retired_event_o      (retired_event),
    .verify_done_o        (verify_done_event),
    .fault_o              (fault[FSRC_MODEL])
  );

  // ===========================================================================
  // Ingress
  // ===========================================================================

  assign accept_frames = enable & init_done;

  sgb_ingress_parser u_ingress_parser (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .active_i        (active),
    .s_axis_tdata_i  (s_axis_tdata_i),
    .s_axis_tkeep_i  (s_axis_tkeep_i),
    .s_axis_tvalid_i (s_axis_tvalid_i),
    .s_axis_tlast_i  (s_axis_tlast_i),
    .s_axis_tuser_i  (s_axis_tuser_i),
    .s_axis_tready_o (s_axis_tready_o),
    .accept_i        (accept_frames),
    .buffer_overrun_i(buffer_overrun),
    .frame_slot_i    (frame_slot),
    .frame_start_o   (frame_start),
    .beat_o          (parser_beat),
    .beat_valid_o    (parser_beat_valid),
    .busy_o          (busy_parser),
    .reg_req_i       (reg_req[REG_CLIENT_PARSER]),
    .reg_rsp_o       (reg_rsp[REG_CLIENT_PARSER]),
    .count_inc_o     (count_parser),
    .fault_o         (fault[FSRC_PARSER]),
    .ecc_count_o     (ecc_count[FSRC_PARSER]),
    .scrub_cfg_i     (scrub_cfg),
    .ecc_inject_i    (ecc_inject),
    .inject_done_o   (inject_done_parser),
    .init_done_o     (init_done_parser),
    .scrub_wrap_o    (scrub_wrap_parser)
  );

  // The first payload beat of an accepted packet
  assign packet_accept = parser_beat_valid && parser_beat.sop;

  sgb_ingress_buffer u_ingress_buffer (
    .clk_i        (clk_i),
    .rst_ni       (rst_n),
    .beat_i       (parser_beat),
    .beat_valid_i (parser_beat_valid),
    .beat_o       (buffer_beat),
    .beat_valid_o (buffer_beat_valid),
    .beat_ready_i (buffer_beat_ready),
    .overrun_o    (buffer_overrun),
    .busy_o       (busy_buffer),
    .count_inc_o  (count_buffer),
    .fault_o      (fault[FSRC_BUFFER]),
    .ecc_count_o  (ecc_count[FSRC_BUFFER]),
    .ecc_inject_i (ecc_inject),
    .inject_done_o(inject_done_buffer)
  );

  sgb_msg_framer u_msg_framer (
    .clk_i                (clk_i),
    .rst_ni               (rst_n),
    .beat_i               (buffer_beat),
    .beat_valid_i         (buffer_beat_valid),
    .beat_ready_o         (buffer_beat_ready),
    .host_op_i            (host_op),
    .host_op_valid_i      (host_op_valid),
    .host_op_ready_o      (host_op_ready),
    .item_o               (framer_item),
    .item_valid_o         (framer_item_valid),
    .item_ready_i         (framer_item_ready),
    .gap_declare_i        (gap_declare),
    .gap_event_o          (gap_event),
    .packet_discard_o     (packet_discard),
    .packet_discard_slot_o(packet_discard_slot),
    .busy_o               (busy_framer),
    .reg_req_i            (reg_req[REG_CLIENT_FRAMER]),
    .reg_rsp_o            (reg_rsp[REG_CLIENT_FRAMER]),
    .count_inc_o          (count_framer),
    .fault_o              (fault[FSRC_FRAMER])
  );

  // The framer holds no array
  assign ecc_count[FSRC_FRAMER] = '0;

  sgb_field_extractor u_field_extractor (
    .clk_i        (clk_i),
    .rst_ni       (rst_n),
    .item_i       (framer_item),
    .item_valid_i (framer_item_valid),
    .item_ready_o (framer_item_ready),
    .sym_o        (sym_req),
    .sym_valid_o  (sym_valid),
    .sym_ready_i  (sym_ready),
    .fld_o        (fld_item),
    .fld_valid_o  (fld_valid),
    .fld_ready_i  (fld_ready),
    .busy_o       (busy_extractor),
    .reg_req_i    (reg_req[REG_CLIENT_EXTRACTOR]),
    .reg_rsp_o    (reg_rsp[REG_CLIENT_EXTRACTOR]),
    .count_inc_o  (count_extractor),
    .fault_o      (fault[FSRC_EXTRACTOR]),
    .ecc_count_o  (ecc_count[FSRC_EXTRACTOR]),
    .scrub_cfg_i  (scrub_cfg),
    .ecc_inject_i (ecc_inject),
    .inject_done_o(inject_done_extractor),
    .init_done_o  (init_done_extractor),
    .scrub_wrap_o (scrub_wrap_extractor)
  );

  // ===========================================================================
  // State and features
  // ===========================================================================

  sgb_context_mgr #(
    .INSTRUMENTS (INSTRUMENTS),
    .SYMTAB_DEPTH(SYMBOLS)
  ) u_context_mgr (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .sym_i         (sym_req),
    .sym_valid_i   (sym_valid),
    .sym_ready_o   (sym_ready),
    .rsp_o         (ctx_rsp),
    .rsp_valid_o   (ctx_rsp_valid),
    .rsp_ready_i   (ctx_rsp_ready),
    .wb_i          (ctx_wb),
    .wb_valid_i    (ctx_wb_valid),
    .token_i       (ctx_token),
    .token_valid_i (ctx_token_valid),
    .token_ready_o (ctx_token_ready),
    .gap_declare_o (gap_declare),
    .host_op_done_o(host_op_done),
    .busy_o        (busy_context),
    .reg_req_i     (reg_req[REG_CLIENT_CONTEXT]),
    .reg_rsp_o     (reg_rsp[REG_CLIENT_CONTEXT]),
    .count_inc_o   (count_context),
    .fault_o       (fault[FSRC_CONTEXT]),
    .ecc_count_o   (ecc_count[FSRC_CONTEXT]),
    .scrub_cfg_i   (scrub_cfg),
    .ecc_inject_i  (ecc_inject),
    .inject_done_o (inject_done_context),
    .init_done_o   (init_done_context),
    .scrub_wrap_o  (scrub_wrap_context)
  );

  sgb_feature_unit u_feature_unit (
    .clk_i        (clk_i),
    .rst_ni       (rst_n),
    .fld_i        (fld_item),
    .fld_valid_i  (fld_valid),
    .fld_ready_o  (fld_ready),
    .rsp_i        (ctx_rsp),
    .rsp_valid_i  (ctx_rsp_valid),
    .rsp_ready_o  (ctx_rsp_ready),
    .wb_o         (ctx_wb),
    .wb_valid_o   (ctx_wb_valid),
    .token_o      (ctx_token),
    .token_valid_o(ctx_token_valid),
    .token_ready_i(ctx_token_ready),
    .eval_o       (eval_item),
    .eval_valid_o (eval_valid),
    .eval_ready_i (eval_ready),
    .busy_o       (busy_feature),
    .reg_req_i    (reg_req[REG_CLIENT_FEATURE]),
    .reg_rsp_o    (reg_rsp[REG_CLIENT_FEATURE]),
    .count_inc_o  (count_feature),
    .fault_o      (fault[FSRC_FEATURE]),
    .ecc_count_o  (ecc_count[FSRC_FEATURE]),
    .scrub_cfg_i  (scrub_cfg),
    .ecc_inject_i (ecc_inject),
    .inject_done_o(inject_done_feature),
    .init_done_o  (init_done_feature),
    .scrub_wrap_o (scrub_wrap_feature)
  );

  // ===========================================================================
  // Scoring
  // ===========================================================================

  sgb_tree_array #(
    .LANES(LANES)
  ) u_tree_array (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .eval_i          (eval_item),
    .eval_valid_i    (eval_valid),
    .eval_ready_o    (eval_ready),
    .slot_usable_i   (slot_usable),
    .prefetch_o      (prefetch),
    .leaf_slot_o     (leaf_slot),
    .leaf_idx_o      (leaf_idx),
    .token_o         (tree_token),
    .token_slot_o    (tree_token_slot),
    .token_valid_o   (tree_token_valid),
    .token_free_i    (tree_token_free),
    .node_req_i      (node_req),
    .node_req_ready_o(node_req_ready),
    .leaf_wait_i     (leaf_wait),
    .node_rsp_o      (node_rsp),
    .ue_event_o      (node_ue_event),
    .ue_slot_o       (node_ue_slot),
    .ue_pkt_id_o     (node_ue_pkt_id),
    .busy_o          (busy_tree),
    .count_inc_o     (count_tree),
    .fault_o         (fault[FSRC_TREE]),
    .ecc_count_o     (ecc_count[FSRC_TREE]),
    .scrub_cfg_i     (scrub_cfg),
    .ecc_inject_i    (ecc_inject),
    .inject_done_o   (inject_done_tree),
    .init_done_o     (init_done_tree),
    .scrub_wrap_o    (scrub_wrap_tree)
  );

  sgb_leaf_reduce #(
    .LANES(LANES)
  ) u_leaf_reduce (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .leaf_slot_i     (leaf_slot),
    .leaf_idx_i      (leaf_idx),
    .token_i         (tree_token),
    .token_valid_i   (tree_token_valid),
    .token_free_o    (tree_token_free),
    .score_o         (score),
    .leaf_req_i      (leaf_req),
    .leaf_req_ready_o(leaf_req_ready),
    .leaf_rsp_o      (leaf_rsp),
    .leaf_wait_o     (leaf_wait),
    .ue_event_o      (leaf_ue_event),
    .ue_slot_o       (leaf_ue_slot),
    .ue_pkt_id_o     (leaf_ue_pkt_id),
    .busy_o          (busy_leaf),
    .fault_o         (fault[FSRC_LEAF]),
    .ecc_count_o     (ecc_count[FSRC_LEAF]),
    .scrub_cfg_i     (scrub_cfg),
    .ecc_inject_i    (ecc_inject),
    .inject_done_o   (inject_done_leaf),
    .init_done_o     (init_done_leaf),
    .scrub_wrap_o    (scrub_wrap_leaf)
  );

  sgb_decision #(
    .INSTRUMENTS(INSTRUMENTS)
  ) u_decision (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .score_i          (score),
    .prefetch_i       (prefetch),
    .slot_usable_i    (slot_usable),
    .issue_suppress_i (count_tree[CNT_EVAL_SUPPRESSED_MODEL]),
    .m_axis_tdata_o   (m_axis_tdata_o),
    .m_axis_tkeep_o   (m_axis_tkeep_o),
    .m_axis_tvalid_o  (m_axis_tvalid_o),
    .m_axis_tlast_o   (m_axis_tlast_o),
    .m_axis_tready_i  (m_axis_tready_i),
    .busy_o           (busy_decision),
    .reg_req_i        (reg_req[REG_CLIENT_DECISION]),
    .reg_rsp_o        (reg_rsp[REG_CLIENT_DECISION]),
    .count_inc_o      (count_decision),
    .fault_o          (fault[FSRC_DECISION]),
    .ecc_count_o      (ecc_count[FSRC_DECISION]),
    .scrub_cfg_i      (scrub_cfg),
    .ecc_inject_i     (ecc_inject),
    .inject_done_o    (inject_done_decision),
    .init_done_o      (init_done_decision),
    .scrub_wrap_o     (scrub_wrap_decision)
  );

  // ===========================================================================
  // Collection
  // ===========================================================================

  // The decision unit counts the tree array's suppressions at issue with its own
  assign count_tree_rest = count_tree & ~(count_inc_t'(1) << CNT_EVAL_SUPPRESSED_MODEL);

  assign count_all = count_parser | count_buffer | count_framer | count_extractor
                   | count_context | count_feature | count_tree_rest | count_decision;

  assign inject_done = inject_done_parser | inject_done_buffer | inject_done_extractor
                     | inject_done_context | inject_done_feature | inject_done_tree
                     | inject_done_leaf | inject_done_decision;

  assign init_done_units = init_done_parser & init_done_extractor & init_done_context
                         & init_done_feature & init_done_tree & init_done_leaf
                         & init_done_decision;

  assign scrub_wrap = scrub_wrap_parser | scrub_wrap_extractor | scrub_wrap_context
                    | scrub_wrap_feature | scrub_wrap_tree | scrub_wrap_leaf
                    | scrub_wrap_decision;

  assign pipeline_busy = busy_parser | busy_buffer | busy_framer | busy_extractor
                       | busy_context | busy_feature | busy_tree | busy_leaf
                       | busy_decision;

  // ===========================================================================
  // Port assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // Outputs in reset
  `SGB_ASSERT_ALWAYS(s_axis_ready_low_in_reset, !rst_n |-> !s_axis_tready_o)
  `SGB_ASSERT_ALWAYS(m_axis_valid_low_in_reset, !rst_n |-> !m_axis_tvalid_o)
  `SGB_ASSERT_ALWAYS(axil_ready_low_in_reset,
                     !rst_n |-> !s_axil_awready_o && !s_axil_wready_o && !s_axil_arready_o)
  `SGB_ASSERT_ALWAYS(axil_response_low_in_reset, !rst_n |-> !s_axil_bvalid_o && !s_axil_rvalid_o)
  `SGB_ASSERT_ALWAYS(irq_low_in_reset, !rst_n |-> !irq_o)
  `SGB_ASSERT(s_axis_ready_out_of_reset, rst_n |-> s_axis_tready_o)

  // Record stream
  logic                   m_axis_stalled;
  logic [DATA_W+KEEP_W:0] m_axis_beat;

  assign m_axis_stalled = rst_n && m_axis_tvalid_o && !m_axis_tready_i;
  assign m_axis_beat    = {m_axis_tdata_o, m_axis_tkeep_o, m_axis_tlast_o};

  `SGB_ASSERT_KNOWN(m_axis_valid_known, m_axis_tvalid_o)
  `SGB_ASSERT(m_axis_beat_known, m_axis_tvalid_o |-> !$isunknown(m_axis_beat))
  `SGB_ASSERT(m_axis_keep_full, m_axis_tvalid_o |-> (m_axis_tkeep_o == '1))
  `SGB_ASSERT(m_axis_valid_held, m_axis_stalled |=> m_axis_tvalid_o)
  `SGB_ASSERT(m_axis_beat_stable, m_axis_stalled |=> $stable(m_axis_beat))

  // Host responses held until taken
  logic                  b_stalled;
  logic                  r_stalled;
  logic [REG_DATA_W+1:0] r_beat;

  assign b_stalled = rst_n && s_axil_bvalid_o && !s_axil_bready_i;
  assign r_stalled = rst_n && s_axil_rvalid_o && !s_axil_rready_i;
  assign r_beat    = {s_axil_rdata_o, s_axil_rresp_o};

  `SGB_ASSERT_KNOWN(axil_bvalid_known, s_axil_bvalid_o)
  `SGB_ASSERT_KNOWN(axil_rvalid_known, s_axil_rvalid_o)
  `SGB_ASSERT(axil_b_known, s_axil_bvalid_o |-> !$isunknown(s_axil_bresp_o))
  `SGB_ASSERT(axil_r_known, s_axil_rvalid_o |-> !$isunknown(r_beat))
  `SGB_ASSERT(axil_b_held, b_stalled |=> s_axil_bvalid_o)
  `SGB_ASSERT(axil_b_stable, b_stalled |=> $stable(s_axil_bresp_o))
  `SGB_ASSERT(axil_r_held, r_stalled |=> s_axil_rvalid_o)
  `SGB_ASSERT(axil_r_stable, r_stalled |=> $stable(r_beat))

  // Accepted requests without a response
  localparam int unsigned PENDING_W = 2;

  logic [PENDING_W-1:0] aw_pending_q;
  logic [PENDING_W-1:0] w_pending_q;
  logic [PENDING_W-1:0] ar_pending_q;
  logic                 aw_take;
  logic                 w_take;
  logic                 ar_take;
  logic                 b_take;
  logic                 r_take;

  assign aw_take = s_axil_awvalid_i && s_axil_awready_o;
  assign w_take  = s_axil_wvalid_i && s_axil_wready_o;
  assign ar_take = s_axil_arvalid_i && s_axil_arready_o;
  assign b_take  = s_axil_bvalid_o && s_axil_bready_i;
  assign r_take  = s_axil_rvalid_o && s_axil_rready_i;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      aw_pending_q <= '0;
      w_pending_q  <= '0;
      ar_pending_q <= '0;
    end else begin
      aw_pending_q <= aw_pending_q + PENDING_W'(aw_take) - PENDING_W'(b_take);
      w_pending_q  <= w_pending_q + PENDING_W'(w_take) - PENDING_W'(b_take);
      ar_pending_q <= ar_pending_q + PENDING_W'(ar_take) - PENDING_W'(r_take);
    end
  end

  `SGB_ASSERT(axil_b_after_request, s_axil_bvalid_o |-> (aw_pending_q != '0) && (w_pending_q != '0))
  `SGB_ASSERT(axil_r_after_request, s_axil_rvalid_o |-> (ar_pending_q != '0))
  `SGB_ASSERT(axil_one_write_at_a_time, (aw_pending_q <= 2'd1) && (w_pending_q <= 2'd1))
  `SGB_ASSERT(axil_one_read_at_a_time, ar_pending_q <= 2'd1)

  // Model slots in flight
  logic eval_entering;

  assign eval_entering = eval_valid && eval_ready && !eval_item.is_token;

  `SGB_ASSERT(idle_slots_free, !pipeline_busy |-> slot_busy == '0)
  `SGB_ASSERT(evaluation_slot_busy, eval_entering |-> slot_busy[eval_item.etag.tag.model_slot])
  `SGB_ASSERT(leaf_slot_busy, leaf_slot.valid |-> slot_busy[leaf_slot.model_slot])
`endif

endmodule
