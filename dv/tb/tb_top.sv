// =============================================================================
// tb_top.sv : top-level testbench of sgb_top
// =============================================================================

module tb_top #(
  parameter int unsigned LANES       = 16,
  parameter int unsigned INSTRUMENTS = 1024
);

  import sgb_pkg::*;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  localparam int MAX_GROUPS = 8;

  logic                  clk;
  logic                  rst_n;

  logic [DATA_W-1:0]     s_axis_tdata;
  logic [KEEP_W-1:0]     s_axis_tkeep;
  logic                  s_axis_tvalid;
  logic                  s_axis_tlast;
  logic                  s_axis_tuser;
  logic                  s_axis_tready;
  logic [DATA_W-1:0]     m_axis_tdata;
  logic [KEEP_W-1:0]     m_axis_tkeep;
  logic                  m_axis_tvalid;
  logic                  m_axis_tlast;
  logic                  m_axis_tready;
  logic [REG_ADDR_W-1:0] awaddr;
  logic [2:0]            awprot;
  logic                  awvalid;
  logic                  awready;
  logic [REG_DATA_W-1:0] wdata;
  logic [3:0]            wstrb;
  logic                  wvalid;
  logic                  wready;
  logic [1:0]            bresp;
  logic                  bvalid;
  logic                  bready;
  logic [REG_ADDR_W-1:0] araddr;
  logic [2:0]            arprot;
  logic                  arvalid;
  logic                  arready;
  logic [REG_DATA_W-1:0] rdata;
  logic [1:0]            rresp;
  logic                  rvalid;
  logic                  rready;
  logic                  irq;

  initial clk = 1'b0;
  // Period of 4 time units: inputs change at the falling edge and outputs are
  // sampled one unit later, before the next rising edge.
  always #2 clk = ~clk;

  sgb_top #(
    .LANES      (LANES),
    .INSTRUMENTS(INSTRUMENTS)
  ) dut (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .s_axis_tdata_i  (s_axis_tdata),
    .s_axis_tkeep_i  (s_axis_tkeep),
    .s_axis_tvalid_i (s_axis_tvalid),
    .s_axis_tlast_i  (s_axis_tlast),
    .s_axis_tuser_i  (s_axis_tuser),
    .s_axis_tready_o (s_axis_tready),
    .m_axis_tdata_o  (m_axis_tdata),
    .m_axis_tkeep_o  (m_axis_tkeep),
    .m_axis_tvalid_o (m_axis_tvalid),
    .m_axis_tlast_o  (m_axis_tlast),
    .m_axis_tready_i (m_axis_tready),
    .s_axil_awaddr_i (awaddr),
    .s_axil_awprot_i (awprot),
    .s_axil_awvalid_i(awvalid),
    .s_axil_awready_o(awready),
    .s_axil_wdata_i  (wdata),
    .s_axil_wstrb_i  (wstrb),
    .s_axil_wvalid_i (wvalid),
    .s_axil_wready_o (wready),
    .s_axil_bresp_o  (bresp),
    .s_axil_bvalid_o (bvalid),
    .s_axil_bready_i (bready),
    .s_axil_araddr_i (araddr),
    .s_axil_arprot_i (arprot),
    .s_axil_arvalid_i(arvalid),
    .s_axil_arready_o(arready),
    .s_axil_rdata_o  (rdata),
    .s_axil_rresp_o  (rresp),
    .s_axil_rvalid_o (rvalid),
    .s_axil_rready_i (rready),
    .irq_o           (irq)
  );

  tb_mac_source mac (
    .clk_i   (clk),
    .tdata_o (s_axis_tdata),
    .tkeep_o (s_axis_tkeep),
    .tvalid_o(s_axis_tvalid),
    .tlast_o (s_axis_tlast),
    .tuser_o (s_axis_tuser)
  );

  tb_sink sink (
    .clk_i   (clk),
    .tready_o(m_axis_tready)
  );

  tb_axil_host host (
    .clk_i    (clk),
    .awaddr_o (awaddr),
    .awprot_o (awprot),
    .awvalid_o(awvalid),
    .awready_i(awready),
    .wdata_o  (wdata),
    .wstrb_o  (wstrb),
    .wvalid_o (wvalid),
    .wready_i (wready),
    .bresp_i  (bresp),
    .bvalid_i (bvalid),
    .bready_o (bready),
    .araddr_o (araddr),
    .arprot_o (arprot),
    .arvalid_o(arvalid),
    .arready_i(arready),
    .rdata_i  (rdata),
    .rresp_i  (rresp),
    .rvalid_i (rvalid),
    .rready_o (rready)
  );

  // ===========================================================================
  // Errors
  // ===========================================================================

  int errors;
  int host_line;
  int max_errors;

  function automatic void fail(input string text);
    errors++;
    if (errors <= max_errors) begin
      $display("ERROR cycle %0d: %s", mac.cycle, text);
    end
  endfunction

  // ===========================================================================
  // Limits and expected records
  // ===========================================================================

  longint      watchdog = 64'd10_000_000;
  int          phase_count = 1;
  int          latency_limit[int];
  bit          loose_group[int];
  int          rec_phase[$];
  logic [63:0] rec_beat0[$];
  logic [63:0] rec_beat1[$];
  int          rec_mark[$];
  int          rec_group[$];
  int          phase_first[int];
  int          phase_size[int];

  task automatic load_limits();
    int    fd;
    string line;
    string key;
    int    a;
    int    b;
    longint value;
    fd = $fopen("limits.txt", "r");
    if (fd == 0) begin
      $fatal(1, "cannot open limits.txt");
    end
    while ($fgets(line, fd) > 0) begin
      void'($sscanf(line, "%s", key));
      if (key == "watchdog") begin
        void'($sscanf(line, "watchdog %d", value));
        watchdog = value;
      end else if (key == "phases") begin
        void'($sscanf(line, "phases %d", a));
        phase_count = a;
      end else if (key == "latency_limit") begin
        void'($sscanf(line, "latency_limit %d %d", a, b));
        latency_limit[a] = b;
      end else if (key == "loose_group") begin
        void'($sscanf(line, "loose_group %d", a));
        loose_group[a] = 1'b1;
      end
    end
    $fclose(fd);
  endtask

  task automatic load_records();
    int          fd;
    string       line;
    int          phase;
    logic [63:0] beat0;
    logic [63:0] beat1;
    int          mark;
    int          group;
    for (int p = 0; p < phase_count; p++) begin
      phase_first[p] = -1;
      phase_size[p]  = 0;
    end
    fd = $fopen("records.txt", "r");
    if (fd == 0) begin
      $fatal(1, "cannot open records.txt");
    end
    while ($fgets(line, fd) > 0) begin
      if ($sscanf(line, "%d %h %h %d %d", phase, beat0, beat1, mark, group) == 5) begin
        if (phase_first[phase] < 0) begin
          phase_first[phase] = rec_phase.size();
        end
        phase_size[phase]++;
        rec_phase.push_back(phase);
        rec_beat0.push_back(beat0);
        rec_beat1.push_back(beat1);
        rec_mark.push_back(mark);
        rec_group.push_back(group);
      end
    end
    $fclose(fd);
  endtask

  // ===========================================================================
  // Output monitor and scoreboard
  // ===========================================================================

  int          phase;
  int          received;
  int          beat_index;
  logic [63:0] got_beat0;
  bit          waiting_first;
  longint      first_cycle;
  longint      latency_max[MAX_GROUPS];
  longint      latency_sum[MAX_GROUPS];
  int          latency_count[MAX_GROUPS];
  int          open_signals[longint];
  bit          closed[longint];
  int          skipped_signals;

  function automatic string describe(input logic [63:0] beat0, input logic [63:0] beat1);
    return $sformatf("kind %0d dropped %0d side %0d slot %0d flags %02h msg %0d packet %0d | %016h",
                     beat0[7:0], beat0[8], beat0[9], beat0[10], beat0[15:11], beat0[23:16],
                     beat0[63:32], beat1);
  endfunction

  function automatic void check_protocol(input logic [63:0] beat0, input logic [63:0] beat1);
    longint packet;
    packet = longint'(beat0[63:32]);
    if (beat0[7:0] == 8'h01) begin
      if (closed.exists(packet)) begin
        fail($sformatf("signal for packet %0d after its confirm or retract", packet));
      end
      open_signals[packet] = open_signals.exists(packet) ? open_signals[packet] + 1 : 1;
    end else if (beat0[7:0] == 8'h02 || beat0[7:0] == 8'h03) begin
      if (!open_signals.exists(packet)) begin
        fail($sformatf("confirm or retract for packet %0d with no signal", packet));
      end else if (closed.exists(packet)) begin
        fail($sformatf("second confirm or retract for packet %0d", packet));
      end else if (beat1[7:0] != 8'(open_signals[packet])) begin
        fail($sformatf("packet %0d closes with count %0d after %0d signals", packet,
                       beat1[7:0], open_signals[packet]));
      end
      closed[packet] = 1'b1;
    end else begin
      fail($sformatf("record kind %02h", beat0[7:0]));
    end
  endfunction

  // Kind, message and packet name a record whatever its content
  function automatic bit same_record(input logic [63:0] expected, input logic [63:0] observed);
    return expected[7:0] == observed[7:0] && expected[23:16] == observed[23:16]
        && expected[63:32] == observed[63:32];
  endfunction

  function automatic void compare(input logic [63:0] beat0, input logic [63:0] beat1);
    int index;
    int mark;
    int group;
    bit loose;
    logic [63:0] beat1_mask;
    longint latency;
    check_protocol(beat0, beat1);

    // A loose group may lose evaluations to a full evaluation queue, so its
    // expected records are matched as a superset of the records sent
    index = phase_first[phase] + received;
    while (received < phase_size[phase] && loose_group.exists(rec_group[index])
           && !same_record(rec_beat0[index], beat0)) begin
      if (rec_beat0[index][7:0] == 8'h01) begin
        skipped_signals++;
      end
      received++;
      index++;
    end

    if (received >= phase_size[phase]) begin
      fail($sformatf("unexpected record %0d of phase %0d: %s", received, phase,
                     describe(beat0, beat1)));
      received++;
      return;
    end
    loose = loose_group.exists(rec_group[index]);
    // the signal count of a loose confirm or retract is checked by check_protocol
    beat1_mask = (loose && beat0[7:0] != 8'h01) ? 64'hFFFF_FFFF_FFFF_FF00 : '1;
    if (beat0 !== rec_beat0[index] || (beat1 & beat1_mask) !== (rec_beat1[index] & beat1_mask))
    begin
      fail($sformatf("record %0d of phase %0d\n  expected %s\n  observed %s", received, phase,
                     describe(rec_beat0[index], rec_beat1[index]), describe(beat0, beat1)));
    end
    mark  = rec_mark[index];
    group = rec_group[index];
    if (mark >= 0) begin
      if (!mac.mark_cycle.exists(mark)) begin
        fail($sformatf("record %0d: its handover beat was never sent", received));
      end else begin
        latency = first_cycle - mac.mark_cycle[mark];
        if (latency > latency_max[group]) begin
          latency_max[group] = latency;
        end
        latency_sum[group] += latency;
        latency_count[group]++;
      end
    end
    received++;
  endfunction

  // Outputs are sampled a moment after the falling edge, so a beat seen valid
  // and ready there is transferred at the next rising edge.
  localparam int SETTLE = 1;

  always begin
    @(negedge clk);
    #(SETTLE);
    if (!rst_n) begin
      beat_index    = 0;
      waiting_first = 1'b1;
    end else begin
      if (m_axis_tvalid && beat_index == 0 && waiting_first) begin
        first_cycle   = mac.cycle;
        waiting_first = 1'b0;
      end
      if (m_axis_tvalid && m_axis_tready) begin
        if (m_axis_tkeep !== 8'hFF) begin
          fail($sformatf("m_axis_tkeep %02h", m_axis_tkeep));
        end
        if (beat_index == 0) begin
          if (m_axis_tlast) begin
            fail("tlast on the first beat of a record");
          end
          got_beat0  = m_axis_tdata;
          beat_index = 1;
        end else begin
          if (!m_axis_tlast) begin
            fail("no tlast on the second beat of a record");
          end
          compare(got_beat0, m_axis_tdata);
          beat_index    = 0;
          waiting_first = 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Reset behaviour at the ports
  // ===========================================================================

  int since_release;

  always begin
    @(negedge clk);
    #(SETTLE);
    if (!rst_n) begin
      since_release = 0;
    end else if (since_release < 1000) begin
      since_release++;
    end
    if ((!rst_n || since_release <= 2) && mac.cycle > 1) begin
      if (s_axis_tready !== 1'b0 || awready !== 1'b0 || wready !== 1'b0 || arready !== 1'b0
          || bvalid !== 1'b0 || rvalid !== 1'b0 || m_axis_tvalid !== 1'b0 || irq !== 1'b0) begin
        fail($sformatf({"port active in reset: tready %b awready %b wready %b arready %b ",
                        "bvalid %b rvalid %b tvalid %b irq %b"}, s_axis_tready, awready, wready,
                       arready, bvalid, rvalid, m_axis_tvalid, irq));
      end
    end
    // a response needs an access of the host model that waits for it
    if (rst_n && bvalid === 1'b1 && !host.write_busy) begin
      fail("write response with no write outstanding");
    end
    if (rst_n && rvalid === 1'b1 && !host.read_busy) begin
      fail("read response with no read outstanding");
    end
  end

  // ===========================================================================
  // Bubble bound
  // ===========================================================================

  // A bubble needs a wait of the bubble interval on the active slot's banks, which
  // only trees occupy, so the bound counts from the first input beat after reset.
  // The snapshot cycle is taken after the write response, which only loosens it.
  localparam logic [15:0] COMMAND_ADDR = REG_BASE_GLOBAL + 16'h0018;

  longint traffic_start;
  longint snapshot_cycle;

  always @(posedge clk) begin
    if (!rst_n) begin
      traffic_start = -1;
    end else if (s_axis_tvalid && traffic_start < 0) begin
      traffic_start = mac.cycle;
    end
  end

  function automatic longint bubble_bound(input int interval);
    if (traffic_start < 0 || snapshot_cycle <= traffic_start || interval <= 0) begin
      return 0;
    end
    return (snapshot_cycle - traffic_start) / longint'(interval);
  endfunction

  always @(posedge clk) begin
    if (mac.cycle > watchdog) begin
      $fatal(1, "watchdog: %0d cycles, host at line %0d", mac.cycle, host_line);
    end
  end

  // ===========================================================================
  // Port cover points
  // ===========================================================================

  cp_tuser_last_beat : cover property (@(posedge clk) disable iff (!rst_n)
    s_axis_tvalid && s_axis_tlast && s_axis_tuser);
  cp_partial_last_beat : cover property (@(posedge clk) disable iff (!rst_n)
    s_axis_tvalid && s_axis_tlast && s_axis_tkeep != 8'hFF);
  cp_input_burst : cover property (@(posedge clk) disable iff (!rst_n)
    s_axis_tvalid [* 8]);
  cp_record_stalled : cover property (@(posedge clk) disable iff (!rst_n)
    m_axis_tvalid && !m_axis_tready);
  cp_record_dropped_flag : cover property (@(posedge clk) disable iff (!rst_n)
    m_axis_tvalid && m_axis_tready && !m_axis_tlast && m_axis_tdata[8]);
  cp_record_retract : cover property (@(posedge clk) disable iff (!rst_n)
    m_axis_tvalid && m_axis_tready && !m_axis_tlast && m_axis_tdata[7:0] == 8'h03);
  cp_records_back_to_back : cover property (@(posedge clk) disable iff (!rst_n)
    m_axis_tvalid && m_axis_tready && m_axis_tlast ##1 m_axis_tvalid);
  cp_interrupt : cover property (@(posedge clk) disable iff (!rst_n) irq);
  cp_write_and_read_together : cover property (@(posedge clk) disable iff (!rst_n)
    awvalid && arvalid);

  // ===========================================================================
  // Host program
  // ===========================================================================

  task automatic reg_write(input logic [15:0] addr, input logic [31:0] data, input logic [3:0] strb,
                           input int expected);
    logic [1:0] resp;
    host.write(addr, data, strb, resp);
    if (resp !== 2'(expected)) begin
      fail($sformatf("write %04h = %08h: response %0d, expected %0d", addr, data, resp, expected));
    end
    if (addr == COMMAND_ADDR && data[7:0] == 8'd1) begin
      snapshot_cycle = mac.cycle;
    end
  endtask

  task automatic reg_read(input logic [15:0] addr, input logic [31:0] expected,
                          input logic [31:0] mask, input int expected_resp, input string label);
    logic [31:0] data;
    logic [1:0]  resp;
    host.read(addr, data, resp);
    if (resp !== 2'(expected_resp)) begin
      fail($sformatf("read %04h (%s): response %0d, expected %0d", addr, label, resp,
                     expected_resp));
    end else if ((data & mask) !== (expected & mask)) begin
      fail($sformatf("read %04h (%s): %08h, expected %08h under mask %08h", addr, label, data,
                     expected, mask));
    end
  endtask

  // Timed accesses. The monitor numbers the sampling points after each falling
  // edge. A handshake seen at point n takes place at the next rising edge, and a
  // response first seen valid at point m was presented at the rising edge before it,
  // m - 1 - n cycles after the access was taken (a write is taken with the later of
  // AW and W).
  bit     timing_on;
  longint timing_point;
  longint aw_point;
  longint w_point;
  longint ar_point;
  longint b_point;
  longint r_point;

  always begin
    @(negedge clk);
    #(SETTLE);
    if (timing_on) begin
      timing_point++;
      if (awvalid && awready) aw_point = timing_point;
      if (wvalid && wready) w_point = timing_point;
      if (arvalid && arready) ar_point = timing_point;
      if (bvalid && b_point < 0) b_point = timing_point;
      if (rvalid && r_point < 0) r_point = timing_point;
    end
  end

  task automatic timed_access(input string kind, input logic [15:0] addr,
                              input logic [31:0] data, input logic [31:0] mask,
                              input logic [3:0] strb, input int expected_resp,
                              input longint limit, input string label);
    logic [31:0] got;
    logic [1:0]  resp;
    longint      taken;
    longint      cycles;
    timing_point = 0;
    aw_point     = -1;
    w_point      = -1;
    ar_point     = -1;
    b_point      = -1;
    r_point      = -1;
    timing_on    = 1'b1;
    if (kind == "W") begin
      host.write(addr, data, strb, resp);
      taken  = (aw_point > w_point) ? aw_point : w_point;
      cycles = b_point - 1 - taken;
    end else begin
      host.read(addr, got, resp);
      taken  = ar_point;
      cycles = r_point - 1 - taken;
    end
    timing_on = 1'b0;
    $display("timed %s %04h (%s): response %0d presented %0d cycles after the access was taken",
             kind, addr, label, resp, cycles);
    if (resp !== 2'(expected_resp)) begin
      fail($sformatf("%s %04h (%s): response %0d, expected %0d", kind, addr, label, resp,
                     expected_resp));
    end else if (kind == "R" && (got & mask) !== (data & mask)) begin
      fail($sformatf("read %04h (%s): %08h, expected %08h under mask %08h", addr, label, got,
                     data, mask));
    end
    if (cycles > limit) begin
      fail($sformatf("%s %04h (%s): response presented %0d cycles after the access, limit %0d",
                     kind, addr, label, cycles, limit));
    end
  endtask

  // A write repeated while it gets SLVERR, for a refusal that lasts as long as some
  // internal work. It must be refused at least the given number of times, then get OKAY.
  task automatic reg_write_retry(input logic [15:0] addr, input logic [31:0] data,
                                 input int least, input longint timeout, input string label);
    logic [1:0] resp;
    longint     start;
    int         refusals;
    start    = mac.cycle;
    refusals = 0;
    forever begin
      host.write(addr, data, 4'hF, resp);
      if (resp !== 2'd2) begin
        break;
      end
      refusals++;
      if (mac.cycle - start > timeout) begin
        $fatal(1, "write %04h (%s) still refused after %0d cycles and %0d attempts", addr,
               label, timeout, refusals);
      end
    end
    $display("write %04h (%s): response %0d after %0d refusals and %0d cycles", addr, label,
             resp, refusals, mac.cycle - start);
    if (resp !== 2'd0) begin
      fail($sformatf("write %04h (%s): response %0d, expected SLVERR or OKAY", addr, label,
                     resp));
    end
    if (refusals < least) begin
      fail($sformatf("write %04h (%s): %0d refusals before OKAY, expected at least %0d", addr,
                     label, refusals, least));
    end
  endtask

  task automatic reg_poll(input logic [15:0] addr, input logic [31:0] mask,
                          input logic [31:0] value, input longint timeout, input string label);
    logic [31:0] data;
    logic [1:0]  resp;
    longint      start;
    start = mac.cycle;
    forever begin
      host.read(addr, data, resp);
      if (resp === 2'd0 && (data & mask) === value) begin
        break;
      end
      if (mac.cycle - start > timeout) begin
        $fatal(1, "poll %04h (%s) timed out: last %08h resp %0d, waiting for %08h under %08h",
               addr, label, data, resp, value, mask);
      end
      repeat (4) @(posedge clk);
    end
  endtask

  task automatic wait_records(input longint timeout);
    longint start;
    start = mac.cycle;
    while (received < phase_size[phase]) begin
      if (mac.cycle - start > timeout) begin
        $display("next expected record: %s",
                 describe(rec_beat0[phase_first[phase] + received],
                          rec_beat1[phase_first[phase] + received]));
        $fatal(1, "%0d of %0d records of phase %0d after %0d cycles, %0d errors before",
               received, phase_size[phase], phase, timeout, errors);
      end
      @(posedge clk);
    end
  endtask

  // Wait for the records expected so far, when later batches are still to come
  task automatic wait_count(input longint timeout, input int count);
    longint start;
    start = mac.cycle;
    while (received < count) begin
      if (mac.cycle - start > timeout) begin
        $display("next expected record: %s",
                 describe(rec_beat0[phase_first[phase] + received],
                          rec_beat1[phase_first[phase] + received]));
        $fatal(1, "%0d of %0d records of phase %0d after %0d cycles",
               received, count, phase, timeout);
      end
      @(posedge clk);
    end
  endtask

  // A reset in mid-traffic; the first access is a read of ID and a write of
  // COMMAND_ARG, presented at the release of rst_ni or two cycles later. With
  // beats above 0, one-beat frames are presented in every cycle from five cycles
  // before the release, so that the last seven fall in reset and the next beats
  // arrive from the first cycle after it.
  localparam int PROBE_LOST_BEATS = 7;

  // A write started by the host program that must still be waiting when the next
  // reset comes, which abandons it
  bit         held_active;
  bit         held_answered;
  logic [1:0] held_resp;

  task automatic held_write(input logic [15:0] addr, input logic [31:0] data);
    logic [1:0] resp;
    held_active   = 1'b1;
    held_answered = 1'b0;
    fork
      begin
        host.write(addr, data, 4'hF, resp);
        held_answered = !host.abort;
        held_resp     = resp;
        held_active   = 1'b0;
      end
    join_none
  endtask

  // Checks that the held write is still waiting, or waits for its response
  task automatic held_check(input int wait_response, input int expected, input longint timeout,
                            input string label);
    longint start;
    if (wait_response == 0) begin
      if (!held_active || held_answered) begin
        fail($sformatf("held write (%s) answered while it should wait", label));
      end
      return;
    end
    start = mac.cycle;
    while (held_active) begin
      if (mac.cycle - start > timeout) begin
        $fatal(1, "held write (%s) not answered within %0d cycles", label, timeout);
      end
      @(posedge clk);
    end
    $display("held write (%s) answered %0d cycles after the wait began", label,
             mac.cycle - start);
    if (!held_answered) begin
      fail($sformatf("held write (%s) ended without a response", label));
    end else if (held_resp !== 2'(expected)) begin
      fail($sformatf("held write (%s): response %0d, expected %0d", label, held_resp, expected));
    end
    held_answered = 1'b0;
  endtask

  task automatic reset_probe(input int low_cycles, input int hold_from_release, input int beats);
    logic [31:0] data;
    logic [1:0]  read_resp;
    logic [1:0]  write_resp;
    @(negedge clk);
    rst_n = 1'b0;
    if (held_answered) begin
      fail("the held write got its response before the reset");
      held_answered = 1'b0;
    end
    if (held_active) begin
      host.abort = 1'b1;
      while (held_active) begin
        @(negedge clk);
      end
      host.abort = 1'b0;
      $display("held write abandoned at cycle %0d", mac.cycle);
    end
    if (beats > 0) begin
      if (low_cycles < 5) begin
        $fatal(1, "reset with probe beats needs at least 5 low cycles");
      end
      repeat (low_cycles - 4) @(negedge clk);
      fork
        mac.probe_beats(PROBE_LOST_BEATS + beats);
      join_none
      repeat (4) @(negedge clk);
    end else begin
      repeat (low_cycles) @(negedge clk);
    end
    if (received > phase_size[phase]) begin
      fail($sformatf("phase %0d ended with %0d records, expected at most %0d", phase, received,
                     phase_size[phase]));
    end
    $display("reset at cycle %0d: %0d of %0d records of phase %0d were sent", mac.cycle,
             received, phase_size[phase], phase);
    phase++;
    received = 0;
    rise_base.delete();
    open_signals.delete();
    closed.delete();
    // The release is at a falling edge; the internal reset ends at the second
    // rising edge after it, and the probe is sampled at the third or held from
    // the first.
    if (hold_from_release != 0) begin
      @(posedge clk);
      fork
        begin
          @(negedge clk);
          rst_n = 1'b1;
        end
        host.read(REG_BASE_GLOBAL + 16'h00, data, read_resp);
        host.write(REG_BASE_GLOBAL + 16'h1C, 32'h00C0FFEE, 4'hF, write_resp);
      join
    end else begin
      @(posedge clk);
      @(negedge clk);
      rst_n = 1'b1;
      @(negedge clk);
      @(posedge clk);
      fork
        host.read(REG_BASE_GLOBAL + 16'h00, data, read_resp);
        host.write(REG_BASE_GLOBAL + 16'h1C, 32'h00C0FFEE, 4'hF, write_resp);
      join
    end
    if (read_resp !== 2'd0 || data !== 32'h5347_4244) begin
      fail($sformatf("first read after reset: %08h response %0d", data, read_resp));
    end
    if (write_resp !== 2'd0) begin
      fail($sformatf("first write after reset: response %0d", write_resp));
    end
    $display("first access after reset: read accepted after %0d cycles, write after %0d",
             host.read_accept_cycles, host.write_accept_cycles);
  endtask

  // ===========================================================================
  // Reports and measurements
  // ===========================================================================

  // Value of each register at its last check 5, 0 after reset
  logic [31:0] rise_base[int];

  // Checks 3 and 4 hold the count to one per interval cycles of traffic up to the
  // last STATS_SNAPSHOT, and check 4 also requires a nonzero count. Check 5 holds the
  // rise since the last check 5 of the register between interval and upper, and
  // check 6 holds the value above 0 and below interval.
  task automatic reg_report(input logic [15:0] addr, input string label, input int check,
                            input int interval, input int upper);
    logic [31:0] data;
    logic [1:0]  resp;
    longint      bound;
    logic [31:0] rise;
    host.read(addr, data, resp);
    if (resp !== 2'd0) begin
      fail($sformatf("read %04h (%s): response %0d", addr, label, resp));
    end
    $display("report %s: %0d", label, data);
    if (check == 5) begin
      rise = data - (rise_base.exists(int'(addr)) ? rise_base[int'(addr)] : 32'd0);
      rise_base[int'(addr)] = data;
      $display("report %s: rise %0d, allowed %0d to %0d", label, rise, interval, upper);
      if (longint'(rise) < longint'(interval) || longint'(rise) > longint'(upper)) begin
        fail($sformatf("read %04h (%s): rise %0d, expected %0d to %0d", addr, label, rise,
                       interval, upper));
      end
    end
    if (check == 1 && data == 0) begin
      fail($sformatf("read %04h (%s): 0, expected a nonzero count", addr, label));
    end
    if (check == 6 && (data == 0 || longint'(data) >= longint'(interval))) begin
      fail($sformatf("read %04h (%s): %0d, expected above 0 and below %0d", addr, label, data,
                     interval));
    end
    if (check == 2 && data != skipped_signals) begin
      fail($sformatf("read %04h (%s): %0d, but %0d expected signals were not sent", addr,
                     label, data, skipped_signals));
    end
    if (check == 3 || check == 4) begin
      bound = bubble_bound(interval);
      $display("report %s: bound %0d from %0d cycles of traffic, one per %0d", label, bound,
               (traffic_start < 0 || snapshot_cycle <= traffic_start) ? 0
               : snapshot_cycle - traffic_start, interval);
      if (longint'(data) > bound) begin
        fail($sformatf("read %04h (%s): %0d, above the bound of %0d", addr, label, data, bound));
      end
      if (check == 4 && data == 0) begin
        fail($sformatf("read %04h (%s): 0, expected a nonzero count", addr, label));
      end
    end
  endtask

  // Time between the first two increments of SCRUB_PASSES and of each
  // SCRUB_PASSES_ARRAY[a] selected by the mask. Arrays in open_mask, and with them
  // SCRUB_PASSES, may stay incomplete: once every other array has passed and bound
  // cycles have run, the watch ends, reports them and fails. A pass of an array in
  // scale_mask is multiplied by scale, and the longest scaled pass must not exceed
  // limit cycles (no check when limit is 0).
  localparam real CORE_CLOCK_KHZ = 320000.0;

  function automatic longint scaled_pass(input int array, input longint cycles,
                                         input logic [31:0] scale_mask, input int scale);
    return (array >= 0 && scale_mask[array]) ? cycles * longint'(scale) : cycles;
  endfunction

  task automatic scrub_watch(input longint timeout, input logic [31:0] mask,
                             input logic [15:0] passes_addr, input logic [15:0] array_base,
                             input longint bound, input logic [31:0] open_mask,
                             input longint limit, input logic [31:0] scale_mask,
                             input int scale);
    logic [31:0] data;
    logic [1:0]  resp;
    logic [15:0] addr;
    logic [31:0] last[int];
    int          changes[int];
    longint      first_change[int];
    longint      second_change[int];
    longint      start;
    longint      pass;
    longint      scaled;
    longint      worst;
    int          worst_array;
    bit          done;
    bit          closed;
    string       open_list;
    start = mac.cycle;
    for (int a = -1; a < 32; a++) begin
      if (a < 0 || mask[a]) begin
        addr = (a < 0) ? passes_addr : array_base + 16'(4 * a);
        host.read(addr, data, resp);
        last[a]    = data;
        changes[a] = 0;
      end
    end
    done = 1'b0;
    while (!done) begin
      done   = 1'b1;
      closed = 1'b1;
      foreach (last[a]) begin
        if (changes[a] < 2) begin
          addr = (a < 0) ? passes_addr : array_base + 16'(4 * a);
          host.read(addr, data, resp);
          if (data != last[a]) begin
            changes[a]++;
            if (changes[a] == 1) begin
              first_change[a] = mac.cycle;
            end else begin
              second_change[a] = mac.cycle;
            end
            last[a] = data;
          end
          done &= changes[a] >= 2;
          if (a >= 0 && !open_mask[a]) begin
            closed &= changes[a] >= 2;
          end
        end
      end
      if (!done && (mac.cycle - start > timeout
                    || (open_mask != 0 && closed && mac.cycle - start >= bound))) begin
        break;
      end
    end

    // Passes, scaled to full size
    worst       = 0;
    worst_array = -1;
    open_list   = "";
    foreach (last[a]) begin
      if (changes[a] >= 2) begin
        pass   = second_change[a] - first_change[a];
        scaled = scaled_pass(a, pass, scale_mask, scale);
        if (a < 0) begin
          $display("scrub round (SCRUB_PASSES): %0d cycles", pass);
        end else begin
          $display("scrub array %0d: pass of %0d cycles, scaled %0d cycles (%0.3f ms)", a, pass,
                   scaled, real'(scaled) / CORE_CLOCK_KHZ);
          if (scaled > worst) begin
            worst       = scaled;
            worst_array = a;
          end
        end
      end else begin
        $display("scrub %0d: %0d increments from cycle %0d to %0d", a, changes[a], start,
                 mac.cycle);
        if (a >= 0) begin
          open_list = {open_list, $sformatf(" %0d", a)};
        end
      end
    end
    if (worst_array >= 0) begin
      $display("scrub longest scaled pass: array %0d, %0d cycles (%0.3f ms)", worst_array, worst,
               real'(worst) / CORE_CLOCK_KHZ);
    end
    if (open_list != "") begin
      $display("scrub watch ended after %0d cycles, arrays without a complete pass:%s",
               mac.cycle - start, open_list);
      fail($sformatf("scrub passes of arrays%s not seen twice within %0d cycles", open_list,
                     mac.cycle - start));
    end else if (changes[-1] < 2) begin
      fail($sformatf("SCRUB_PASSES not seen twice within %0d cycles", mac.cycle - start));
    end
    if (limit > 0 && worst > limit) begin
      fail($sformatf("longest scaled scrub pass %0d cycles (array %0d) above the limit of %0d",
                     worst, worst_array, limit));
    end
  endtask

  // Reads count fault entries and matches them, in any order, with the next count
  // lines of the host program, because faults of different units can arrive in
  // either order. With least 0 or more, the lines marked optional may be missing:
  // FAULT_COUNT must then lie between least and count, and that many entries are read.
  task automatic read_faults(input int fd, input int count, input string label,
                             input int least);
    string       line;
    logic [31:0] want_lo[$];
    logic [31:0] want_hi[$];
    logic [31:0] mask_lo[$];
    logic [31:0] mask_hi[$];
    bit          optional[$];
    bit          taken[$];
    logic [31:0] lo;
    logic [31:0] hi;
    logic [31:0] v[4];
    int          flag;
    int          queued;
    logic [1:0]  resp;
    bit          found;
    for (int k = 0; k < count; k++) begin
      void'($fgets(line, fd));
      host_line++;
      if ($sscanf(line, "f %h %h %h %h %d", v[0], v[1], v[2], v[3], flag) != 5) begin
        flag = 0;
      end
      want_lo.push_back(v[0]);
      want_hi.push_back(v[1]);
      mask_lo.push_back(v[2]);
      mask_hi.push_back(v[3]);
      optional.push_back(least >= 0 && flag != 0);
      taken.push_back(1'b0);
    end
    queued = count;
    if (least >= 0) begin
      host.read(REG_BASE_ERROR + 16'h00, lo, resp);
      queued = int'(lo);
      $display("fault entries (%s): %0d queued, %0d to %0d expected", label, queued, least,
               count);
      if (queued < least || queued > count) begin
        fail($sformatf("FAULT_COUNT (%s): %0d, expected %0d to %0d", label, queued, least,
                       count));
        queued = (queued > count) ? count : queued;
      end
    end
    for (int k = 0; k < queued; k++) begin
      host.read(REG_BASE_ERROR + 16'h04, lo, resp);
      host.read(REG_BASE_ERROR + 16'h08, hi, resp);
      found = 1'b0;
      for (int j = 0; j < count && !found; j++) begin
        if (!taken[j] && (lo & mask_lo[j]) === (want_lo[j] & mask_lo[j])
            && (hi & mask_hi[j]) === (want_hi[j] & mask_hi[j])) begin
          taken[j] = 1'b1;
          found    = 1'b1;
        end
      end
      if (!found) begin
        fail($sformatf("fault entry %0d (%s): %08h_%08h matches no expected entry", k, label,
                       hi, lo));
      end
    end
    for (int j = 0; j < count; j++) begin
      if (!taken[j] && !optional[j]) begin
        fail($sformatf("expected fault entry (%s) %08h_%08h not read", label, want_hi[j],
                       want_lo[j]));
      end else if (!taken[j]) begin
        $display("optional fault entry (%s) %08h_%08h not queued", label, want_hi[j],
                 want_lo[j]);
      end
    end
  endtask

  task automatic finish_test();
    if (received != phase_size[phase]) begin
      fail($sformatf("%0d of %0d records of the last phase", received, phase_size[phase]));
    end
    foreach (open_signals[packet]) begin
      if (!closed.exists(packet)) begin
        fail($sformatf("packet %0d signaled and got no confirm or retract", packet));
      end
    end
    for (int g = 0; g < MAX_GROUPS; g++) begin
      if (latency_count[g] > 0) begin
        $display("latency group %0d: %0d signals, max %0d cycles, mean %0d", g,
                 latency_count[g], latency_max[g], latency_sum[g] / longint'(latency_count[g]));
        if (latency_limit.exists(g) && latency_max[g] > longint'(latency_limit[g])) begin
          fail($sformatf("latency group %0d: max %0d above the limit of %0d", g, latency_max[g],
                         latency_limit[g]));
        end
      end else if (latency_limit.exists(g)) begin
        fail($sformatf("latency group %0d has a limit and no measured signal", g));
      end
    end
    if (loose_group.num() > 0) begin
      $display("loose groups: %0d expected signals were not sent", skipped_signals);
    end
    $display("cycles %0d, records %0d, errors %0d", mac.cycle, received, errors);
    if (errors != 0) begin
      $fatal(1, "TEST FAILED with %0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  endtask

  task automatic run_host();
    int          fd;
    string       line;
    string       command;
    string       label;
    string       kind;
    logic [31:0] addr;
    logic [31:0] data;
    logic [31:0] mask;
    int          strb;
    int          resp;
    longint      timeout;
    int          a;
    int          b;
    int          c;
    int          upper;
    logic [31:0] passes_addr;
    logic [31:0] array_base;
    longint      bound;
    logic [31:0] open_mask;
    longint      limit;
    logic [31:0] scale_mask;
    fd = $fopen("host.txt", "r");
    if (fd == 0) begin
      $fatal(1, "cannot open host.txt");
    end
    while ($fgets(line, fd) > 0) begin
      host_line++;
      void'($sscanf(line, "%s", command));
      if ($test$plusargs("trace")) $display("cycle %0d host %0d: %s", mac.cycle, host_line, line);
      case (command)
        "W": begin
          void'($sscanf(line, "W %h %h %h %d", addr, data, strb, resp));
          reg_write(addr[15:0], data, strb[3:0], resp);
        end
        "R": begin
          void'($sscanf(line, "R %h %h %h %d %s", addr, data, mask, resp, label));
          reg_read(addr[15:0], data, mask, resp, label);
        end
        "P": begin
          void'($sscanf(line, "P %h %h %h %d %s", addr, mask, data, timeout, label));
          reg_poll(addr[15:0], mask, data, timeout, label);
        end
        "I": begin
          void'($sscanf(line, "I %d", a));
          repeat (a) @(posedge clk);
        end
        "S": begin
          void'($sscanf(line, "S %d", a));
          mac.released_batch = a;
        end
        "T": begin
          void'($sscanf(line, "T %d", a));
          while (mac.finished_batch < a) begin
            @(posedge clk);
          end
        end
        "M": begin
          void'($sscanf(line, "M %d %d", a, b));
          while (mac.current_frame < a || (mac.current_frame == a && mac.current_beat < b)) begin
            @(posedge clk);
          end
        end
        "K": begin
          void'($sscanf(line, "K %d %d %d", a, b, c));
          sink.configure(a, b, c);
        end
        "Q": begin
          if ($sscanf(line, "Q %d %d", timeout, a) == 2) begin
            wait_count(timeout, a);
          end else begin
            void'($sscanf(line, "Q %d", timeout));
            wait_records(timeout);
          end
        end
        "X": begin
          if ($sscanf(line, "X %d %d %d", a, b, c) != 3) begin
            c = 0;
          end
          reset_probe(a, b, c);
        end
        "C": begin
          $display("cycle %0d: %s", mac.cycle, line.substr(2, line.len() - 2));
          $fflush();
        end
        "H": begin
          void'($sscanf(line, "H %h %h", addr, data));
          held_write(addr[15:0], data);
        end
        "J": begin
          void'($sscanf(line, "J %d %d %d %s", a, b, timeout, label));
          held_check(a, b, timeout, label);
        end
        "A": begin
          void'($sscanf(line, "A %d %d %d %d", a, b, c, strb));
          host.configure(a, b, c, strb);
        end
        "F": begin
          if ($sscanf(line, "F %d %s %d", a, label, b) != 3) begin
            b = -1;
          end
          read_faults(fd, a, label, b);
        end
        "Y": begin
          // irq_o follows IRQ_STATUS and IRQ_ENABLE within two cycles
          void'($sscanf(line, "Y %d %s", a, label));
          repeat (3) @(posedge clk);
          if (irq !== 1'(a)) begin
            fail($sformatf("irq_o (%s): %b, expected %0d", label, irq, a));
          end
        end
        "D": begin
          // A line that ends before the last conversion counts as a failed
          // $sscanf in the simulator, so each form is read on its own
          if ($sscanf(line, "D %h %d %s %d", addr, a, label, b) != 4) begin
            b = 0;
          end
          if ($sscanf(line, "D %h %d %s %d %d", addr, a, label, b, upper) != 5) begin
            upper = 0;
          end
          reg_report(addr[15:0], label, a, b, upper);
        end
        "L": begin
          void'($sscanf(line, "L %s %h %h %h %h %d %d %s", kind, addr, data, mask, strb, resp,
                        timeout, label));
          timed_access(kind, addr[15:0], data, mask, strb[3:0], resp, timeout, label);
        end
        "U": begin
          void'($sscanf(line, "U %h %h %d %d %s", addr, data, a, timeout, label));
          reg_write_retry(addr[15:0], data, a, timeout, label);
        end
        "Z": begin
          void'($sscanf(line, "Z %d %h %h %h %d %h %d %h %d", timeout, mask, passes_addr,
                        array_base, bound, open_mask, limit, scale_mask, a));
          scrub_watch(timeout, mask, passes_addr[15:0], array_base[15:0], bound, open_mask, limit,
                      scale_mask, a);
        end
        "E": begin
          finish_test();
          $fclose(fd);
          return;
        end
        default: begin
          $fatal(1, "host.txt line %0d: unknown command %s", host_line, command);
        end
      endcase
    end
    $fatal(1, "host.txt ended without E");
  endtask

  initial begin
    for (int g = 0; g < MAX_GROUPS; g++) begin
      latency_max[g]   = 0;
      latency_sum[g]   = 0;
      latency_count[g] = 0;
    end
    rst_n         = 1'b1;
    errors        = 0;
    host_line     = 0;
    skipped_signals = 0;
    if (!$value$plusargs("max_errors=%d", max_errors)) begin
      max_errors = 20;
    end
    phase         = 0;
    received      = 0;
    beat_index    = 0;
    waiting_first = 1'b1;
    since_release = 0;
    traffic_start = -1;
    snapshot_cycle = 0;
    held_active   = 1'b0;
    held_answered = 1'b0;
    timing_on     = 1'b0;
    load_limits();
    load_records();
    // Power-on reset falls before the first clock edge. Simulation applies an
    // asynchronous reset at its edge, and one that is low from time zero would
    // leave the random initial state in place until that clock edge.
    #1 rst_n = 1'b0;
    repeat (8) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    run_host();
  end

endmodule
