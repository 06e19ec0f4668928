// =============================================================================
// tb_context.sv : context manager unit testbench
// =============================================================================

module tb_context;

  import sgb_pkg::*;

  localparam int unsigned INSTRUMENTS = 256;
  localparam int unsigned WB_DELAY = 6;
  localparam int unsigned STALL_LIMIT = 20000;

  localparam logic [REG_ADDR_W-1:0] SYMBOL_INDEX = REG_BASE_CONTEXT + 16'h00;
  localparam logic [REG_ADDR_W-1:0] SYMBOL_ENTRY = REG_BASE_CONTEXT + 16'h04;
  localparam logic [REG_ADDR_W-1:0] STATE_VALID = REG_BASE_CONTEXT + 16'h10;
  localparam logic [REG_ADDR_W-1:0] STATE_EPOCH = REG_BASE_CONTEXT + 16'h14;
  localparam logic [REG_ADDR_W-1:0] STATE_WORD = REG_BASE_CONTEXT + 16'h40;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic                     clk;
  logic                     rst_n;

  sym_req_t                 sym;
  logic                     sym_valid;
  logic                     sym_ready;
  ctx_rsp_t                 rsp;
  logic                     rsp_valid;
  logic                     rsp_ready;
  ctx_wb_t                  wb;
  logic                     wb_valid;
  ctx_token_t               token;
  logic                     token_valid;
  logic                     token_ready;
  gap_declare_t             gap_declare;
  ecc_counts_t              ecc_count;
  logic                     host_op_done;
  logic                     busy;
  reg_req_t                 reg_req;
  reg_rsp_t                 reg_rsp;
  count_inc_t               count_inc;
  fault_t                   fault;
  scrub_cfg_t               scrub_cfg;
  ecc_inject_t              ecc_inject;
  logic                     inject_done;
  logic                     init_done;
  logic        [ARRAYS-1:0] scrub_wrap;

  initial clk = 1'b0;
  always #5 clk = !clk;

  // The testbench drives at the falling edge and samples one unit before the
  // rising edge, so no process races the design or another process.
  task automatic drive_point();
    @(negedge clk);
  endtask

  task automatic sample_point();
    int unsigned wait_time;
    wait_time = 32'((64'd14 - $time % 64'd10) % 64'd10);
    if (wait_time == 0) begin
      wait_time = 10;
    end
    #(wait_time);
  endtask

  sgb_context_mgr #(
      .INSTRUMENTS(INSTRUMENTS)
  ) dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .sym_i         (sym),
      .sym_valid_i   (sym_valid),
      .sym_ready_o   (sym_ready),
      .rsp_o         (rsp),
      .rsp_valid_o   (rsp_valid),
      .rsp_ready_i   (rsp_ready),
      .wb_i          (wb),
      .wb_valid_i    (wb_valid),
      .token_i       (token),
      .token_valid_i (token_valid),
      .token_ready_o (token_ready),
      .gap_declare_o (gap_declare),
      .host_op_done_o(host_op_done),
      .busy_o        (busy),
      .reg_req_i     (reg_req),
      .reg_rsp_o     (reg_rsp),
      .count_inc_o   (count_inc),
      .fault_o       (fault),
      .ecc_count_o   (ecc_count),
      .scrub_cfg_i   (scrub_cfg),
      .ecc_inject_i  (ecc_inject),
      .inject_done_o (inject_done),
      .init_done_o   (init_done),
      .scrub_wrap_o  (scrub_wrap)
  );

  // ===========================================================================
  // Bookkeeping
  // ===========================================================================

  typedef enum int {
    ITEM_MESSAGE,
    ITEM_CLEAR,
    ITEM_READ,
    ITEM_PACKET_END
  } item_e;

  typedef struct {
    item_e       kind;
    logic [31:0] symbol;
    ctx_token_t  token;
    logic        has_window;
    logic        window_result;
    context_t    window;
  } fu_item_t;

  typedef struct {
    int unsigned due;
    ctx_wb_t     wb;
  } pending_wb_t;

  fu_item_t    fu_queue        [$];
  fault_t      fault_queue     [$];
  int unsigned group_wait_cycles = 0;
  int unsigned injections_done;

  function automatic fu_item_t empty_item();
    fu_item_t item;
    item.kind       = ITEM_MESSAGE;
    item.symbol     = '0;
    item.token      = '0;
    item.has_window    = 1'b0;
    item.window_result = 1'b0;
    item.window        = '0;
    return item;
  endfunction
  pending_wb_t wb_queue       [$];
  int unsigned cycle;
  int unsigned last_progress;
  int unsigned reads_seen;
  int unsigned writes_seen;
  int unsigned unknown_seen;
  int unsigned mismatch_seen;
  int unsigned responses_seen;
  int unsigned errors;
  int          expect_fd;
  bit          stimulus_done;
  bit          random_holds;
  bit          rate_check;
  int unsigned rate_stalls;
  int unsigned fu_spacing;
  gap_declare_t gap_queue[$];
  int unsigned gap_declares_seen;
  int unsigned ecc_seen[ARRAYS][2];
  int unsigned retry_ring_full;
  int unsigned retry_tracker_full;
  int unsigned retry_map_drain;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (dut.u_ring.groups_full && !dut.u_ring.group_open_q) group_wait_cycles <= group_wait_cycles + 1;
    if (rst_n) begin
      reads_seen    <= reads_seen + 32'(count_inc[CNT_STATE_READS]);
      writes_seen   <= writes_seen + 32'(count_inc[CNT_STATE_WRITES]);
      unknown_seen  <= unknown_seen + 32'(count_inc[CNT_MSG_UNKNOWN_SYMBOL]);
      mismatch_seen <= mismatch_seen + 32'(count_inc[CNT_MSG_PARTITION_MISMATCH]);
      if (fault.valid) begin
        if ($test$plusargs("trace")) begin
          $display("%0d fault code %0h array %0d index %0d", cycle, fault.code, fault.array,
                   fault.index);
        end
        if (fault_queue.size() == 0) begin
          $error("unexpected fault code %0h array %0d index %0d", fault.code, fault.array,
                 fault.index);
          errors <= errors + 1;
        end else begin
          if (fault.code != fault_queue[0].code || fault.array != fault_queue[0].array
              || fault.index != fault_queue[0].index || fault.pkt_id != fault_queue[0].pkt_id) begin
            $error("fault code %0h array %0d index %0d packet %0h, expected %0h %0d %0d %0h",
                   fault.code, fault.array, fault.index, fault.pkt_id, fault_queue[0].code,
                   fault_queue[0].array, fault_queue[0].index, fault_queue[0].pkt_id);
            errors <= errors + 1;
          end
          void'(fault_queue.pop_front());
        end
      end
      if (gap_declare.valid) begin
        gap_declares_seen <= gap_declares_seen + 1;
        if (gap_queue.size() == 0) begin
          $error("unexpected gap declare partition %0d packet %0h", gap_declare.partition,
                 gap_declare.pkt_id);
          errors <= errors + 1;
        end else begin
          if (gap_declare != gap_queue[0]) begin
            $error("gap declare partition %0d packet %0h, expected %0d %0h",
                   gap_declare.partition, gap_declare.pkt_id, gap_queue[0].partition,
                   gap_queue[0].pkt_id);
            errors <= errors + 1;
          end
          void'(gap_queue.pop_front());
        end
      end
      for (int unsigned a = 0; a < ARRAYS; a++) begin
        ecc_seen[a][0] <= ecc_seen[a][0] + 32'(ecc_count[a].corrected);
        ecc_seen[a][1] <= ecc_seen[a][1] + 32'(ecc_count[a].uncorrected);
      end

      // Retries of the resolve slot, by cause
      if (dut.u_lookup.look_phase_q == sgb_context_pkg::LOOK_RESOLVE && !dut.u_lookup.look_skip_q
          && !dut.u_lookup.resolve_ok) begin
        if (dut.ring_full && dut.u_lookup.need_alloc) begin
          retry_ring_full <= retry_ring_full + 1;
        end
        if (32'(dut.u_lookup.track_count_q) >= 4) begin
          retry_tracker_full <= retry_tracker_full + 1;
        end
        if (dut.u_lookup.map_bad && !dut.ring_drained) begin
          retry_map_drain <= retry_map_drain + 1;
        end
      end

      if (inject_done) begin
        injections_done <= injections_done + 1;
        if ($test$plusargs("trace")) begin
          $display("%0d injection applied", cycle);
        end
      end
      if ((sym_valid && sym_ready) || (rsp_valid && rsp_ready) || wb_valid
          || (token_valid && token_ready)) begin
        last_progress <= cycle;
      end
    end
  end

  // Transfer trace with +trace
  always @(negedge clk) begin
    #4;
    if (rst_n && $test$plusargs("trace")) begin
      if (sym_valid && sym_ready) begin
        $display("%0d sym %0h host %b tok %0d", cycle, sym.symbol, sym.host, sym.token_seq);
      end
      if (rsp_valid && rsp_ready) begin
        $display("%0d rsp skip %b inst %0d same %b id %0d", cycle, rsp.skip, rsp.instrument,
                 rsp.same_as_prev, rsp.ctx_id);
      end
      if (wb_valid) begin
        $display("%0d wb id %0d inst %0d mod %b", cycle, wb.ctx_id, wb.instrument, wb.modified);
      end
      if (token_valid && token_ready) begin
        $display("%0d token commit %b", cycle, token.commit);
      end
    end
  end

  always @(negedge clk) begin
    #4;
    if (rst_n && $test$plusargs("trace") && dut.u_lookup.accept) begin
      $display("%0d accept %0h tok %0d", cycle, sym.symbol, sym.token_seq);
    end
  end

  // Watchdog
  always @(posedge clk) begin
    if (rst_n && cycle - last_progress > STALL_LIMIT && !stimulus_done) begin
      $fatal(1, "no progress for %0d cycles at cycle %0d", STALL_LIMIT, cycle);
    end
  end

  // ===========================================================================
  // Register access
  // ===========================================================================

  task automatic check(input bit condition, input string what);
    if (!condition) begin
      $error("%s", what);
      errors++;
    end
  endtask

  `include "tb_reg_bus.svh"
  `include "tb_reg_checks.svh"

  // ===========================================================================
  // Feature unit model
  // ===========================================================================

  // Same update as the stand-in in gen.py
  function automatic context_t fu_update(
      context_t base, item_e kind, logic snapshot, int unsigned msg_idx, int unsigned msg_type,
      logic [EPOCH_W-1:0] eff, logic stale, logic suppress, output logic modified);
    context_t    next;
    int unsigned first;
    logic [31:0] x;
    modified = 1'b1;
    if (kind == ITEM_CLEAR) begin
      next       = '0;
      next.epoch = eff;
      return next;
    end
    if (suppress) begin
      modified = 1'b0;
      return base;
    end
    if (snapshot) begin
      next       = '0;
      next.epoch = eff;
    end else if (stale) begin
      modified = 1'b0;
      return base;
    end else begin
      next = base;
    end
    first = (msg_type + msg_idx) % STATE_WORDS;
    x     = msg_idx * 32'h0100_0193 + msg_type + 1;
    for (int unsigned k = 0; k < 2; k++) begin
      int unsigned w;
      w = (first + 5 * k) % STATE_WORDS;
      if (next.valid[w]) begin
        next.word[w] = next.word[w] * 3 + x;
      end else begin
        next.word[w] = x;
      end
      next.valid[w] = 1'b1;
    end
    return next;
  endfunction

  task automatic check_response(input fu_item_t item, input ctx_rsp_t got);
    int n;
    int unsigned skip, suppress, stale, same, inst;
    logic [31:0] eff, valid, epoch;
    logic [31:0] words[STATE_WORDS];
    n = $fscanf(expect_fd, "%d %d %d %d %h %h %h %h", skip, suppress, stale, same, inst, eff, valid,
                epoch);
    for (int unsigned w = 0; w < STATE_WORDS; w++) begin
      n += $fscanf(expect_fd, "%h", words[w]);
    end
    if (n != 8 + STATE_WORDS) begin
      $fatal(1, "expected responses exhausted at response %0d", responses_seen);
    end
    if (got.skip != skip[0]) begin
      $error("response %0d: skip %b, expected %0d", responses_seen, got.skip, skip);
      errors++;
      return;
    end
    if (skip != 0) begin
      return;
    end
    if (got.suppress_eval != suppress[0] || got.stale != stale[0] || got.same_as_prev != same[0]
        || got.instrument != instr_t'(inst) || got.epoch_eff != eff
        || got.symbol != item.symbol[SYMBOL_IDX_W-1:0]) begin
      $error(
          "response %0d: suppress %b stale %b same %b instrument %0d epoch %h, expected %0d %0d %0d %0d %h",
          responses_seen, got.suppress_eval, got.stale, got.same_as_prev, got.instrument,
          got.epoch_eff, suppress, stale, same, inst, eff);
      errors++;
    end
    if (same == 0) begin
      if (got.ctx.valid != valid[STATE_WORDS-1:0] || got.ctx.epoch != epoch) begin
        $error("response %0d: valid %h epoch %h, expected %h %h", responses_seen, got.ctx.valid,
               got.ctx.epoch, valid, epoch);
        errors++;
      end
      for (int unsigned w = 0; w < STATE_WORDS; w++) begin
        if (got.ctx.word[w] != words[w]) begin
          $error("response %0d: word %0d %h, expected %h", responses_seen, w, got.ctx.word[w],
                 words[w]);
          errors++;
        end
      end
    end
  endtask

  task automatic check_window(input logic result_valid, input context_t expected);
    logic [31:0] value;
    reg_read(STATE_VALID, value);
    if (value != {result_valid, 15'd0, expected.valid}) begin
      $error("STATE_VALID %h, expected %h", value, {result_valid, 15'd0, expected.valid});
      errors++;
    end
    reg_read(STATE_EPOCH, value);
    if (value != expected.epoch) begin
      $error("STATE_EPOCH %h, expected %h", value, expected.epoch);
      errors++;
    end
    for (int unsigned w = 0; w < STATE_WORDS; w++) begin
      reg_read(STATE_WORD + REG_ADDR_W'(4 * w), value);
      if (value != expected.word[w]) begin
        $error("STATE_WORD[%0d] %h, expected %h", w, value, expected.word[w]);
        errors++;
      end
    end
  endtask

  // Write-backs leave a fixed delay after their response
  always_ff @(posedge clk) begin
    wb_valid <= 1'b0;
    if (wb_queue.size() != 0 && wb_queue[0].due <= cycle) begin
      wb       <= wb_queue[0].wb;
      wb_valid <= 1'b1;
      void'(wb_queue.pop_front());
    end
  end

  // Message fields that the stand-in update needs
  int unsigned msg_idx_queue [$];
  int unsigned msg_type_queue[$];
  logic        snapshot_queue[$];

  task automatic feature_unit();
    context_t    last;
    int unsigned last_take;
    int unsigned hold;
    last_take = 0;
    hold      = 0;
    forever begin
      fu_item_t item;
      drive_point();
      rsp_ready   = 1'b0;
      token_valid = 1'b0;
      if (fu_queue.size() == 0) begin
        continue;
      end
      item = fu_queue[0];

      // The token follows the packet's last write-back
      if (item.kind == ITEM_PACKET_END) begin
        if (wb_queue.size() != 0 || wb_valid) begin
          continue;
        end
        token       = item.token;
        token_valid = 1'b1;
        sample_point();
        if (token_ready) begin
          void'(fu_queue.pop_front());
        end
        continue;
      end

      // One response every FU_SPACING cycles, with random holds
      if (hold != 0) begin
        hold--;
        continue;
      end
      if (cycle + 1 < last_take + fu_spacing) begin
        continue;
      end
      if (item.has_window && rsp_valid) begin
        check_window(item.window_result, item.window);
        fu_queue[0].has_window = 1'b0;
        continue;
      end
      rsp_ready = 1'b1;
      sample_point();
      if (!rsp_valid) begin
        continue;
      end
      check_response(item, rsp);
      responses_seen++;
      last_take = cycle + 1;
      if (random_holds && $urandom_range(0, 7) == 0) begin
        hold = $urandom_range(1, 6);
      end
      begin
        ctx_rsp_t    got;
        int unsigned msg_idx;
        int unsigned msg_type;
        logic        snapshot;
        got      = rsp;
        msg_idx  = msg_idx_queue.pop_front();
        msg_type = msg_type_queue.pop_front();
        snapshot = snapshot_queue.pop_front();
        if (!got.skip && item.kind != ITEM_READ) begin
          pending_wb_t entry;
          context_t    base;
          logic        modified;
          base = got.same_as_prev ? last : got.ctx;
          entry.wb.ctx = fu_update(base, item.kind, snapshot, msg_idx, msg_type, got.epoch_eff,
                                   got.stale, got.suppress_eval && !got.same_as_prev, modified);
          entry.wb.ctx_id = got.ctx_id;
          entry.wb.instrument = got.instrument;
          entry.wb.modified = modified;
          entry.due = cycle + WB_DELAY;
          last = entry.wb.ctx;
          wb_queue.push_back(entry);
        end
      end
      void'(fu_queue.pop_front());
    end
  endtask

  // ===========================================================================
  // Extractor model and sequence
  // ===========================================================================

  // Called at a falling edge; returns at the falling edge after the transfer
  task automatic send_sym(input sym_req_t request, input int unsigned delay,
                          inout int unsigned last_send, input logic first);
    while (cycle + 1 < last_send + delay) begin
      drive_point();
    end
    sym       = request;
    sym_valid = 1'b1;
    forever begin
      sample_point();
      if (sym_ready) begin
        break;
      end
      if (rate_check && !first) begin
        if ($test$plusargs("trace")) begin
          $display("%0d request stall", cycle);
        end
        rate_stalls++;
      end
    end
    drive_point();
    sym_valid = 1'b0;
    last_send = cycle;
  endtask

  initial begin
    int          stim_fd;
    int          counts_fd;
    int unsigned last_send;
    string       kind;
    int unsigned exp_reads, exp_writes, exp_unknown, exp_mismatch, exp_responses;
    int unsigned exp_gap_declares;
    int unsigned exp_ecc[4][2];

    rst_n           = 1'b0;
    sym_valid       = 1'b0;
    rsp_ready       = 1'b0;
    token_valid     = 1'b0;
    wb_valid        = 1'b0;
    reg_req         = '0;
    sym             = '0;
    token           = '0;
    wb              = '0;
    scrub_cfg       = '{enable: 1'b1, interval: 16'd16};
    ecc_inject      = '0;
    cycle           = 0;
    last_progress   = 0;
    errors          = 0;
    injections_done = 0;
    stimulus_done   = 1'b0;
    random_holds    = 1'b1;
    rate_check      = 1'b0;
    rate_stalls     = 0;
    last_send       = 0;
    fu_spacing      = 4;
    gap_declares_seen = 0;
    retry_ring_full = 0;
    retry_tracker_full = 0;
    retry_map_drain = 0;
    foreach (ecc_seen[a, k]) ecc_seen[a][k] = 0;

    stim_fd         = $fopen("context_stim.txt", "r");
    expect_fd       = $fopen("context_expect.txt", "r");
    counts_fd       = $fopen("context_counts.txt", "r");
    if (stim_fd == 0 || expect_fd == 0 || counts_fd == 0) begin
      $fatal(1, "vector files missing");
    end
    void'($fscanf(
        counts_fd, "%h %h %h %h %h %h", exp_reads, exp_writes, exp_unknown, exp_mismatch, exp_responses,
        exp_gap_declares
    ));
    foreach (exp_ecc[a, k]) void'($fscanf(counts_fd, "%h", exp_ecc[a][k]));

    // Initialization writes take an armed injection: armed in reset, map word 0
    // gets one flipped bit
    repeat (5) drive_point();
    ecc_inject = '{arm: 1'b1, array: ARR_MAP, bit_a: 8'd5, bit_b: 8'd0, double_bit: 1'b0};
    fault_queue.push_back('{valid: 1'b1, code: FAULT_ECC_CORRECTED, array: 8'(ARR_MAP), index: '0,
                            pkt_id: '0});
    drive_point();
    rst_n = 1'b1;
    wait (injections_done != 0);
    drive_point();
    ecc_inject = '0;
    wait (init_done);
    drive_point();
    last_progress = cycle;

    // A slot beyond the instruments is refused
    reg_write(SYMBOL_INDEX, 32'd9, 1'b0, "SYMBOL_INDEX");
    reg_write(SYMBOL_ENTRY, 32'h8000_0000 | 32'(INSTRUMENTS), 1'b1, "slot beyond the instruments");
    reg_write(STATE_VALID, 32'd0, 1'b1, "STATE_VALID");

    fork
      feature_unit();
    join_none

    forever begin
      void'($fscanf(stim_fd, "%s", kind));
      if (kind == "E") begin
        break;
      end else if (kind == "S") begin
        int unsigned index, valid, partition, slot;
        logic [31:0] value;
        void'($fscanf(stim_fd, "%h %h %h %h", index, valid, partition, slot));
        reg_write(SYMBOL_INDEX, index, 1'b0, "SYMBOL_INDEX");
        reg_write(SYMBOL_ENTRY, {valid[0], 17'd0, partition[3:0], slot[9:0]}, 1'b0, "SYMBOL_ENTRY");
        reg_read(SYMBOL_ENTRY, value);
        if (value != {valid[0], 17'd0, partition[3:0], slot[9:0]}) begin
          $error("SYMBOL_ENTRY %0d reads %h", index, value);
          errors++;
        end
      end else if (kind == "M") begin
        int unsigned pkt, partition, gapped, snapshot, symbol, idx, msg_type, tokens, delay;
        sym_req_t request;
        fu_item_t item;
        void'($fscanf(
            stim_fd,
            "%h %h %h %h %h %h %h %h %h",
            pkt,
            partition,
            gapped,
            snapshot,
            symbol,
            idx,
            msg_type,
            tokens,
            delay
        ));
        request               = '0;
        request.symbol        = symbol;
        request.token_seq     = TOKEN_SEQ_W'(tokens);
        request.pkt_id        = pkt;
        request.partition     = PART_W'(partition);
        request.gapped        = gapped[0];
        request.msg_type      = TYPE_W'(msg_type);
        request.snapshot      = snapshot[0];
        item                  = empty_item();
        item.kind             = ITEM_MESSAGE;
        item.symbol           = symbol;
        msg_idx_queue.push_back(idx);
        msg_type_queue.push_back(msg_type);
        snapshot_queue.push_back(snapshot[0]);
        fu_queue.push_back(item);
        send_sym(request, delay, last_send, idx == 0);
      end else if (kind == "P") begin
        int unsigned mode;
        void'($fscanf(stim_fd, "%h", mode));
        // Rate sections run without random holds at the feature unit
        rate_check   = mode[0];
        random_holds = !mode[0];
      end else if (kind == "T") begin
        int unsigned pkt, partition, gapped, commit, lost, delay;
        fu_item_t item;
        void'($fscanf(stim_fd, "%h %h %h %h %h %h", pkt, partition, gapped, commit, lost, delay));
        item                 = empty_item();
        item.kind            = ITEM_PACKET_END;
        item.token.pkt_id    = pkt;
        item.token.partition = PART_W'(partition);
        item.token.gapped    = gapped[0];
        item.token.commit    = commit[0];
        item.token.lost      = lost[0];
        fu_queue.push_back(item);
        last_send = last_send + delay;
      end else if (kind == "C" || kind == "R") begin
        int unsigned symbol, tokens, delay;
        sym_req_t request;
        fu_item_t item;
        void'($fscanf(stim_fd, "%h %h %h", symbol, tokens, delay));
        request           = '0;
        request.host      = 1'b1;
        request.host_op   = (kind == "C") ? HOST_OP_CLEAR : HOST_OP_READ;
        request.symbol    = symbol;
        request.token_seq = TOKEN_SEQ_W'(tokens);
        item              = empty_item();
        item.kind         = (kind == "C") ? ITEM_CLEAR : ITEM_READ;
        item.symbol       = symbol;
        msg_idx_queue.push_back(0);
        msg_type_queue.push_back(0);
        snapshot_queue.push_back(1'b0);
        fu_queue.push_back(item);
        send_sym(request, delay, last_send, 1'b1);
      end else if (kind == "F") begin
        int unsigned code, array, index, pkt;
        fault_t expected;
        void'($fscanf(stim_fd, "%h %h %h %h", code, array, index, pkt));
        expected        = '0;
        expected.valid  = 1'b1;
        expected.code   = fault_code_e'(code);
        expected.array  = 8'(array);
        expected.index  = 16'(index);
        expected.pkt_id = pkt;
        fault_queue.push_back(expected);
      end else if (kind == "I") begin
        int unsigned array, bit_a, bit_b, double_bit;
        int unsigned armed_at;
        void'($fscanf(stim_fd, "%h %h %h %h", array, bit_a, bit_b, double_bit));
        armed_at = injections_done;
        drive_point();
        ecc_inject.arm        = 1'b1;
        ecc_inject.array      = array_e'(array);
        ecc_inject.bit_a      = 8'(bit_a);
        ecc_inject.bit_b      = 8'(bit_b);
        ecc_inject.double_bit = double_bit[0];
        // Disarmed once applied, by a parallel process
        fork
          begin
            wait (injections_done != armed_at);
            drive_point();
            ecc_inject = '0;
          end
        join_none
      end else if (kind == "G") begin
        int unsigned partition, pkt;
        gap_declare_t expected;
        void'($fscanf(stim_fd, "%h %h", partition, pkt));
        expected           = '0;
        expected.valid     = 1'b1;
        expected.partition = PART_W'(partition);
        expected.pkt_id    = pkt;
        gap_queue.push_back(expected);
      end else if (kind == "V") begin
        int unsigned spacing;
        void'($fscanf(stim_fd, "%h", spacing));
        wait (fu_queue.size() == 0);
        drive_point();
        fu_spacing = spacing;
      end else if (kind == "X") begin
        int unsigned enable;
        void'($fscanf(stim_fd, "%h", enable));
        drive_point();
        scrub_cfg.enable = enable[0];
      end else if (kind == "Z") begin
        int unsigned idle;
        void'($fscanf(stim_fd, "%h", idle));
        wait (fu_queue.size() == 0);
        repeat (idle) drive_point();
        last_send = cycle;
      end else if (kind == "U") begin
        int unsigned index;
        logic [31:0] value;
        void'($fscanf(stim_fd, "%h", index));
        reg_write(SYMBOL_INDEX, index, 1'b0, "SYMBOL_INDEX");
        reg_write(SYMBOL_ENTRY, {1'b1, 17'd0, 4'd0, 10'd20}, 1'b0, "SYMBOL_ENTRY");
        reg_read(SYMBOL_ENTRY, value);
        if (value != 32'd0) begin
          $error("SYMBOL_ENTRY %0d with two flipped bits reads %h", index, value);
          errors++;
        end
      end else if (kind == "B") begin
        int unsigned index;
        void'($fscanf(stim_fd, "%h", index));
        reg_write(SYMBOL_INDEX, index, 1'b0, "SYMBOL_INDEX");
        reg_write(SYMBOL_ENTRY, {1'b1, 17'd0, 4'd0, 10'd21}, 1'b0, "SYMBOL_ENTRY");
      end else if (kind == "W") begin
        context_t window;
        logic [31:0] result, valid;
        void'($fscanf(stim_fd, "%h %h %h", result, valid, window.epoch));
        window.valid = valid[STATE_WORDS-1:0];
        for (int unsigned w = 0; w < STATE_WORDS; w++) begin
          void'($fscanf(stim_fd, "%h", window.word[w]));
        end
        // The window belongs to the host read queued last
        fu_queue[fu_queue.size()-1].has_window    = 1'b1;
        fu_queue[fu_queue.size()-1].window_result = result[0];
        fu_queue[fu_queue.size()-1].window        = window;
      end else begin
        $fatal(1, "unknown stimulus line %s", kind);
      end
    end

    wait (fu_queue.size() == 0);
    repeat (400) drive_point();
    stimulus_done = 1'b1;

    if (busy) begin
      $error("context manager still busy at the end");
      errors++;
    end
    if (responses_seen != exp_responses) begin
      $error("%0d responses, expected %0d", responses_seen, exp_responses);
      errors++;
    end
    $display("packet slots of the ring full for %0d cycles", group_wait_cycles);
    if (fault_queue.size() != 0) begin
      $error("%0d expected faults did not occur", fault_queue.size());
      errors++;
    end
    if (gap_declares_seen != exp_gap_declares || gap_queue.size() != 0) begin
      $error("%0d gap declares, expected %0d", gap_declares_seen, exp_gap_declares);
      errors++;
    end
    foreach (exp_ecc[a, k]) begin
      int unsigned array;
      array = (a == 3) ? 32'(ARR_MAP) : 32'(ARR_SYMBOL) + a;
      if (ecc_seen[array][k] != exp_ecc[a][k]) begin
        $error("array %0d: %0d %s events, expected %0d", array, ecc_seen[array][k],
               k ? "uncorrectable" : "correctable", exp_ecc[a][k]);
        errors++;
      end
    end
    if (retry_ring_full == 0 || retry_tracker_full == 0 || retry_map_drain == 0) begin
      $error("retries: ring full %0d, tracker full %0d, map drain %0d, expected each above 0",
             retry_ring_full, retry_tracker_full, retry_map_drain);
      errors++;
    end
    if (rate_stalls != 0) begin
      $error("%0d request stall cycles inside rate sections", rate_stalls);
      errors++;
    end
    if (reads_seen != exp_reads || writes_seen != exp_writes || unknown_seen != exp_unknown
        || mismatch_seen != exp_mismatch) begin
      $error("counts reads %0d writes %0d unknown %0d mismatch %0d, expected %0d %0d %0d %0d",
             reads_seen, writes_seen, unknown_seen, mismatch_seen, exp_reads, exp_writes,
             exp_unknown, exp_mismatch);
      errors++;
    end
    $display("cycles %0d, responses %0d, reads %0d, writes %0d", cycle, responses_seen, reads_seen,
             writes_seen);
    $display("retries: ring full %0d, tracker full %0d, map drain %0d", retry_ring_full,
             retry_tracker_full, retry_map_drain);
    if (errors != 0) begin
      $fatal(1, "%0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
