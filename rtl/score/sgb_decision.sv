// =============================================================================
// sgb_decision.sv : thresholds, signal records, confirm and retract
// =============================================================================

module sgb_decision
  import sgb_pkg::*;
#(
  parameter int unsigned INSTRUMENTS = 1024
) (
  input logic clk_i,
  input logic rst_ni,

  input score_t        score_i,
  input thr_prefetch_t prefetch_i,
  input logic    [1:0] slot_usable_i,
  input logic          issue_suppress_i,

  output logic [DATA_W-1:0] m_axis_tdata_o,
  output logic [KEEP_W-1:0] m_axis_tkeep_o,
  output logic              m_axis_tvalid_o,
  output logic              m_axis_tlast_o,
  input  logic              m_axis_tready_i,

  output logic                     busy_o,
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
  // Sizes and register offsets
  // ===========================================================================

  localparam int unsigned ADDR_W = $clog2(INSTRUMENTS);
  localparam int unsigned THR_W = 2 * FP_W;
  localparam int unsigned CODE_W = THR_W + secded_check_w(THR_W);
  localparam int unsigned PENDING = 8;
  localparam int unsigned PENDING_W = 1 + THR_W;
  localparam int unsigned OCC_W = $clog2(OUT_FIFO_RECORDS + 1);

  localparam logic [7:0] OFF_THR_UPPER = 8'h00;
  localparam logic [7:0] OFF_THR_LOWER = 8'h04;
  localparam logic [7:0] OFF_THR_INSTR = 8'h08;
  localparam logic [7:0] OFF_OUT_STATUS = 8'h0C;
  localparam logic [7:0] OFF_THR_READ_UPPER = 8'h10;
  localparam logic [7:0] OFF_THR_READ_LOWER = 8'h14;

  // Stored pair {LOWER, UPPER}, and the pair that never signals
  localparam logic [THR_W-1:0] SAFE_PAIR = {FP_NEG_INF, FP_POS_INF};

  localparam logic [ADDR_W-1:0] LAST_INSTR = ADDR_W'(INSTRUMENTS - 1);

  // ===========================================================================
  // Quiet IEEE comparison
  // ===========================================================================

  function automatic logic is_nan(logic [FP_W-2:0] magnitude);
    return (magnitude[30:23] == 8'hFF) && (magnitude[22:0] != '0);
  endfunction

  function automatic logic fp_less(fp32_t a, fp32_t b);
    logic result;
    unique case ({
      a[31], b[31]
    })
      2'b00:   result = a[30:0] < b[30:0];
      2'b11:   result = a[30:0] > b[30:0];
      2'b10:   result = 1'b1;
      default: result = 1'b0;
    endcase
    // Unordered, and +0 against -0
    if (is_nan(a[30:0]) || is_nan(b[30:0]) || ((a[30:0] == '0) && (b[30:0] == '0))) begin
      result = 1'b0;
    end
    return result;
  endfunction

  // ===========================================================================
  // Threshold RAM port
  // ===========================================================================

  logic              init_done_q;
  logic [ADDR_W-1:0] init_addr_q;

  // Host operation waiting for the port
  logic              host_pending_q;
  logic              host_write_q;
  logic [ADDR_W-1:0] host_addr_q;
  logic [ THR_W-1:0] host_data;
  logic              host_go;

  // Write-back of a corrected pair or rewrite of the safe pair
  logic              fix_valid_q;
  logic [ADDR_W-1:0] fix_addr_q;
  logic [ THR_W-1:0] fix_data_q;
  logic              fix_go;

  logic              scrub_idle;
  logic              scrub_go;
  logic [ADDR_W-1:0] scrub_addr;
  logic              scrub_wrap;

  logic              port_req;
  logic              port_we;
  logic [ADDR_W-1:0] port_addr;
  logic [ THR_W-1:0] port_wdata;
  logic [CODE_W-1:0] port_code;
  logic [CODE_W-1:0] port_code_injected;
  logic [CODE_W-1:0] ram_rdata;
  logic              thr_inject_done;

  // The prefetch never waits. Host, repair and scrub take the cycles between.
  assign host_go    = init_done_q && host_pending_q && !prefetch_i.valid;
  assign fix_go     = init_done_q && fix_valid_q && !prefetch_i.valid && !host_pending_q;
  assign scrub_idle = init_done_q && !prefetch_i.valid && !host_pending_q && !fix_valid_q;

  always_comb begin
    port_req   = 1'b1;
    port_we    = 1'b0;
    port_addr  = scrub_addr;
    port_wdata = SAFE_PAIR;
    if (!init_done_q) begin
      port_we   = 1'b1;
      port_addr = init_addr_q;
    end else if (prefetch_i.valid) begin
      port_addr = ADDR_W'(prefetch_i.instrument);
    end else if (host_go) begin
      port_we    = host_write_q;
      port_addr  = host_addr_q;
      port_wdata = host_data;
    end else if (fix_go) begin
      port_we    = 1'b1;
      port_addr  = fix_addr_q;
      port_wdata = fix_data_q;
    end else begin
      port_req = scrub_go;
    end
  end

  sgb_scrub_walker #(
    .DEPTH(INSTRUMENTS)
  ) u_scrub_walker (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .cfg_i (scrub_cfg_i),
    .idle_i(scrub_idle),
    .req_o (scrub_go),
    .addr_o(scrub_addr),
    .wrap_o(scrub_wrap)
  );

  // Registered, so that a unit's port arbitration does not reach the error manager
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_wrap_o <= '0;
    end else begin
      scrub_wrap_o <= ARRAYS'(scrub_wrap) << ARR_THRESHOLD;
    end
  end

  sgb_secded_enc #(
    .DATA_W(THR_W)
  ) u_enc (
    .data_i(port_wdata),
    .code_o(port_code)
  );

  sgb_ecc_inject #(
    .CODE_W(CODE_W),
    .ARRAY (ARR_THRESHOLD)
  ) u_inject (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .inject_i(ecc_inject_i),
    .write_i (port_req && port_we),
    .code_i  (port_code),
    .code_o  (port_code_injected),
    .done_o  (thr_inject_done)
  );

  sgb_ram_1rw #(
    .WIDTH(CODE_W),
    .DEPTH(INSTRUMENTS)
  ) u_thresholds (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .req_i  (port_req),
    .we_i   (port_we),
    .addr_i (port_addr),
    .wdata_i(port_code_injected),
    .rdata_o(ram_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
      init_addr_q <= '0;
    end else if (!init_done_q) begin
      init_addr_q <= init_addr_q + 1'b1;
      if (init_addr_q == LAST_INSTR) begin
        init_done_q <= 1'b1;
      end
    end
  end

  assign init_done_o = init_done_q;

  // ===========================================================================
  // Read check
  // ===========================================================================

  thr_read_e              read_kind_q;
  logic      [ADDR_W-1:0] read_addr_q;
  pkt_id_t                read_pkt_q;
  pkt_id_t                read_fault_pkt;
  logic      [ THR_W-1:0] read_pair;
  logic                   read_ce_raw;
  logic                   read_ue_raw;
  logic                   read_ce;
  logic                   read_ue;
  logic      [ THR_W-1:0] checked_pair;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_kind_q <= THR_READ_NONE;
    end else if (!init_done_q || (port_req && port_we)) begin
      read_kind_q <= THR_READ_NONE;
    end else if (prefetch_i.valid) begin
      read_kind_q <= THR_READ_PREFETCH;
    end else if (host_go) begin
      read_kind_q <= THR_READ_HOST;
    end else if (scrub_go) begin
      read_kind_q <= THR_READ_SCRUB;
    end else begin
      read_kind_q <= THR_READ_NONE;
    end
  end

  always_ff @(posedge clk_i) begin
    read_addr_q <= port_addr;
    read_pkt_q  <= prefetch_i.pkt_id;
  end

  sgb_secded_dec #(
    .DATA_W(THR_W)
  ) u_dec (
    .code_i(ram_rdata),
    .data_o(read_pair),
    .ce_o  (read_ce_raw),
    .ue_o  (read_ue_raw)
  );

  assign read_ce      = (read_kind_q != THR_READ_NONE) && read_ce_raw;
  assign read_ue      = (read_kind_q != THR_READ_NONE) && read_ue_raw;
  assign checked_pair = read_ue_raw ? SAFE_PAIR : read_pair;

  // A host commit to the same pair between the read and the repair wins
  logic host_commit;
  logic fix_load;
  logic fix_clash;

  assign host_commit = host_go && host_write_q;
  assign fix_clash = host_commit && (host_addr_q == fix_addr_q);
  assign fix_load    = (read_ce || read_ue) && !(host_commit && (host_addr_q == read_addr_q))
                       && (!fix_valid_q || fix_go || fix_clash);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fix_valid_q <= 1'b0;
    end else if (fix_load) begin
      fix_valid_q <= 1'b1;
    end else if (fix_go || fix_clash) begin
      fix_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fix_load) begin
      fix_addr_q <= read_addr_q;
      fix_data_q <= checked_pair;
    end
  end

  // ===========================================================================
  // Pairs in flight
  // ===========================================================================

  // One entry per issued evaluation, taken by its score in the same order
  logic  [        PENDING_W-1:0] pending_in;
  logic  [        PENDING_W-1:0] pending_head;
  logic                          pending_valid;
  logic                          pending_ready;
  logic                          pending_pop;
  logic  [$clog2(PENDING+1)-1:0] pending_count;

  logic                          head_ue;
  fp32_t                         head_upper;
  fp32_t                         head_lower;

  assign pending_in                        = {read_ue, checked_pair};
  assign {head_ue, head_lower, head_upper} = pending_head;

  sgb_fifo #(
    .WIDTH(PENDING_W),
    .DEPTH(PENDING)
  ) u_pending (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_i       (pending_in),
    .in_valid_i (read_kind_q == THR_READ_PREFETCH),
    .in_ready_o (pending_ready),
    .out_o      (pending_head),
    .out_valid_o(pending_valid),
    .out_ready_i(pending_pop),
    .count_o    (pending_count)
  );

  // ===========================================================================
  // Signal rule and admission
  // ===========================================================================

  logic             is_score;
  logic             is_token;
  logic             suppressed_ecc;
  logic             stale_slot;
  logic             suppressed;
  logic [      1:0] poisoned_q;
  logic [      1:0] usable_q;
  logic             nan_score;
  logic             high;
  logic             low;
  logic             signal;
  logic             admit;
  logic             close;
  logic [OCC_W-1:0] occupancy;
  logic [  OCC_W:0] room;

  logic             open_q;
  logic [      7:0] signal_count_q;
  logic             dropped_q;

  assign is_score = score_i.valid && !score_i.is_token;
  assign is_token = score_i.valid && score_i.is_token;
  assign pending_pop = is_score;

  assign suppressed_ecc = score_i.ue || head_ue;
  assign stale_slot = poisoned_q[score_i.etag.tag.model_slot];
  assign suppressed = suppressed_ecc || stale_slot;
  assign nan_score = is_nan(score_i.score[30:0]);
  assign high = fp_less(head_upper, score_i.score);
  assign low = !high && fp_less(score_i.score, head_lower);
  assign signal = is_score && !suppressed && (high || low);

  // Free entries beyond the one held for the open packet's confirm or retract
  assign room = (OCC_W + 1)'(OUT_FIFO_RECORDS) - (OCC_W + 1)'(occupancy) - (OCC_W + 1)'(open_q);
  assign admit = signal && (room >= (open_q ? (OCC_W + 1)'(1) : (OCC_W + 1)'(2)));
  assign close = is_token && open_q;

  // ===========================================================================
  // Slots lost in flight
  // ===========================================================================

  // The tree array checks a slot only when an evaluation starts, so the
  // evaluations that started before an earlier one found an uncorrectable node
  // or leaf word are suppressed here, in score order. The mark stays until the
  // slot is verified again, which a walk does only after its evaluations have
  // all left the tree array.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      poisoned_q <= '0;
      usable_q   <= '0;
    end else begin
      usable_q <= slot_usable_i;
      for (int m = 0; m < 2; m++) begin
        if (is_score && score_i.ue && (score_i.etag.tag.model_slot == 1'(m))) begin
          poisoned_q[m] <= 1'b1;
        end else if (slot_usable_i[m] && !usable_q[m]) begin
          poisoned_q[m] <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Records
  // ===========================================================================

  record_beat0_t                                beat0;
  signal_beat1_t                                beat1;
  logic          [RECORD_BEATS-1:0][DATA_W-1:0] record;

  always_comb begin
    beat0         = '0;
    beat1         = '0;
    beat0.dropped = dropped_q;
    if (close) begin
      beat0.kind   = score_i.token.commit ? REC_CONFIRM : REC_RETRACT;
      beat0.pkt_id = score_i.token.pkt_id;
      beat1.score  = FP_W'(signal_count_q);
    end else begin
      beat0.kind       = REC_SIGNAL;
      beat0.pkt_id     = score_i.etag.tag.pkt_id;
      beat0.msg_idx    = score_i.etag.tag.msg_idx;
      beat0.flags      = score_i.flags;
      beat0.model_slot = score_i.etag.tag.model_slot;
      beat0.side       = !high;
      beat1.score      = score_i.score;
      beat1.symbol     = score_i.etag.symbol;
      beat1.instrument = score_i.etag.instrument;
    end
    record = {DATA_W'(beat1), DATA_W'(beat0)};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q         <= 1'b0;
      signal_count_q <= '0;
      dropped_q      <= 1'b0;
    end else begin
      if (admit) begin
        open_q         <= 1'b1;
        signal_count_q <= signal_count_q + 1'b1;
      end else if (close) begin
        open_q         <= 1'b0;
        signal_count_q <= '0;
      end
      if (admit || close) begin
        dropped_q <= 1'b0;
      end else if (signal) begin
        dropped_q <= 1'b1;
      end
    end
  end

  logic    [            RECORD_BEATS-1:0] out_ce_beats;
  logic    [            RECORD_BEATS-1:0] out_ue_beats;
  logic                                   out_ce;
  logic                                   out_ue;
  logic    [$clog2(OUT_FIFO_RECORDS)-1:0] out_entry;
  pkt_id_t                                out_pkt_id;
  logic                                   out_inject_done;

  sgb_output_fifo u_output_fifo (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .record_i       (record),
    .record_valid_i (admit || close),
    .occupancy_o    (occupancy),
    .m_axis_tdata_o (m_axis_tdata_o),
    .m_axis_tkeep_o (m_axis_tkeep_o),
    .m_axis_tvalid_o(m_axis_tvalid_o),
    .m_axis_tlast_o (m_axis_tlast_o),
    .m_axis_tready_i(m_axis_tready_i),
    .ecc_inject_i   (ecc_inject_i),
    .inject_done_o  (out_inject_done),
    .ecc_ce_o       (out_ce_beats),
    .ecc_ue_o       (out_ue_beats),
    .ecc_entry_o    (out_entry),
    .ecc_pkt_id_o   (out_pkt_id)
  );

  assign inject_done_o = thr_inject_done || out_inject_done;
  assign out_ce        = |out_ce_beats;
  assign out_ue        = |out_ue_beats;

  // ===========================================================================
  // Counters and faults
  // ===========================================================================

  localparam int unsigned OWED_W = 4;

  count_inc_t              count_inc;
  logic       [OWED_W-1:0] model_events;
  logic       [OWED_W-1:0] model_owed_q;

  always_comb begin
    count_inc                                = '0;
    count_inc[int'(CNT_SIGNALS)]             = admit;
    count_inc[int'(CNT_RECORDS_DROPPED)]     = signal && !admit;
    count_inc[int'(CNT_CONFIRMS)]            = close && score_i.token.commit;
    count_inc[int'(CNT_RETRACTS)]            = close && !score_i.token.commit;
    count_inc[int'(CNT_NAN_SCORES)]          = is_score && !suppressed && nan_score;
    count_inc[int'(CNT_EVAL_SUPPRESSED_ECC)] = is_score && suppressed_ecc;
    count_inc[int'(CNT_EVAL_SUPPRESSED_MODEL)] = model_events != '0;
  end

  // The tree array's suppressions at issue are counted here beside those of
  // scores. A counter takes one step per cycle, so a suppression that meets
  // another waits in model_owed_q.
  assign model_events = OWED_W'(issue_suppress_i)
                        + OWED_W'(is_score && !suppressed_ecc && stale_slot) + model_owed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_owed_q <= '0;
    end else begin
      model_owed_q <= model_events - OWED_W'(model_events != '0);
    end
  end

  // Registered, so that the threshold compare does not reach the statistics
  // counters in the register file
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_inc_o <= '0;
    end else begin
      count_inc_o <= count_inc;
    end
  end

  // A host or scrub read names no packet
  assign read_fault_pkt = (read_kind_q == THR_READ_PREFETCH) ? read_pkt_q : '0;

  // One record is one codeword per beat
  logic [ECC_COUNT_W-1:0] out_ce_count;
  logic [ECC_COUNT_W-1:0] out_ue_count;

  always_comb begin
    out_ce_count = '0;
    out_ue_count = '0;
    for (int b = 0; b < RECORD_BEATS; b++) begin
      out_ce_count = out_ce_count + ECC_COUNT_W'(out_ce_beats[b]);
      out_ue_count = out_ue_count + ECC_COUNT_W'(out_ue_beats[b]);
    end
  end

  // Threshold uncorrectable, output full, record uncorrectable, then the
  // corrected words in the same order. Every checked word is counted.
  fault_t fault_d;

  always_comb begin
    fault_d = '0;
    if (read_ue) begin
      fault_d.valid  = 1'b1;
      fault_d.code   = FAULT_ECC_UNCORRECTED;
      fault_d.array  = FAULT_ARRAY_W'(ARR_THRESHOLD);
      fault_d.index  = FAULT_INDEX_W'(read_addr_q);
      fault_d.pkt_id = read_fault_pkt;
    end else if (signal && !admit) begin
      fault_d.valid  = 1'b1;
      fault_d.code   = FAULT_OUTPUT_FULL;
      fault_d.index  = FAULT_INDEX_W'(score_i.etag.instrument);
      fault_d.pkt_id = score_i.etag.tag.pkt_id;
    end else if (out_ue) begin
      fault_d.valid  = 1'b1;
      fault_d.code   = FAULT_ECC_UNCORRECTED;
      fault_d.array  = FAULT_ARRAY_W'(ARR_OUT_FIFO);
      fault_d.index  = FAULT_INDEX_W'(out_entry);
      fault_d.pkt_id = out_pkt_id;
    end else if (read_ce) begin
      fault_d.valid  = 1'b1;
      fault_d.code   = FAULT_ECC_CORRECTED;
      fault_d.array  = FAULT_ARRAY_W'(ARR_THRESHOLD);
      fault_d.index  = FAULT_INDEX_W'(read_addr_q);
      fault_d.pkt_id = read_fault_pkt;
    end else if (out_ce) begin
      fault_d.valid  = 1'b1;
      fault_d.code   = FAULT_ECC_CORRECTED;
      fault_d.array  = FAULT_ARRAY_W'(ARR_OUT_FIFO);
      fault_d.index  = FAULT_INDEX_W'(out_entry);
      fault_d.pkt_id = out_pkt_id;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_o     <= '0;
      ecc_count_o <= '0;
    end else begin
      fault_o                                <= fault_d;
      ecc_count_o[ARR_THRESHOLD].corrected   <= ECC_COUNT_W'(read_ce);
      ecc_count_o[ARR_THRESHOLD].uncorrected <= ECC_COUNT_W'(read_ue);
      ecc_count_o[ARR_OUT_FIFO].corrected    <= out_ce_count;
      ecc_count_o[ARR_OUT_FIFO].uncorrected  <= out_ue_count;
    end
  end

  // The registered count increments keep the unit busy until they reach the counters
  assign busy_o = (pending_count != '0) || (read_kind_q == THR_READ_PREFETCH) || prefetch_i.valid
                  || score_i.valid || (count_inc_o != '0) || (model_owed_q != '0);

  // ===========================================================================
  // Registers
  // ===========================================================================

  fp32_t          upper_q;
  fp32_t          lower_q;
  instr_t         instr_q;
  fp32_t          read_upper_q;
  fp32_t          read_lower_q;
  reg_rsp_t       rsp_q;
  logic           reg_idle;
  logic           reg_new;
  logic     [7:0] offset;

  assign offset    = reg_req_i.addr[7:0];
  assign reg_idle  = !host_pending_q && !rsp_q.ready && (read_kind_q != THR_READ_HOST);
  assign reg_new   = reg_req_i.valid && reg_idle;
  assign host_data = {lower_q, upper_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upper_q        <= FP_POS_INF;
      lower_q        <= FP_NEG_INF;
      instr_q        <= '0;
      read_upper_q   <= '0;
      read_lower_q   <= '0;
      host_pending_q <= 1'b0;
      host_write_q   <= 1'b0;
      host_addr_q    <= '0;
      rsp_q          <= '0;
    end else begin
      rsp_q <= '0;

      if (reg_new) begin
        unique case (offset)
          OFF_THR_UPPER: begin
            rsp_q.ready <= 1'b1;
            rsp_q.rdata <= upper_q;
            if (reg_req_i.write) begin
              upper_q <= reg_req_i.wdata;
            end
          end
          OFF_THR_LOWER: begin
            rsp_q.ready <= 1'b1;
            rsp_q.rdata <= lower_q;
            if (reg_req_i.write) begin
              lower_q <= reg_req_i.wdata;
            end
          end
          // A write with READ set only selects the instrument and reads it back
          OFF_THR_INSTR: begin
            if (reg_req_i.write && (32'(reg_req_i.wdata[INSTR_W-1:0]) >= INSTRUMENTS)) begin
              rsp_q.ready <= 1'b1;
              rsp_q.error <= 1'b1;
            end else begin
              host_pending_q <= 1'b1;
              host_write_q   <= reg_req_i.write && !reg_req_i.wdata[REG_DATA_W-1];
              if (reg_req_i.write) begin
                instr_q     <= reg_req_i.wdata[INSTR_W-1:0];
                host_addr_q <= ADDR_W'(reg_req_i.wdata[INSTR_W-1:0]);
              end else begin
                host_addr_q <= ADDR_W'(instr_q);
              end
            end
          end
          OFF_OUT_STATUS: begin
            rsp_q.ready <= 1'b1;
            rsp_q.error <= reg_req_i.write;
            rsp_q.rdata <= REG_DATA_W'({6'(open_q), 2'b00, occupancy});
          end
          OFF_THR_READ_UPPER: begin
            rsp_q.ready <= 1'b1;
            rsp_q.error <= reg_req_i.write;
            rsp_q.rdata <= read_upper_q;
          end
          OFF_THR_READ_LOWER: begin
            rsp_q.ready <= 1'b1;
            rsp_q.error <= reg_req_i.write;
            rsp_q.rdata <= read_lower_q;
          end
          default: begin
            rsp_q.ready <= 1'b1;
            rsp_q.error <= reg_req_i.write;
          end
        endcase
      end

      // A commit answers once written, a readback once checked
      if (host_go) begin
        host_pending_q <= 1'b0;
        if (host_write_q) begin
          rsp_q.ready <= 1'b1;
          rsp_q.rdata <= REG_DATA_W'(instr_q);
        end
      end
      if (read_kind_q == THR_READ_HOST) begin
        read_upper_q <= checked_pair[FP_W-1:0];
        read_lower_q <= checked_pair[THR_W-1:FP_W];
        rsp_q.ready  <= 1'b1;
        rsp_q.rdata  <= REG_DATA_W'(instr_q);
      end
    end
  end

  assign reg_rsp_o = rsp_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SGB_ASSERT(reserve_bound, 32'(occupancy) + 32'(open_q) <= OUT_FIFO_RECORDS)
  `SGB_ASSERT(pair_waits_for_score, is_score |-> pending_valid)
  `SGB_ASSERT(no_prefetch_before_init, prefetch_i.valid |-> init_done_q)
  `SGB_ASSERT(prefetch_in_range, prefetch_i.valid |-> 32'(prefetch_i.instrument) < INSTRUMENTS)
  `SGB_ASSERT(response_one_cycle, rsp_q.ready |=> !rsp_q.ready)
  `SGB_ASSERT(ready_only_for_request, rsp_q.ready |-> reg_req_i.valid)
  `SGB_ASSERT(confirm_always_fits, close |-> 32'(occupancy) < OUT_FIFO_RECORDS)
  `SGB_ASSERT(model_owed_bounded, model_owed_q < OWED_W'(8))
  `SGB_ASSERT_KNOWN(score_valid_known, score_i.valid)
  `SGB_ASSERT_KNOWN(prefetch_valid_known, prefetch_i.valid)
  `SGB_ASSERT_KNOWN(reg_valid_known, reg_req_i.valid)

`ifndef SYNTHESIS
  // Packet of the open signals and of the last token
  pkt_id_t open_pkt_q;
  logic    token_seen_q;
  pkt_id_t token_pkt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_pkt_q   <= '0;
      token_seen_q <= 1'b0;
      token_pkt_q  <= '0;
    end else begin
      if (admit) begin
        open_pkt_q <= score_i.etag.tag.pkt_id;
      end
      if (is_token) begin
        token_seen_q <= 1'b1;
        token_pkt_q  <= score_i.token.pkt_id;
      end
    end
  end

  `SGB_ASSERT(no_score_after_token,
              is_score && token_seen_q |-> score_i.etag.tag.pkt_id != token_pkt_q)
  `SGB_ASSERT(score_of_open_packet, is_score && open_q |-> score_i.etag.tag.pkt_id == open_pkt_q)
  `SGB_ASSERT(token_of_open_packet, close |-> score_i.token.pkt_id == open_pkt_q)

  // Instrument of every pair in flight, queued beside the pairs
  instr_t                         pending_instr;
  logic                           pending_instr_valid;
  logic                           pending_instr_ready;
  logic   [$clog2(PENDING+1)-1:0] pending_instr_count;

  sgb_fifo #(
    .WIDTH(INSTR_W),
    .DEPTH(PENDING)
  ) u_pending_instr (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_i       (instr_t'(read_addr_q)),
    .in_valid_i (read_kind_q == THR_READ_PREFETCH),
    .in_ready_o (pending_instr_ready),
    .out_o      (pending_instr),
    .out_valid_o(pending_instr_valid),
    .out_ready_i(pending_pop),
    .count_o    (pending_instr_count)
  );

  `SGB_ASSERT(pending_room,
              read_kind_q == THR_READ_PREFETCH |-> pending_ready && pending_instr_ready)
  `SGB_ASSERT(instruments_beside_pairs, pending_instr_count == pending_count)
  `SGB_ASSERT(pair_matches_score,
              is_score |-> pending_instr_valid && (pending_instr == score_i.etag.instrument))
`endif

endmodule
