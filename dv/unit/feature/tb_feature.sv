// =============================================================================
// tb_feature.sv : feature unit testbench against model vectors
// =============================================================================

module tb_feature;

  import sgb_pkg::*;

  timeunit 1ns;
  timeprecision 1ps;

  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned LATENCY         = 7;
  localparam int unsigned ITEM_INTERVAL   = 4;

  // ===========================================================================
  // Clock, reset and device
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  fld_item_t    fld = '0;
  logic         fld_valid = 1'b0;
  logic         fld_ready;
  ctx_rsp_t     rsp = '0;
  logic         rsp_valid = 1'b0;
  logic         rsp_ready;
  ctx_wb_t      wb;
  logic         wb_valid;
  ctx_token_t   token;
  logic         token_valid;
  logic         token_ready = 1'b0;
  eval_item_t   eval_item;
  logic         eval_valid;
  logic         eval_ready = 1'b1;
  logic         busy;
  reg_req_t     reg_req = '0;
  reg_rsp_t     reg_rsp;
  count_inc_t   count_inc;
  fault_t       fault;
  ecc_counts_t  ecc_count;
  scrub_cfg_t   scrub_cfg = '{enable: 1'b1, interval: 16'd16};
  ecc_inject_t  ecc_inject = '0;
  logic         inject_done;
  logic         init_done;
  logic [ARRAYS-1:0] scrub_wrap;

  sgb_feature_unit u_dut (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .fld_i         (fld),
    .fld_valid_i   (fld_valid),
    .fld_ready_o   (fld_ready),
    .rsp_i         (rsp),
    .rsp_valid_i   (rsp_valid),
    .rsp_ready_o   (rsp_ready),
    .wb_o          (wb),
    .wb_valid_o    (wb_valid),
    .token_o       (token),
    .token_valid_o (token_valid),
    .token_ready_i (token_ready),
    .eval_o        (eval_item),
    .eval_valid_o  (eval_valid),
    .eval_ready_i  (eval_ready),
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

  int unsigned errors = 0;
  int unsigned cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no progress after %0d cycles", cycle);
    end
  end

  task automatic check(input bit condition, input string what);
    if (!condition) begin
      errors++;
      $display("ERROR at cycle %0d: %s", cycle, what);
      if (errors > 20) begin
        $fatal(1, "too many errors");
      end
    end
  endtask

  // ===========================================================================
  // Vector files
  // ===========================================================================

  function automatic logic [63:0] next_hex(int fd);
    logic [63:0] value;
    if ($fscanf(fd, "%h", value) != 1) begin
      $fatal(1, "vector file ended early");
    end
    return value;
  endfunction

  typedef struct {
    fld_item_t   fld;
    ctx_rsp_t    rsp;
    bit          burst;
    int unsigned gap;
  } item_t;

  item_t         items[$];
  ctx_wb_t       wb_expect[$];
  eval_item_t    eval_expect[$];
  ctx_token_t    token_expect[$];
  int unsigned   expect_counts[6];

  task automatic load_vectors();
    int fd;
    fd = $fopen("items.txt", "r");
    if (fd == 0) $fatal(1, "items.txt missing");
    while (!$feof(fd)) begin
      item_t item;
      int    c;
      c = $fgetc(fd);
      if (c < 0) break;
      void'($ungetc(c, fd));
      if (c == "\n") begin
        void'($fgetc(fd));
        continue;
      end
      item.fld                = '0;
      item.rsp                = '0;
      item.fld.kind           = fld_kind_e'(next_hex(fd));
      item.fld.msg_type       = TYPE_W'(next_hex(fd));
      item.fld.evaluate       = 1'(next_hex(fd));
      item.fld.snapshot       = 1'(next_hex(fd));
      item.fld.host_op        = host_op_e'(next_hex(fd));
      {item.fld.lost, item.fld.commit} = 2'(next_hex(fd));
      item.fld.tag.pkt_id     = PKT_ID_W'(next_hex(fd));
      item.fld.tag.msg_idx    = MSG_IDX_W'(next_hex(fd));
      item.fld.tag.partition  = PART_W'(next_hex(fd));
      item.fld.tag.gapped     = 1'(next_hex(fd));
      item.fld.tag.model_slot = 1'(next_hex(fd));
      item.fld.present        = FIELDS'(next_hex(fd));
      for (int unsigned f = 0; f < FIELDS; f++) begin
        item.fld.value[f] = FP_W'(next_hex(fd));
      end
      item.rsp.skip          = 1'(next_hex(fd));
      item.rsp.suppress_eval = 1'(next_hex(fd));
      item.rsp.stale         = 1'(next_hex(fd));
      item.rsp.same_as_prev  = 1'(next_hex(fd));
      item.rsp.ctx_id        = SCB_IDX_W'(next_hex(fd));
      item.rsp.instrument    = INSTR_W'(next_hex(fd));
      item.rsp.symbol        = SYMBOL_IDX_W'(next_hex(fd));
      item.rsp.msg_type      = item.fld.msg_type;
      item.rsp.epoch_eff     = EPOCH_W'(next_hex(fd));
      item.rsp.ctx.valid     = STATE_WORDS'(next_hex(fd));
      for (int unsigned w = 0; w < STATE_WORDS; w++) begin
        item.rsp.ctx.word[w] = FP_W'(next_hex(fd));
      end
      item.rsp.ctx.epoch = EPOCH_W'(next_hex(fd));
      item.burst         = 1'(next_hex(fd));
      item.gap           = 32'(next_hex(fd));
      items.push_back(item);
    end
    $fclose(fd);

    fd = $fopen("wb.txt", "r");
    if (fd == 0) $fatal(1, "wb.txt missing");
    while (1) begin
      ctx_wb_t entry;
      int      c;
      c = $fgetc(fd);
      if (c < 0) break;
      if (c == "\n") continue;
      void'($ungetc(c, fd));
      entry.ctx_id     = SCB_IDX_W'(next_hex(fd));
      entry.instrument = INSTR_W'(next_hex(fd));
      entry.modified   = 1'(next_hex(fd));
      entry.ctx.valid  = STATE_WORDS'(next_hex(fd));
      for (int unsigned w = 0; w < STATE_WORDS; w++) begin
        entry.ctx.word[w] = FP_W'(next_hex(fd));
      end
      entry.ctx.epoch = EPOCH_W'(next_hex(fd));
      wb_expect.push_back(entry);
    end
    $fclose(fd);

    fd = $fopen("eval.txt", "r");
    if (fd == 0) $fatal(1, "eval.txt missing");
    while (1) begin
      eval_item_t entry;
      int         c;
      c = $fgetc(fd);
      if (c < 0) break;
      if (c == "\n") continue;
      void'($ungetc(c, fd));
      entry                      = '0;
      entry.is_token             = 1'(next_hex(fd));
      entry.token.pkt_id         = PKT_ID_W'(next_hex(fd));
      // Partition, gap and lost columns belong to the context token
      void'(next_hex(fd));
      void'(next_hex(fd));
      entry.token.commit         = 1'(next_hex(fd));
      void'(next_hex(fd));
      entry.etag.tag.pkt_id      = PKT_ID_W'(next_hex(fd));
      entry.etag.tag.msg_idx     = MSG_IDX_W'(next_hex(fd));
      entry.etag.tag.model_slot  = 1'(next_hex(fd));
      entry.etag.instrument      = INSTR_W'(next_hex(fd));
      entry.etag.symbol          = SYMBOL_IDX_W'(next_hex(fd));
      entry.missing              = FEATURES'(next_hex(fd));
      for (int unsigned j = 0; j < FEATURES; j++) begin
        entry.feature[j] = FP_W'(next_hex(fd));
      end
      eval_expect.push_back(entry);
    end
    $fclose(fd);

    fd = $fopen("token.txt", "r");
    if (fd == 0) $fatal(1, "token.txt missing");
    while (1) begin
      ctx_token_t entry;
      int         c;
      c = $fgetc(fd);
      if (c < 0) break;
      if (c == "\n") continue;
      void'($ungetc(c, fd));
      entry.pkt_id    = PKT_ID_W'(next_hex(fd));
      entry.partition = PART_W'(next_hex(fd));
      entry.gapped    = 1'(next_hex(fd));
      entry.commit    = 1'(next_hex(fd));
      entry.lost      = 1'(next_hex(fd));
      token_expect.push_back(entry);
    end
    $fclose(fd);

    fd = $fopen("counts.txt", "r");
    if (fd == 0) $fatal(1, "counts.txt missing");
    for (int unsigned i = 0; i < 6; i++) begin
      expect_counts[i] = 32'(next_hex(fd));
    end
    $fclose(fd);
    check(items.size() == expect_counts[0], "item count");
    check(wb_expect.size() == expect_counts[1], "write-back count");
    check(eval_expect.size() == expect_counts[2], "evaluation count");
    check(token_expect.size() == expect_counts[3], "token count");
  endtask

  // ===========================================================================
  // Register bus
  // ===========================================================================

  `include "tb_reg_bus.svh"

  task automatic load_program();
    int                    fd;
    logic [REG_DATA_W-1:0] rdata;
    logic                  error;
    fd = $fopen("program.txt", "r");
    if (fd == 0) $fatal(1, "program.txt missing");
    while (1) begin
      logic [REG_ADDR_W-1:0] addr;
      logic [REG_DATA_W-1:0] data;
      if ($fscanf(fd, "%h %h", addr, data) != 2) break;
      reg_access(1'b1, addr, data, rdata, error);
      check(!error, "program write accepted");
      reg_access(1'b0, addr, '0, rdata, error);
      if (addr[15:11] == 5'b00010) begin
        if (addr[2]) begin
          check(rdata == data, $sformatf("coefficient readback at 0x%04h", addr));
        end else begin
          check(rdata == (data & 32'h0000_00F7), $sformatf("update readback at 0x%04h", addr));
        end
      end else begin
        check(rdata == (data & 32'h0000_3FFF), $sformatf("feature readback at 0x%04h", addr));
      end
    end
    $fclose(fd);
  endtask

  // ===========================================================================
  // Drivers
  // ===========================================================================

  bit          drive_done = 1'b0;
  int unsigned accept_cycle[$];
  logic [PKT_ID_W+MSG_IDX_W-1:0] accept_key[$];

  task automatic drive_fields();
    foreach (items[i]) begin
      if (items[i].gap != 0) begin
        fld_valid = 1'b0;
        repeat (items[i].gap) @(negedge clk);
      end
      fld       = items[i].fld;
      fld_valid = 1'b1;
      #1;
      while (!fld_ready) begin
        @(negedge clk);
        #1;
      end
      @(negedge clk);
    end
    fld_valid = 1'b0;
  endtask

  task automatic drive_responses();
    foreach (items[i]) begin
      int unsigned delay;
      if (items[i].fld.kind == FLD_TOKEN) continue;
      delay = items[i].burst ? 0 : $urandom_range(0, 6);
      if (delay != 0) begin
        rsp_valid = 1'b0;
        repeat (delay) @(negedge clk);
      end
      rsp       = items[i].rsp;
      rsp_valid = 1'b1;
      #1;
      while (!rsp_ready) begin
        @(negedge clk);
        #1;
      end
      @(negedge clk);
    end
    rsp_valid = 1'b0;
  endtask

  // ===========================================================================
  // Monitors
  // ===========================================================================

  fault_t      faults[$];
  int unsigned ecc_corrected  [ARRAYS] = '{default: 0};
  int unsigned ecc_uncorrected[ARRAYS] = '{default: 0};
  int unsigned wb_seen = 0;
  int unsigned eval_seen = 0;
  int unsigned token_seen = 0;
  int unsigned evaluations = 0;
  int unsigned suppressed = 0;
  int unsigned accepted = 0;
  int unsigned burst_last_cycle = 0;
  bit          burst_last_valid = 1'b0;

  // Inputs change at the falling edge and settle before the monitor samples
  always @(negedge clk) begin
    if (rst_n) begin
      // Ready choices for this cycle, with stalls only where the protocol allows them
      token_ready = ($urandom_range(0, 3) != 0);
      eval_ready  = !(eval_valid && eval_item.is_token && ($urandom_range(0, 2) == 0));
      #2;

      if (fld_valid && fld_ready) begin
        item_t item;
        item = items[accepted];
        if (fld.kind != FLD_TOKEN) begin
          accept_cycle.push_back(cycle);
          accept_key.push_back({fld.tag.pkt_id, fld.tag.msg_idx});
          if (item.burst && burst_last_valid) begin
            check(cycle - burst_last_cycle == ITEM_INTERVAL,
                  $sformatf("burst item %0d taken %0d cycles after the previous one", accepted,
                            cycle - burst_last_cycle));
          end
          burst_last_valid = item.burst;
          burst_last_cycle = cycle;
        end else begin
          burst_last_valid = 1'b0;
        end
        accepted++;
      end

      if (wb_valid) begin
        if (wb_seen >= wb_expect.size()) begin
          check(1'b0, "unexpected write-back");
        end else begin
          ctx_wb_t expected;
          expected = wb_expect[wb_seen];
          check(wb.ctx_id == expected.ctx_id && wb.instrument == expected.instrument
                && wb.modified == expected.modified && wb.ctx.epoch == expected.ctx.epoch
                && wb.ctx.valid == expected.ctx.valid,
                $sformatf("write-back %0d: id %h/%h instrument %h/%h modified %b/%b epoch %h/%h valid %h/%h",
                          wb_seen, wb.ctx_id, expected.ctx_id, wb.instrument, expected.instrument,
                          wb.modified, expected.modified, wb.ctx.epoch, expected.ctx.epoch,
                          wb.ctx.valid, expected.ctx.valid));
          for (int unsigned w = 0; w < STATE_WORDS; w++) begin
            check(wb.ctx.word[w] == expected.ctx.word[w],
                  $sformatf("write-back %0d word %0d: got %h expected %h", wb_seen, w,
                            wb.ctx.word[w], expected.ctx.word[w]));
          end
        end
        wb_seen++;
      end

      if (token_valid && token_ready) begin
        if (token_seen >= token_expect.size()) begin
          check(1'b0, "unexpected token");
        end else begin
          check(token == token_expect[token_seen], $sformatf("token %0d: got %p expected %p",
                token_seen, token, token_expect[token_seen]));
        end
        token_seen++;
      end

      if (eval_valid && eval_ready) begin
        if (eval_seen >= eval_expect.size()) begin
          check(1'b0, "unexpected evaluation");
        end else begin
          eval_item_t expected;
          expected = eval_expect[eval_seen];
          check(eval_item.is_token == expected.is_token, $sformatf("eval %0d kind", eval_seen));
          if (expected.is_token) begin
            check(eval_item.token == expected.token && eval_item.etag.tag == expected.etag.tag,
                  $sformatf("eval token %0d: got %p expected %p", eval_seen, eval_item.token,
                            expected.token));
          end else begin
            check(eval_item.etag == expected.etag, $sformatf("eval %0d tag: got %p expected %p",
                  eval_seen, eval_item.etag, expected.etag));
            check(eval_item.missing == expected.missing,
                  $sformatf("eval %0d missing: got %h expected %h", eval_seen,
                            eval_item.missing, expected.missing));
            for (int unsigned j = 0; j < FEATURES; j++) begin
              check(eval_item.feature[j] == expected.feature[j],
                    $sformatf("eval %0d feature %0d: got %h expected %h", eval_seen, j,
                              eval_item.feature[j], expected.feature[j]));
            end
            // Latency from the cycle the item was taken
            foreach (accept_key[k]) begin
              if (accept_key[k] == {expected.etag.tag.pkt_id, expected.etag.tag.msg_idx}) begin
                check(cycle - accept_cycle[k] == LATENCY, $sformatf(
                      "eval %0d latency %0d", eval_seen, cycle - accept_cycle[k]));
              end
            end
          end
        end
        eval_seen++;
      end

      if (count_inc[CNT_EVALUATIONS]) evaluations++;
      if (count_inc[CNT_EVAL_SUPPRESSED]) suppressed++;
      if (fault.valid) begin
        faults.push_back(fault);
      end
      for (int unsigned a = 0; a < ARRAYS; a++) begin
        ecc_corrected[a]   += 32'(ecc_count[a].corrected);
        ecc_uncorrected[a] += 32'(ecc_count[a].uncorrected);
      end
    end
  end

  // ===========================================================================
  // Program table errors
  // ===========================================================================

  task automatic wait_fault(input fault_code_e code, input array_e array,
                            input logic [15:0] index, input pkt_id_t pkt_id, input string what);
    int unsigned waited = 0;
    while (faults.size() == 0 && waited < 20000) begin
      @(negedge clk);
      waited++;
    end
    if (faults.size() == 0) begin
      check(1'b0, $sformatf("%s: no fault", what));
    end else begin
      fault_t seen;
      seen = faults.pop_front();
      check(seen.code == code && seen.array == 8'(array) && seen.index == index
            && seen.pkt_id == pkt_id,
            $sformatf("%s: fault code %h array %0d index %0d packet %h", what, seen.code,
                      seen.array, seen.index, seen.pkt_id));
    end
  endtask

  task automatic arm_injection(input array_e array, input logic [7:0] bit_a,
                               input logic [7:0] bit_b, input logic double_bit);
    ecc_inject.arm        = 1'b1;
    ecc_inject.array      = array;
    ecc_inject.bit_a      = bit_a;
    ecc_inject.bit_b      = bit_b;
    ecc_inject.double_bit = double_bit;
  endtask

  always @(negedge clk) begin
    if (inject_done) begin
      ecc_inject.arm = 1'b0;
    end
  end

  // Table word rewritten with a flip
  task automatic flip_word(input logic [REG_ADDR_W-1:0] addr, input array_e array,
                           input logic [7:0] bit_a, input logic [7:0] bit_b,
                           input logic double_bit, output logic [REG_DATA_W-1:0] value);
    logic [REG_DATA_W-1:0] rdata;
    logic                  error;
    reg_access(1'b0, addr, '0, value, error);
    arm_injection(array, bit_a, bit_b, double_bit);
    reg_access(1'b1, addr, value, rdata, error);
  endtask

  // A corrected word found by a message carries its packet, one found by the
  // scrubber none, and both are written back
  task automatic test_single_bit();
    logic [REG_DATA_W-1:0] original;
    logic [REG_DATA_W-1:0] coefficient;
    logic [REG_DATA_W-1:0] rdata;
    logic                  error;
    fld_item_t             message;
    ctx_rsp_t              response;

    scrub_cfg.enable = 1'b0;
    flip_word(16'h1800 + 16'(4 * 37), ARR_FEATURE, 8'd2, 8'd0, 1'b0, original);
    repeat (3) @(negedge clk);
    check(!ecc_inject.arm, "injection applied to the feature write");

    message                = '0;
    message.kind           = FLD_MSG;
    message.msg_type       = 4'd5;
    message.tag.pkt_id     = 32'h0C0F_FEE0;
    response               = '0;
    response.stale         = 1'b1;
    response.ctx_id        = 7'd4;
    response.instrument    = 10'd2;
    response.ctx.epoch     = 32'd3;
    wb_expect.push_back('{ctx_id: 7'd4, instrument: 10'd2, modified: 1'b0, ctx: response.ctx});
    response.msg_type = message.msg_type;
    send_item(message, response);
    wait_fault(FAULT_ECC_CORRECTED, ARR_FEATURE, 16'd37, 32'h0C0F_FEE0, "feature word at use");
    reg_access(1'b0, 16'h1800 + 16'(4 * 37), '0, rdata, error);
    check(rdata == original, "feature word corrected");

    flip_word(16'h1000 + 16'(128 * 12 + 8 * 7 + 4), ARR_UPDATE, 8'd36, 8'd0, 1'b0, coefficient);
    scrub_cfg.enable = 1'b1;
    wait_fault(FAULT_ECC_CORRECTED, ARR_UPDATE, 16'(12 * 16 + 7), '0, "coefficient by scrub");
    reg_access(1'b0, 16'h1000 + 16'(128 * 12 + 8 * 7 + 4), '0, rdata, error);
    check(rdata == coefficient, "coefficient corrected");
    repeat (10000) @(negedge clk);
    check(faults.size() == 0, "corrected words written back");
    check(ecc_corrected[ARR_FEATURE] == 1 && ecc_corrected[ARR_UPDATE] == 1,
          $sformatf("corrected events FEATURE %0d UPDATE %0d, expected 1 and 1",
                    ecc_corrected[ARR_FEATURE], ecc_corrected[ARR_UPDATE]));
    check(ecc_uncorrected[ARR_FEATURE] == 0 && ecc_uncorrected[ARR_UPDATE] == 0,
          "no uncorrectable event from single flips");
  endtask

  // An uncorrectable word clears commit and suppresses evaluations until rewritten
  task automatic send_item(input fld_item_t item, input ctx_rsp_t response);
    fld       = item;
    fld_valid = 1'b1;
    rsp       = response;
    rsp_valid = item.kind != FLD_TOKEN;
    #1;
    while (!fld_ready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    fld_valid = 1'b0;
    rsp_valid = 1'b0;
    repeat (12) @(negedge clk);
  endtask

  task automatic test_double_bit();
    logic [REG_DATA_W-1:0] original;
    logic [REG_DATA_W-1:0] rdata;
    logic                  error;
    fld_item_t             token_item;
    fld_item_t             message;
    ctx_rsp_t              response;
    eval_item_t            token_eval;
    int unsigned           suppressed_before;
    logic [REG_ADDR_W-1:0] addr;

    addr = 16'h1000 + 16'(128 * 9 + 8 * 3 + 4);
    flip_word(addr, ARR_UPDATE, 8'd5, 8'd30, 1'b1, original);
    wait_fault(FAULT_TABLE_CORRUPT, ARR_UPDATE, 16'(9 * 16 + 3), '0, "double-bit coefficient");

    token_item                  = '0;
    token_item.kind             = FLD_TOKEN;
    token_item.commit           = 1'b1;
    token_item.tag.pkt_id       = 32'h0BAD_0001;
    token_expect.push_back('{pkt_id: 32'h0BAD_0001, partition: '0, gapped: 1'b0, commit: 1'b0,
                             lost: 1'b1});
    token_eval                  = '0;
    token_eval.is_token         = 1'b1;
    token_eval.token            = '{pkt_id: 32'h0BAD_0001, commit: 1'b0};
    token_eval.etag.tag.pkt_id  = 32'h0BAD_0001;
    eval_expect.push_back(token_eval);
    send_item(token_item, '0);

    // A stale message writes its context back unchanged, and its evaluation is suppressed
    message                 = '0;
    message.kind            = FLD_MSG;
    message.evaluate        = 1'b1;
    message.msg_type        = 4'd2;
    message.present         = '1;
    response                = '0;
    response.stale          = 1'b1;
    response.ctx_id         = 7'd9;
    response.instrument     = 10'd3;
    response.ctx.valid      = 16'h00F0;
    response.ctx.word[4]    = 32'h4040_0000;
    response.ctx.epoch      = 32'd77;
    wb_expect.push_back('{ctx_id: 7'd9, instrument: 10'd3, modified: 1'b0, ctx: response.ctx});
    suppressed_before = suppressed;
    response.msg_type = message.msg_type;
    send_item(message, response);
    check(suppressed == suppressed_before + 1, "evaluation suppressed while a word is bad");

    // Rewriting the word clears the mark
    reg_access(1'b1, addr, original, rdata, error);
    token_item.tag.pkt_id = 32'h0BAD_0002;
    token_expect.push_back('{pkt_id: 32'h0BAD_0002, partition: '0, gapped: 1'b0, commit: 1'b1,
                             lost: 1'b0});
    token_eval.token           = '{pkt_id: 32'h0BAD_0002, commit: 1'b1};
    token_eval.etag.tag.pkt_id = 32'h0BAD_0002;
    eval_expect.push_back(token_eval);
    send_item(token_item, '0);
    repeat (20) @(negedge clk);
    check(token_seen == token_expect.size(), "tokens after the table error");
    check(wb_seen == wb_expect.size(), "write-back after the table error");
    check(eval_seen == eval_expect.size(), "evaluation stream after the table error");
    repeat (9000) @(negedge clk);
    check(faults.size() == 0, "no further fault after the rewrite");
    check(ecc_uncorrected[ARR_UPDATE] >= 1, "uncorrectable coefficient counted");
    check(ecc_corrected[ARR_UPDATE] == 1, "no further corrected event");
  endtask

  // Several errors found by one message: every one is counted, the fault names
  // the uncorrectable word, and every corrected word is written back at once
  task automatic write_flipped(input logic [REG_ADDR_W-1:0] addr, input array_e array,
                               input logic [7:0] bit_a, input logic double_bit);
    logic [REG_DATA_W-1:0] value;
    flip_word(addr, array, bit_a, bit_a + 8'd3, double_bit, value);
    repeat (3) @(negedge clk);
    check(!ecc_inject.arm, "injection applied to the table write");
  endtask

  task automatic test_same_message();
    logic [REG_DATA_W-1:0] rdata;
    logic                  error;
    fld_item_t             message;
    ctx_rsp_t              response;
    int unsigned           update_ce;
    int unsigned           feature_ce;
    int unsigned           feature_ue;

    scrub_cfg.enable = 1'b0;
    repeat (10) @(negedge clk);
    faults.delete();
    write_flipped(16'h1800 + 16'(4 * 40), ARR_FEATURE, 8'd1, 1'b0);
    write_flipped(16'h1800 + 16'(4 * 41), ARR_FEATURE, 8'd6, 1'b0);
    write_flipped(16'h1800 + 16'(4 * 42), ARR_FEATURE, 8'd0, 1'b1);
    write_flipped(16'h1000 + 16'(128 * 5 + 8 * 7), ARR_UPDATE, 8'd2, 1'b0);
    check(faults.size() == 0, "no fault from the table writes");
    update_ce  = ecc_corrected[ARR_UPDATE];
    feature_ce = ecc_corrected[ARR_FEATURE];
    feature_ue = ecc_uncorrected[ARR_FEATURE];

    message             = '0;
    message.kind        = FLD_MSG;
    message.msg_type    = 4'd5;
    message.tag.pkt_id  = 32'h5A3E_0001;
    response            = '0;
    response.stale      = 1'b1;
    response.ctx_id     = 7'd11;
    response.instrument = 10'd6;
    response.ctx.epoch  = 32'd8;
    wb_expect.push_back('{ctx_id: 7'd11, instrument: 10'd6, modified: 1'b0, ctx: response.ctx});
    response.msg_type = message.msg_type;
    send_item(message, response);
    wait_fault(FAULT_TABLE_CORRUPT, ARR_FEATURE, 16'd42, 32'h5A3E_0001, "word 42 at use");
    check(faults.size() == 0, "one fault for the message");
    check(ecc_corrected[ARR_UPDATE] == update_ce + 1 && ecc_corrected[ARR_FEATURE] == feature_ce + 2
          && ecc_uncorrected[ARR_FEATURE] == feature_ue + 1,
          $sformatf("events UPDATE %0d FEATURE %0d/%0d", ecc_corrected[ARR_UPDATE] - update_ce,
                    ecc_corrected[ARR_FEATURE] - feature_ce,
                    ecc_uncorrected[ARR_FEATURE] - feature_ue));

    // Rewrite word 42: the next message finds no error
    reg_access(1'b1, 16'h1800 + 16'(4 * 42), '0, rdata, error);
    message.tag.pkt_id = 32'h5A3E_0002;
    wb_expect.push_back('{ctx_id: 7'd12, instrument: 10'd6, modified: 1'b0, ctx: response.ctx});
    response.ctx_id = 7'd12;
    response.msg_type = message.msg_type;
    send_item(message, response);
    repeat (20) @(negedge clk);
    check(faults.size() == 0, "corrected words of one message all written back");
    check(ecc_corrected[ARR_UPDATE] == update_ce + 1 && ecc_corrected[ARR_FEATURE] == feature_ce + 2
          && ecc_uncorrected[ARR_FEATURE] == feature_ue + 1, "no event after the write-backs");
    check(wb_seen == wb_expect.size(), "write-backs of the error messages");

    // A message marked suppressed by the field extractor makes no request
    message.evaluate   = 1'b1;
    message.suppress   = 1'b1;
    message.tag.pkt_id = 32'h5A3E_0003;
    response.ctx_id    = 7'd13;
    wb_expect.push_back('{ctx_id: 7'd13, instrument: 10'd6, modified: 1'b0, ctx: response.ctx});
    feature_ue         = suppressed;
    response.msg_type = message.msg_type;
    send_item(message, response);
    repeat (20) @(negedge clk);
    check(suppressed == feature_ue + 1, "evaluation of a suppressed message counted");
    check(eval_seen == eval_expect.size(), "no request for a suppressed message");
  endtask

  // A host write issued with the message that finds its word correctable waits
  // for the write-back, so the host data stands and the error counts once
  task automatic test_host_meets_write_back();
    logic [REG_DATA_W-1:0] coefficient;
    logic [REG_DATA_W-1:0] rdata;
    logic                  error;
    logic [REG_ADDR_W-1:0] addr;
    fld_item_t             message;
    ctx_rsp_t              response;
    int unsigned           update_ce;

    scrub_cfg.enable = 1'b0;
    repeat (10) @(negedge clk);
    faults.delete();
    addr = 16'h1000 + 16'(128 * 11 + 8 * 2 + 4);
    reg_access(1'b0, addr, '0, coefficient, error);
    write_flipped(addr, ARR_UPDATE, 8'd9, 1'b0);
    check(faults.size() == 0, "no fault from the flipped write");
    update_ce = ecc_corrected[ARR_UPDATE];

    message             = '0;
    message.kind        = FLD_MSG;
    message.msg_type    = 4'd11;
    message.tag.pkt_id  = 32'h0057_0A11;
    response            = '0;
    response.stale      = 1'b1;
    response.ctx_id     = 7'd21;
    response.instrument = 10'd7;
    response.ctx.epoch  = 32'd5;
    wb_expect.push_back('{ctx_id: 7'd21, instrument: 10'd7, modified: 1'b0, ctx: response.ctx});
    response.msg_type   = message.msg_type;
    fork
      send_item(message, response);
      reg_access(1'b1, addr, coefficient ^ 32'h0081_0000, rdata, error);
    join
    check(!error, "host write beside the message accepted");
    wait_fault(FAULT_ECC_CORRECTED, ARR_UPDATE, 16'(11 * 16 + 2), 32'h0057_0A11,
               "coefficient at use beside a host write");
    reg_access(1'b0, addr, '0, rdata, error);
    check(rdata == (coefficient ^ 32'h0081_0000), $sformatf(
          "host write stands over the write-back: read %h", rdata));
    repeat (20) @(negedge clk);
    check(faults.size() == 0, "one fault for the corrected coefficient");
    check(ecc_corrected[ARR_UPDATE] == update_ce + 1, $sformatf(
          "corrected coefficient counted %0d times", ecc_corrected[ARR_UPDATE] - update_ce));
    check(wb_seen == wb_expect.size(), "write-back of the message beside the host write");
  endtask

  // Items back to back, each response presented with its item in the cycle
  // after the previous take, as the lookup does in a burst
  task automatic send_run(input fld_item_t item, input ctx_rsp_t response, input int unsigned count,
                          output int unsigned max_gap);
    int unsigned last_take;
    last_take = 0;
    max_gap   = 0;
    for (int unsigned i = 0; i < count; i++) begin
      fld            = item;
      fld.tag.pkt_id = item.tag.pkt_id + PKT_ID_W'(i);
      fld_valid      = 1'b1;
      rsp            = response;
      rsp_valid      = 1'b1;
      #1;
      while (!fld_ready) begin
        @(negedge clk);
        #1;
      end
      if (i != 0 && cycle - last_take > max_gap) begin
        max_gap = cycle - last_take;
      end
      last_take = cycle;
      @(negedge clk);
    end
    fld_valid = 1'b0;
    rsp_valid = 1'b0;
  endtask

  // The next message of a type reads its row after the previous message's
  // write-back, so it finds only the flip that the write-back itself took
  task automatic test_same_type_back_to_back();
    fld_item_t                    message;
    ctx_rsp_t                     response;
    int unsigned                  update_ce;
    int unsigned                  gap;
    logic        [REG_DATA_W-1:0] coefficient;
    logic        [REG_DATA_W-1:0] control;
    logic        [REG_DATA_W-1:0] rdata;
    logic                         error;

    scrub_cfg.enable = 1'b0;
    repeat (10) @(negedge clk);
    faults.delete();
    reg_access(1'b0, 16'h1000 + 16'(128 * 3 + 8 * 4 + 4), '0, coefficient, error);
    reg_access(1'b0, 16'h1000 + 16'(128 * 3 + 8 * 9), '0, control, error);
    write_flipped(16'h1000 + 16'(128 * 3 + 8 * 4 + 4), ARR_UPDATE, 8'd20, 1'b0);
    write_flipped(16'h1000 + 16'(128 * 3 + 8 * 9), ARR_UPDATE, 8'd3, 1'b0);
    check(faults.size() == 0, "no fault from the flipped writes");
    update_ce = ecc_corrected[ARR_UPDATE];

    message             = '0;
    message.kind        = FLD_MSG;
    message.msg_type    = 4'd3;
    message.tag.pkt_id  = 32'h0B2B_0001;
    response            = '0;
    response.msg_type   = 4'd3;
    response.stale      = 1'b1;
    response.ctx_id     = 7'd30;
    response.instrument = 10'd9;
    response.ctx.epoch  = 32'd4;
    for (int unsigned i = 0; i < 3; i++) begin
      wb_expect.push_back('{ctx_id: 7'd30, instrument: 10'd9, modified: 1'b0,
                            ctx: response.ctx});
    end

    // The first write-back takes a flip in its lowest corrected word
    arm_injection(ARR_UPDATE, 8'd5, 8'd0, 1'b0);
    send_run(message, response, 3, gap);
    check(gap == ITEM_INTERVAL, $sformatf("items %0d cycles apart beside write-backs", gap));
    wait_fault(FAULT_ECC_CORRECTED, ARR_UPDATE, 16'(3 * 16 + 4), 32'h0B2B_0001,
               "first message of the run");
    wait_fault(FAULT_ECC_CORRECTED, ARR_UPDATE, 16'(3 * 16 + 4), 32'h0B2B_0002,
               "flip of the write-back found by the second message");
    repeat (20) @(negedge clk);
    check(!ecc_inject.arm, "flip applied to the write-back");
    check(faults.size() == 0, "third message finds the row clean");
    check(ecc_corrected[ARR_UPDATE] == update_ce + 3, $sformatf(
          "corrected events of the run %0d, expected 3", ecc_corrected[ARR_UPDATE] - update_ce));
    check(wb_seen == wb_expect.size(), "write-backs of the run");
    reg_access(1'b0, 16'h1000 + 16'(128 * 3 + 8 * 4 + 4), '0, rdata, error);
    check(rdata == coefficient, "coefficient restored by the write-backs");
    reg_access(1'b0, 16'h1000 + 16'(128 * 3 + 8 * 9), '0, rdata, error);
    check(rdata == control, "control word restored by the write-back");
    check(faults.size() == 0 && ecc_corrected[ARR_UPDATE] == update_ce + 3,
          "no event from the read-back");
  endtask

  // Host reads and the scrub of the update RAM get their turn between items
  // of a steady run of one type, without moving the items apart
  int unsigned update_wraps = 0;
  int unsigned feature_wraps = 0;
  int unsigned other_wraps = 0;

  always @(negedge clk) begin
    if (rst_n) begin
      update_wraps  += 32'(scrub_wrap[ARR_UPDATE]);
      feature_wraps += 32'(scrub_wrap[ARR_FEATURE]);
      other_wraps   += 32'($countones(scrub_wrap) - scrub_wrap[ARR_UPDATE]
                            - scrub_wrap[ARR_FEATURE]);
    end
  end

  task automatic test_port_under_traffic();
    fld_item_t                                       message;
    ctx_rsp_t                                        response;
    int unsigned                                     gap;
    int unsigned                                     wraps;
    int unsigned                                     wraps_feature;
    int unsigned                                     update_ce;
    logic        [2*STATE_WORDS-1:0][REG_DATA_W-1:0] program_words;
    logic        [   REG_DATA_W-1:0]                 rdata;
    logic                                            error;

    scrub_cfg.enable = 1'b0;
    repeat (10) @(negedge clk);
    faults.delete();
    for (int unsigned w = 0; w < 2 * STATE_WORDS; w++) begin
      reg_access(1'b0, 16'h1000 + 16'(128 * 7 + 4 * w), '0, program_words[w], error);
    end
    update_ce = ecc_corrected[ARR_UPDATE] + ecc_uncorrected[ARR_UPDATE];

    message           = '0;
    message.kind      = FLD_MSG;
    message.msg_type  = 4'd7;
    response          = '0;
    response.msg_type = 4'd7;
    response.skip     = 1'b1;
    scrub_cfg         = '{enable: 1'b1, interval: 16'd1};
    wraps             = update_wraps;
    wraps_feature     = feature_wraps;
    fork
      send_run(message, response, 700, gap);
      begin
        repeat (40) @(negedge clk);
        for (int unsigned w = 0; w < 2 * STATE_WORDS; w++) begin
          reg_access(1'b0, 16'h1000 + 16'(128 * 7 + 4 * w), '0, rdata, error);
          check(rdata == program_words[w], $sformatf("update word %0d read under traffic", w));
        end
      end
    join
    scrub_cfg = '{enable: 1'b1, interval: 16'd16};
    check(gap == ITEM_INTERVAL, $sformatf("items %0d cycles apart beside host and scrub", gap));
    check(update_wraps > wraps, "update scrub pass completed under traffic");
    check(feature_wraps > wraps_feature, "feature scrub pass completed under traffic");
    check(other_wraps == 0, "scrub passes only of the unit's own arrays");
    repeat (20) @(negedge clk);
    check(faults.size() == 0, "no fault under traffic");
    check(ecc_corrected[ARR_UPDATE] + ecc_uncorrected[ARR_UPDATE] == update_ce,
          "no update event under traffic");
  endtask

  // A message whose state version is unreadable updates nothing and makes no
  // request, but it still reads every program word, so a flip is found
  task automatic test_unreadable_version();
    fld_item_t   message;
    ctx_rsp_t    response;
    int unsigned feature_ce;
    int unsigned suppressed_before;

    scrub_cfg.enable = 1'b0;
    repeat (10) @(negedge clk);
    faults.delete();
    write_flipped(16'h1800 + 16'(4 * 23), ARR_FEATURE, 8'd4, 1'b0);
    check(faults.size() == 0, "no fault from the flipped write");
    feature_ce        = ecc_corrected[ARR_FEATURE];
    suppressed_before = suppressed;

    message                = '0;
    message.kind           = FLD_MSG;
    message.msg_type       = 4'd5;
    message.evaluate       = 1'b1;
    message.tag.pkt_id     = 32'h0BAD_5747;
    response               = '0;
    response.stale         = 1'b1;
    response.suppress_eval = 1'b1;
    response.ctx_id        = 7'd21;
    response.instrument    = 10'd9;
    response.epoch_eff     = 32'd5;
    response.ctx.epoch     = ~32'd5;
    response.msg_type      = message.msg_type;
    wb_expect.push_back('{ctx_id: 7'd21, instrument: 10'd9, modified: 1'b0, ctx: response.ctx});
    send_item(message, response);
    wait_fault(FAULT_ECC_CORRECTED, ARR_FEATURE, 16'd23, 32'h0BAD_5747,
               "feature word read for an unreadable version");
    repeat (20) @(negedge clk);
    check(faults.size() == 0, "one fault for the unreadable version");
    check(ecc_corrected[ARR_FEATURE] == feature_ce + 1,
          "feature word counted once for an unreadable version");
    check(suppressed == suppressed_before + 1, "evaluation of an unreadable version suppressed");
    check(eval_seen == eval_expect.size(), "no request for an unreadable version");
    check(wb_seen == wb_expect.size(), "unchanged write-back of an unreadable version");
  endtask

  // ===========================================================================
  // Scrub read against a host write of the same FEATURE word
  // ===========================================================================

  localparam int unsigned MEET_INTERVAL = 8;
  localparam int unsigned MEET_LIMIT = 4 * FEATURES * MEET_INTERVAL;

  // The cycle of a scrub read is not visible at the ports, so the cycles in
  // which the tables take a scrub read and a host write of each word are
  // taken from inside the unit
  int unsigned feature_scrub_cycle[FEATURES] = '{default: 0};
  int unsigned feature_write_cycle[FEATURES] = '{default: 0};
  int unsigned meet_scrub_first = 0;
  int unsigned meet_write_first = 0;
  int unsigned meet_next_cycle = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.u_tables.feat_scrub_req) begin
        feature_scrub_cycle[u_dut.u_tables.feat_scrub_addr] = cycle;
      end
      if (u_dut.u_tables.feat_host_write) begin
        feature_write_cycle[u_dut.u_tables.feat_port_addr] = cycle;
      end
    end
  end

  task automatic wait_feature_scrub(input int unsigned word, input int unsigned after,
                                    input string what);
    int unsigned waited = 0;
    while (feature_scrub_cycle[word] <= after && waited < MEET_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    check(feature_scrub_cycle[word] > after, $sformatf("%s: no scrub read of word %0d", what,
                                                       word));
  endtask

  // Word j holds a single flip, and the host writes a new value offset cycles
  // from the cycle in which the scrub is due to read the word. The host value
  // must stand, and the flip counts once if the scrub read came first.
  //
  // The UPDATE scrub runs on the same interval, and its check holds a host
  // FEATURE access in the cycle after an UPDATE scrub read. With shift set, a
  // host read at the next scrub read moves the FEATURE scrub two cycles behind
  // the UPDATE scrub, so that a host write can also be taken in the cycle
  // after the FEATURE scrub read.
  task automatic scrub_meets_write(input int unsigned j, input logic [7:0] flip_bit,
                                   input int offset, input bit shift);
    logic        [REG_ADDR_W-1:0] addr;
    logic        [REG_DATA_W-1:0] original;
    logic        [REG_DATA_W-1:0] value;
    logic        [REG_DATA_W-1:0] rdata;
    logic                         error;
    int unsigned                  previous;
    int unsigned                  start;
    int unsigned                  due;
    int unsigned                  read_cycle;
    int unsigned                  write_cycle;
    int unsigned                  feature_ce;
    int unsigned                  feature_ue;
    int unsigned                  update_events;
    bit                           scrub_first;
    string                        what;

    what     = $sformatf("FEATURE word %0d, host write at %0d, shift %0d", j, offset, shift);
    addr     = REG_BASE_FEATURE + REG_ADDR_W'(4 * j);
    previous = (j + FEATURES - 1) % FEATURES;

    // Scrub just past the word, then one bit of the word flipped
    start = cycle;
    scrub_cfg = '{enable: 1'b1, interval: 16'(MEET_INTERVAL)};
    wait_feature_scrub(j, start, what);
    due = feature_scrub_cycle[j] + MEET_INTERVAL;
    flip_word(addr, ARR_FEATURE, flip_bit, 8'd0, 1'b0, original);
    check(ecc_inject.arm == 1'b0, $sformatf("%s: flip applied", what));
    value         = original ^ 32'h0000_2A55;
    feature_ce    = ecc_corrected[ARR_FEATURE];
    feature_ue    = ecc_uncorrected[ARR_FEATURE];
    update_events = ecc_corrected[ARR_UPDATE] + ecc_uncorrected[ARR_UPDATE];
    faults.delete();
    if (shift) begin
      while (cycle < due) begin
        @(negedge clk);
      end
      reg_access(1'b0, REG_BASE_FEATURE + REG_ADDR_W'(4 * ((j + 32) % FEATURES)), '0, rdata,
                 error);
    end

    // The scrub reads the word MEET_INTERVAL cycles after the word before it
    start = cycle;
    wait_feature_scrub(previous, start, what);
    due = feature_scrub_cycle[previous] + MEET_INTERVAL;
    while (int'(cycle) < int'(due) + offset) begin
      @(negedge clk);
    end
    reg_access(1'b1, addr, value, rdata, error);
    check(!error, $sformatf("%s: write accepted", what));
    wait_feature_scrub(j, start, what);
    scrub_cfg.enable = 1'b0;

    read_cycle  = feature_scrub_cycle[j];
    write_cycle = feature_write_cycle[j];
    check(write_cycle > start && read_cycle != write_cycle, $sformatf(
          "%s: scrub read in cycle %0d, host write in cycle %0d", what, read_cycle, write_cycle));
    scrub_first = read_cycle < write_cycle;
    meet_scrub_first += 32'(scrub_first);
    meet_write_first += 32'(!scrub_first);
    meet_next_cycle  += 32'(read_cycle == write_cycle + 1);
    $display("%s: due %0d, scrub read %0d, host write %0d", what, due, read_cycle, write_cycle);

    reg_access(1'b0, addr, '0, rdata, error);
    check(rdata == (value & 32'h0000_3FFF), $sformatf("%s: read %h, host wrote %h", what, rdata,
                                                     value & 32'h0000_3FFF));
    repeat (4) @(negedge clk);
    check(ecc_corrected[ARR_FEATURE] - feature_ce == 32'(scrub_first)
          && ecc_uncorrected[ARR_FEATURE] == feature_ue, $sformatf(
          "%s: FEATURE events %0d/%0d, scrub read first %0d", what,
          ecc_corrected[ARR_FEATURE] - feature_ce, ecc_uncorrected[ARR_FEATURE] - feature_ue,
          scrub_first));
    check(ecc_corrected[ARR_UPDATE] + ecc_uncorrected[ARR_UPDATE] == update_events,
          $sformatf("%s: no UPDATE event", what));
    if (scrub_first) begin
      wait_fault(FAULT_ECC_CORRECTED, ARR_FEATURE, 16'(j), '0, what);
    end
    check(faults.size() == 0, $sformatf("%s: %0d faults left", what, faults.size()));

    reg_access(1'b1, addr, original, rdata, error);
  endtask

  // Host writes swept across the scrub read of two words, in both phases of
  // the two scrubs
  task automatic test_scrub_meets_write();
    int unsigned words[2] = '{19, 50};

    scrub_cfg.enable = 1'b0;
    repeat (10) @(negedge clk);
    foreach (words[w]) begin
      for (int offset = -3; offset <= 3; offset++) begin
        scrub_meets_write(words[w], 8'((5 * w + 3 * (offset + 3)) % 20), offset, w == 1);
      end
    end
    check(meet_scrub_first != 0 && meet_write_first != 0 && meet_next_cycle != 0, $sformatf(
          "sweep: scrub read first %0d, host write first %0d, scrub read next cycle %0d",
          meet_scrub_first, meet_write_first, meet_next_cycle));
    $display("FEATURE host writes: %0d after the scrub read, %0d before, %0d in the cycle before",
             meet_scrub_first, meet_write_first, meet_next_cycle);
    scrub_cfg = '{enable: 1'b1, interval: 16'd16};
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    logic [REG_DATA_W-1:0] rdata;
    logic                  error;
    load_vectors();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    while (!init_done) @(negedge clk);
    check(!busy, "idle after reset");
    load_program();

    fork
      drive_fields();
      drive_responses();
    join
    repeat (40) @(negedge clk);

    check(wb_seen == wb_expect.size(), $sformatf("write-backs %0d of %0d", wb_seen,
                                                 wb_expect.size()));
    check(eval_seen == eval_expect.size(), $sformatf("evaluations %0d of %0d", eval_seen,
                                                     eval_expect.size()));
    check(token_seen == token_expect.size(), $sformatf("tokens %0d of %0d", token_seen,
                                                       token_expect.size()));
    check(evaluations == expect_counts[4], $sformatf("EVALUATIONS %0d expected %0d",
                                                     evaluations, expect_counts[4]));
    check(suppressed == expect_counts[5], $sformatf("EVAL_SUPPRESSED %0d expected %0d",
                                                    suppressed, expect_counts[5]));
    check(!busy, "idle at the end");
    check(faults.size() == 0, "no fault without an injected error");

    test_single_bit();
    test_double_bit();
    test_same_message();
    test_host_meets_write_back();
    test_same_type_back_to_back();
    test_port_under_traffic();
    test_unreadable_version();
    test_scrub_meets_write();

    $display("%0d items, %0d write-backs, %0d evaluations, %0d cycles", items.size(), wb_seen,
             eval_seen, cycle);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
