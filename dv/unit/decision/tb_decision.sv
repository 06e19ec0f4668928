// =============================================================================
// tb_decision.sv : decision unit test with a stalled and a random sink
// =============================================================================

module tb_decision;

  import sgb_pkg::*;

  localparam int unsigned INSTRUMENTS     = 256;
  localparam int unsigned SCORE_DELAY     = 20;
  localparam int unsigned WATCHDOG_CYCLES = 200000;

  localparam logic [15:0] THR_UPPER    = 16'h2100;
  localparam logic [15:0] THR_LOWER    = 16'h2104;
  localparam logic [15:0] THR_INSTR    = 16'h2108;
  localparam logic [15:0] OUT_STATUS   = 16'h210C;
  localparam logic [15:0] THR_UPPER_RB = 16'h2110;
  localparam logic [15:0] THR_LOWER_RB = 16'h2114;

  localparam int CMD_THRESHOLD = 0;
  localparam int CMD_PHASE     = 1;
  localparam int CMD_SCORE     = 2;
  localparam int CMD_TOKEN     = 3;
  localparam int CMD_RELEASE   = 4;
  localparam int CMD_INJECT    = 5;
  localparam int CMD_VERIFY    = 6;
  localparam int CMD_END       = 9;

  // ===========================================================================
  // Clock, reset and device
  // ===========================================================================

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1.5625 clk = !clk;

  score_t             score;
  logic [1:0]         slot_usable;
  logic               issue_suppress;
  thr_prefetch_t      prefetch;
  logic [DATA_W-1:0]  tdata;
  logic [KEEP_W-1:0]  tkeep;
  logic               tvalid;
  logic               tlast;
  logic               tready;
  logic               busy;
  reg_req_t           reg_req;
  reg_rsp_t           reg_rsp;
  count_inc_t         count_inc;
  fault_t             fault;
  ecc_counts_t        ecc_count;
  scrub_cfg_t         scrub_cfg;
  ecc_inject_t        ecc_inject;
  logic               inject_done;
  logic               init_done;
  logic [ARRAYS-1:0]  scrub_wrap;

  sgb_decision #(
    .INSTRUMENTS     (INSTRUMENTS)
  ) u_dut (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .score_i          (score),
    .slot_usable_i    (slot_usable),
    .issue_suppress_i (issue_suppress),
    .prefetch_i       (prefetch),
    .m_axis_tdata_o   (tdata),
    .m_axis_tkeep_o   (tkeep),
    .m_axis_tvalid_o  (tvalid),
    .m_axis_tlast_o   (tlast),
    .m_axis_tready_i  (tready),
    .busy_o           (busy),
    .reg_req_i        (reg_req),
    .reg_rsp_o        (reg_rsp),
    .count_inc_o      (count_inc),
    .fault_o          (fault),
    .ecc_count_o      (ecc_count),
    .scrub_cfg_i      (scrub_cfg),
    .ecc_inject_i     (ecc_inject),
    .inject_done_o    (inject_done),
    .init_done_o      (init_done),
    .scrub_wrap_o     (scrub_wrap)
  );

  int errors;

  task automatic check(logic condition, string what);
    if (!condition) begin
      $display("ERROR: %s", what);
      errors++;
    end
  endtask

  // ===========================================================================
  // Register access
  // ===========================================================================

  `include "tb_reg_bus.svh"
  `include "tb_reg_checks.svh"

  // ===========================================================================
  // Scores and tokens, each due SCORE_DELAY cycles after its prefetch
  // ===========================================================================

  longint  cycle;
  longint  due_cycle [$];
  score_t  due_item [$];

  always @(posedge clk) cycle <= cycle + 1;

  always @(negedge clk) begin
    score = '0;
    if (due_item.size() != 0 && due_cycle[0] == cycle) begin
      score = due_item.pop_front();
      void'(due_cycle.pop_front());
    end
  end

  // ===========================================================================
  // Suppressions at issue, counted by the unit beside its own
  // ===========================================================================

  logic        suppress_on;
  int unsigned suppress_rng;
  int          issue_suppressions;

  always @(negedge clk) begin
    suppress_rng   = suppress_rng * 1103515245 + 12345;
    issue_suppress = suppress_on && ((suppress_rng >> 16) % 6 == 0);
  end

  always @(posedge clk) begin
    if (rst_n && issue_suppress) issue_suppressions++;
  end

  // ===========================================================================
  // Sink and record check
  // ===========================================================================

  int          sink_mode;
  int unsigned rng_state;
  logic [63:0] expected_beat [$];
  int          beat_number;
  int          records_seen;

  always @(negedge clk) begin
    rng_state = rng_state * 1103515245 + 12345;
    unique case (sink_mode)
      0:       tready = (rng_state >> 16) % 4 != 0;
      1:       tready = 1'b1;
      default: tready = 1'b0;
    endcase
  end

  always @(posedge clk) begin
    if (rst_n && tvalid && tready) begin
      check(tkeep == 8'hFF, "tkeep not all ones");
      check(tlast == (beat_number == 1), $sformatf("tlast %0d on beat %0d", tlast, beat_number));
      if (expected_beat.size() == 0) begin
        check(1'b0, $sformatf("unexpected beat %h", tdata));
      end else begin
        automatic logic [63:0] expected = expected_beat.pop_front();
        check(tdata == expected, $sformatf("record %0d beat %0d: %h, expected %h", records_seen,
                                           beat_number, tdata, expected));
      end
      if (beat_number == 1) records_seen++;
      beat_number = 1 - beat_number;
    end
  end

  int counters [7];

  always @(posedge clk) begin
    if (rst_n) begin
      counters[0] += int'(count_inc[CNT_SIGNALS]);
      counters[1] += int'(count_inc[CNT_CONFIRMS]);
      counters[2] += int'(count_inc[CNT_RETRACTS]);
      counters[3] += int'(count_inc[CNT_RECORDS_DROPPED]);
      counters[4] += int'(count_inc[CNT_NAN_SCORES]);
      counters[5] += int'(count_inc[CNT_EVAL_SUPPRESSED_ECC]);
      counters[6] += int'(count_inc[CNT_EVAL_SUPPRESSED_MODEL]);
    end
  end

  int     drop_faults;
  int     ue_faults;
  int     other_faults;
  int     injections;
  int     threshold_ue_count;
  int     other_ecc_count;
  int     out_ce_count;
  int     out_ue_count;
  fault_t out_faults [$];

  always @(posedge clk) begin
    if (rst_n && inject_done) injections++;
  end

  // Faults of the record FIFO are kept whole and compared at the end
  always @(posedge clk) begin
    if (rst_n && fault.valid) begin
      if (fault.code == FAULT_OUTPUT_FULL) begin
        drop_faults++;
      end else if (fault.array == 8'(ARR_OUT_FIFO)) begin
        out_faults.push_back(fault);
      end else if (fault.array != 8'(ARR_THRESHOLD)) begin
        other_faults++;
      end else if (fault.code == FAULT_ECC_UNCORRECTED) begin
        ue_faults++;
      end
    end
    if (rst_n) begin
      threshold_ue_count += int'(ecc_count[ARR_THRESHOLD].uncorrected);
      out_ce_count       += int'(ecc_count[ARR_OUT_FIFO].corrected);
      out_ue_count       += int'(ecc_count[ARR_OUT_FIFO].uncorrected);
      for (int a = 0; a < ARRAYS; a++) begin
        if (a != int'(ARR_THRESHOLD) && a != int'(ARR_OUT_FIFO) && ecc_count[a] != '0) begin
          other_ecc_count++;
        end
      end
    end
  end

  // ===========================================================================
  // Command stream
  // ===========================================================================

  task automatic wait_quiet();
    logic [31:0] status;
    while (due_item.size() != 0) @(posedge clk);
    repeat (4) @(posedge clk);
    reg_poll(OUT_STATUS, 32'h3F, '0, 0, WATCHDOG_CYCLES, "output FIFO empty", status);
  endtask

  task automatic threshold(int instrument, logic [31:0] upper, logic [31:0] lower, int inject);
    logic [31:0] value;
    reg_write(THR_UPPER, upper, 1'b0, "THR_UPPER");
    reg_write(THR_LOWER, lower, 1'b0, "THR_LOWER");
    if (inject != 0) begin
      ecc_inject_t arming;
      arming            = '0;
      arming.arm        = 1'b1;
      arming.array      = ARR_THRESHOLD;
      arming.bit_a      = 8'd3;
      arming.bit_b      = 8'd40;
      arming.double_bit = 1'b1;
      @(negedge clk);
      ecc_inject = arming;
    end
    reg_write(THR_INSTR, 32'(instrument), 1'b0, "THR_INSTR commit");
    if (inject != 0) begin
      while (injections == 0) @(posedge clk);
      @(negedge clk);
      ecc_inject = '0;
      return;
    end
    reg_read(THR_INSTR, value);
    check(value == 32'(instrument), "THR_INSTR reads back the instrument");
    reg_read(THR_UPPER_RB, value);
    check(value == upper, $sformatf("upper readback %h, expected %h", value, upper));
    reg_read(THR_LOWER_RB, value);
    check(value == lower, $sformatf("lower readback %h, expected %h", value, lower));

    // READ set: select instrument 0, never written, without a commit
    reg_write(THR_INSTR, 32'h8000_0000, 1'b0, "THR_INSTR read");
    reg_read(THR_UPPER_RB, value);
    check(value == FP_POS_INF, "READ write loads the upper threshold of instrument 0");
    reg_read(THR_LOWER_RB, value);
    check(value == FP_NEG_INF, "READ write loads the lower threshold of instrument 0");
  endtask

  // Armed until the record FIFO takes the flip, while scores go on. An
  // earlier arming must have taken its flip first.
  int out_inject_mark;

  task automatic inject_record(logic double_bit, logic [7:0] bit_a, logic [7:0] bit_b);
    ecc_inject_t arming;
    while (ecc_inject.arm) @(negedge clk);
    arming            = '0;
    arming.arm        = 1'b1;
    arming.array      = ARR_OUT_FIFO;
    arming.bit_a      = bit_a;
    arming.bit_b      = bit_b;
    arming.double_bit = double_bit;
    @(negedge clk);
    out_inject_mark = injections;
    ecc_inject      = arming;
    fork
      begin
        wait (injections != out_inject_mark);
        @(negedge clk);
        ecc_inject = '0;
      end
    join_none
  endtask

  task automatic run_commands();
    int     fd;
    int     kind;
    int     a [10];
    score_t item;
    fd = $fopen("commands.txt", "r");
    if (fd == 0) $fatal(1, "cannot open commands.txt");
    forever begin
      if ($fscanf(fd, "%d", kind) != 1) $fatal(1, "commands.txt is malformed");
      unique case (kind)
        CMD_THRESHOLD: begin
          void'($fscanf(fd, "%d %d %d %d", a[0], a[1], a[2], a[3]));
          threshold(a[0], 32'(a[1]), 32'(a[2]), a[3]);
        end
        CMD_PHASE: begin
          void'($fscanf(fd, "%d", a[0]));
          wait_quiet();
          sink_mode = (a[0] != 0) ? 2 : 0;
        end
        CMD_SCORE: begin
          void'($fscanf(fd, "%d %d %d %d %d %d %d %d %d", a[0], a[1], a[2], a[3], a[4], a[5],
                        a[6], a[7], a[8]));
          item                      = '0;
          item.valid                = 1'b1;
          item.etag.instrument      = instr_t'(a[0]);
          item.etag.tag.pkt_id      = pkt_id_t'(a[1]);
          item.etag.tag.msg_idx     = 8'(a[2]);
          item.score                = 32'(a[3]);
          item.flags                = 5'(a[4]);
          item.ue                   = a[5] != 0;
          item.etag.tag.model_slot  = a[6] != 0;
          item.etag.symbol          = 14'(a[7]);
          @(negedge clk);
          prefetch = '{valid: 1'b1, instrument: instr_t'(a[0]), pkt_id: pkt_id_t'(a[1])};
          due_cycle.push_back(cycle + longint'(SCORE_DELAY));
          due_item.push_back(item);
          @(negedge clk);
          prefetch = '0;
          repeat (a[8] - 1) @(negedge clk);
        end
        CMD_TOKEN: begin
          void'($fscanf(fd, "%d %d %d", a[0], a[1], a[2]));
          item              = '0;
          item.valid        = 1'b1;
          item.is_token     = 1'b1;
          item.token.pkt_id = pkt_id_t'(a[0]);
          item.token.commit = a[1] != 0;
          @(negedge clk);
          due_cycle.push_back(cycle + longint'(SCORE_DELAY));
          due_item.push_back(item);
          repeat (a[2]) @(negedge clk);
        end
        CMD_INJECT: begin
          void'($fscanf(fd, "%d %d %d", a[0], a[1], a[2]));
          inject_record(a[0] != 0, 8'(a[1]), 8'(a[2]));
        end
        CMD_VERIFY: begin
          void'($fscanf(fd, "%d", a[0]));
          while (due_item.size() != 0) @(posedge clk);
          @(negedge clk);
          slot_usable[a[0]] = 1'b0;
          repeat (2) @(negedge clk);
          slot_usable[a[0]] = 1'b1;
        end
        CMD_RELEASE: begin
          void'($fscanf(fd, "%d", a[0]));
          while (due_item.size() != 0) @(posedge clk);
          repeat (40) @(posedge clk);
          sink_mode = 1;
          wait_quiet();
        end
        default: break;
      endcase
    end
    $fclose(fd);
  endtask

  task automatic reset_check();
    score_t      item;
    logic [31:0] value;
    threshold(9, 32'h0000_0000, 32'h8000_0000, 0);
    sink_mode = 2;
    for (int n = 0; n < 3; n++) begin
      item                 = '0;
      item.valid           = 1'b1;
      item.etag.instrument = instr_t'(9);
      item.etag.tag.pkt_id = pkt_id_t'(1000);
      item.score           = 32'h3F80_0000;
      @(negedge clk);
      prefetch = '{valid: 1'b1, instrument: instr_t'(9), pkt_id: pkt_id_t'(1000)};
      due_cycle.push_back(cycle + longint'(SCORE_DELAY));
      due_item.push_back(item);
      @(negedge clk);
      prefetch = '0;
      repeat (3) @(negedge clk);
    end
    while (due_item.size() != 0) @(posedge clk);
    repeat (2) @(posedge clk);
    check(tvalid, "a record waits at the stalled sink");
    @(negedge clk);
    rst_n = 1'b0;
    @(posedge clk);
    check(!tvalid && !reg_rsp.ready, "outputs low in reset");
    repeat (3) @(negedge clk);
    expected_beat.delete();
    beat_number = 0;
    sink_mode   = 1;
    rst_n       = 1'b1;
    reg_read(THR_UPPER, value);
    check(value == FP_POS_INF, "first access after reset");
    check(!tvalid, "nothing sent after reset");
    do @(posedge clk); while (!init_done);
    reg_write(THR_INSTR, 32'h8000_0009, 1'b0, "THR_INSTR read after reset");
    reg_read(THR_UPPER_RB, value);
    check(value == FP_POS_INF, "thresholds initialized again");
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    int          fd;
    logic [63:0] beat0;
    logic [63:0] beat1;
    int          expected_counters [7];
    int          out_expected [$][3];
    int          out_fault_row [3];
    logic [31:0] status;

    errors       = 0;
    cycle        = 0;
    beat_number  = 0;
    records_seen = 0;
    drop_faults  = 0;
    ue_faults    = 0;
    threshold_ue_count = 0;
    other_ecc_count    = 0;
    injections   = 0;
    other_faults = 0;
    out_ce_count = 0;
    out_ue_count = 0;
    counters     = '{0, 0, 0, 0, 0, 0, 0};
    slot_usable  = 2'b11;
    suppress_on  = 1'b0;
    suppress_rng = 11;
    issue_suppressions = 0;
    rng_state    = 5;
    sink_mode    = 1;
    rst_n        = 1'b0;
    prefetch     = '0;
    reg_req      = '0;
    scrub_cfg    = '0;
    ecc_inject   = '0;

    fd = $fopen("records.txt", "r");
    if (fd == 0) $fatal(1, "cannot open records.txt");
    while ($fscanf(fd, "%h %h", beat0, beat1) == 2) begin
      expected_beat.push_back(beat0);
      expected_beat.push_back(beat1);
    end
    $fclose(fd);
    fd = $fopen("counters.txt", "r");
    if (fd == 0) $fatal(1, "cannot open counters.txt");
    for (int i = 0; i < 7; i++) begin
      if ($fscanf(fd, "%d", expected_counters[i]) != 1) $fatal(1, "counters.txt is short");
    end
    $fclose(fd);
    fd = $fopen("out_faults.txt", "r");
    if (fd == 0) $fatal(1, "cannot open out_faults.txt");
    while ($fscanf(fd, "%d %d %d", out_fault_row[0], out_fault_row[1], out_fault_row[2]) == 3) begin
      out_expected.push_back(out_fault_row);
    end
    $fclose(fd);

    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    do @(posedge clk); while (!init_done);

    reg_read(THR_UPPER, status);
    check(status == FP_POS_INF, "THR_UPPER resets to +inf");
    reg_read(THR_LOWER, status);
    check(status == FP_NEG_INF, "THR_LOWER resets to -inf");
    suppress_on = 1'b1;
    run_commands();
    suppress_on = 1'b0;
    repeat (20) @(posedge clk);
    expected_counters[6] += issue_suppressions;

    check(expected_beat.size() == 0, $sformatf("%0d beats never sent", expected_beat.size()));
    for (int i = 0; i < 7; i++) begin
      check(counters[i] == expected_counters[i], $sformatf("counter %0d is %0d, expected %0d", i,
                                                           counters[i], expected_counters[i]));
    end
    check(drop_faults == expected_counters[3], "one fault per dropped record");
    check(ue_faults == 1, "one uncorrectable threshold fault");
    check(threshold_ue_count == 1, "one uncorrectable threshold word counted");
    check(other_ecc_count == 0, "ECC counts only for the unit's own arrays");
    check(other_faults == 0, "faults only for the unit's own arrays");

    // Record FIFO: one fault and one count per flipped record, naming its
    // entry and the packet in its first beat
    check(out_faults.size() == out_expected.size(), $sformatf(
          "%0d record FIFO faults, expected %0d", out_faults.size(), out_expected.size()));
    foreach (out_expected[i]) begin
      if (i < out_faults.size()) begin
        fault_code_e code;
        code = (out_expected[i][0] != 0) ? FAULT_ECC_UNCORRECTED : FAULT_ECC_CORRECTED;
        check(out_faults[i].code == code && out_faults[i].index == 16'(out_expected[i][1])
              && out_faults[i].pkt_id == pkt_id_t'(out_expected[i][2]), $sformatf(
              "record FIFO fault %0d: code %0d entry %0d packet %0d, expected %0d %0d %0d", i,
              out_faults[i].code, out_faults[i].index, out_faults[i].pkt_id, code,
              out_expected[i][1], out_expected[i][2]));
      end
    end
    begin
      int ue_expected;
      ue_expected = 0;
      foreach (out_expected[i]) ue_expected += int'(out_expected[i][0] != 0);
      check(out_ce_count == out_expected.size() - ue_expected && out_ue_count == ue_expected,
            $sformatf("record FIFO ECC counts %0d and %0d, expected %0d and %0d", out_ce_count,
                      out_ue_count, out_expected.size() - ue_expected, ue_expected));
    end
    reg_read(OUT_STATUS, status);
    check(status == '0, "output empty and nothing reserved");
    check(!busy, "idle at the end");
    $display("%0d records, %0d dropped", records_seen, counters[3]);

    // Reset with a record on the wire and more queued: the record is cut,
    // and the first access after reset is answered
    reset_check();
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: test did not finish");
  end

endmodule
