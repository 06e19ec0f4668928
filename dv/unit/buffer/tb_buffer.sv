// =============================================================================
// tb_buffer.sv : ingress buffer with stalls, overruns and injected errors
// =============================================================================

`timescale 1ns / 1ps

module tb_buffer;
  import sgb_pkg::*;
  import tb_unit_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 5000;

  logic        clk;
  logic        rst_n;
  pay_beat_t   beat_in;
  logic        beat_in_valid;
  pay_beat_t   beat_out;
  logic        beat_out_valid;
  logic        beat_out_ready;
  logic        overrun;
  logic        busy;
  count_inc_t  count_inc;
  fault_t      fault;
  ecc_counts_t ecc_count;
  int unsigned ecc_events [2];
  ecc_inject_t inject;
  logic        inject_done;

  sgb_ingress_buffer dut (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .beat_i        (beat_in),
    .beat_valid_i  (beat_in_valid),
    .beat_o        (beat_out),
    .beat_valid_o  (beat_out_valid),
    .beat_ready_i  (beat_out_ready),
    .overrun_o     (overrun),
    .busy_o        (busy),
    .count_inc_o   (count_inc),
    .fault_o       (fault),
    .ecc_count_o   (ecc_count),
    .ecc_inject_i  (inject),
    .inject_done_o (inject_done)
  );

  initial clk = 1'b0;
  always #1.5625 clk = !clk;

  // ===========================================================================
  // Bookkeeping
  // ===========================================================================

  int unsigned cycle;
  int unsigned idle_cycles;
  int unsigned counters [COUNTERS];
  int unsigned faults [256];
  int unsigned fault_packets [logic [39:0]];
  int unsigned beats_checked;
  int          expect_fd;
  bit          stall;

  always @(posedge clk) begin
    cycle       <= cycle + 1;
    idle_cycles <= (beat_in_valid || (beat_out_valid && beat_out_ready)) ? 0 : idle_cycles + 1;
    if (idle_cycles > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no progress for %0d cycles", idle_cycles);
    end
    if (rst_n) begin
      for (int i = 0; i < COUNTERS; i++) begin
        if (count_inc[i]) begin
          counters[i]++;
        end
      end
      if (fault.valid) begin
        faults[fault.code]++;
        if (fault_packets.exists({8'(fault.code), fault.pkt_id})) begin
          fault_packets[{8'(fault.code), fault.pkt_id}]++;
        end else begin
          fault_packets[{8'(fault.code), fault.pkt_id}] = 1;
        end
      end
      ecc_events[0] += int'(ecc_count[ARR_INGRESS_BUF].corrected);
      ecc_events[1] += int'(ecc_count[ARR_INGRESS_BUF].uncorrected);
      for (int a = 0; a < ARRAYS; a++) begin
        if (a != int'(ARR_INGRESS_BUF) && ecc_count[a] != '0) begin
          $fatal(1, "ECC count in array %0d", a);
        end
      end
      if (inject_done) begin
        inject.arm <= 1'b0;
      end
    end
  end

  // Random backpressure outside stalls
  always @(negedge clk) begin
    beat_out_ready = !stall && ($urandom_range(0, 99) < 70);
  end

  // ===========================================================================
  // Output check
  // ===========================================================================

  always @(posedge clk) begin
    string       tag;
    int          code;
    logic [63:0] data;
    int          keep, sop, eop, slot, length, tuser, lenerr, ovr, ecc, ue;
    logic [31:0] pkt_id;
    bit          ok;

    if (rst_n && beat_out_valid && beat_out_ready) begin
      code = $fscanf(expect_fd, "%s %h %h %d %d %h %d %d %d %d %d %d %d", tag, data, keep, sop,
                     eop, pkt_id, slot, length, tuser, lenerr, ovr, ecc, ue);
      if (code != 13) begin
        $fatal(1, "beat %0d: more beats than expected", beats_checked);
      end
      // The packet ID, the boundary, the slot and the end status hold even when the
      // word cannot be corrected, the bytes and the length only when it can
      ok = int'(beat_out.keep) == keep && int'(beat_out.sop) == sop
        && int'(beat_out.eop) == eop && int'(beat_out.status.ecc_error) == ecc
        && beat_out.pkt_id == pkt_id && int'(beat_out.model_slot) == slot
        && int'(beat_out.status.tuser_error) == tuser
        && int'(beat_out.status.length_error) == lenerr
        && int'(beat_out.status.overrun) == ovr;
      if (!ue) begin
        ok &= (beat_out.data & keep_mask(beat_out.keep)) == (data & keep_mask(8'(keep)))
           && int'(beat_out.length) == length;
      end
      if (!ok) begin
        $write("expected data %h keep %h sop %0d eop %0d pkt %h slot %0d", data, keep, sop, eop,
               pkt_id, slot);
        $display(" len %0d tuser %0d lenerr %0d ovr %0d ecc %0d ue %0d", length, tuser, lenerr,
                 ovr, ecc, ue);
        $write("got      data %h keep %h sop %0d eop %0d pkt %h slot %0d", beat_out.data,
               beat_out.keep, beat_out.sop, beat_out.eop, beat_out.pkt_id, beat_out.model_slot);
        $display(" len %0d tuser %0d lenerr %0d ovr %0d ecc %0d", beat_out.length,
                 beat_out.status.tuser_error, beat_out.status.length_error,
                 beat_out.status.overrun, beat_out.status.ecc_error);
        $fatal(1, "beat %0d mismatch at cycle %0d", beats_checked, cycle);
      end
      beats_checked++;
    end
  end

  // ===========================================================================
  // Source
  // ===========================================================================

  task automatic run_stimulus();
    int          fd;
    string       kind;
    int          code;
    int          gap, keep, sop, eop, slot, length, tuser, lenerr, mode, inj, bit_a, bit_b;
    logic [63:0] data;
    logic [31:0] pkt_id;

    fd = $fopen("stim.txt", "r");
    if (fd == 0) begin
      $fatal(1, "cannot open stim.txt");
    end
    while (!$feof(fd)) begin
      code = $fscanf(fd, "%s %d %h %h %d %d %h %d %d %d %d %d %d %d %d", kind, gap, data, keep,
                     sop, eop, pkt_id, slot, length, tuser, lenerr, mode, inj, bit_a, bit_b);
      if (code != 15) begin
        break;
      end
      // The injector rearms only after it has seen the previous arming drop
      if (inj != 0 && inject.arm) begin
        while (inject.arm) @(negedge clk);
        @(negedge clk);
      end
      repeat (gap) @(negedge clk);
      #0.1;
      if (sop && overrun) begin
        $fatal(1, "packet %h starts during an overrun", pkt_id);
      end
      if (mode == 0 && !stall && busy) begin
        $fatal(1, "stall starts with a non-empty buffer");
      end
      beat_in                     = '0;
      beat_in.data                = data;
      beat_in.keep                = 8'(keep);
      beat_in.sop                 = 1'(sop);
      beat_in.eop                 = 1'(eop);
      beat_in.pkt_id              = pkt_id;
      beat_in.model_slot          = 1'(slot);
      beat_in.length              = PAY_LEN_W'(length);
      beat_in.status.tuser_error  = 1'(tuser);
      beat_in.status.length_error = 1'(lenerr);
      beat_in_valid               = 1'b1;
      stall                       = mode == 0;
      if (!stall) begin
        beat_out_ready = $urandom_range(0, 99) < 70;
      end else begin
        beat_out_ready = 1'b0;
      end
      if (inj != 0) begin
        inject.arm        = 1'b1;
        inject.array      = ARR_INGRESS_BUF;
        inject.bit_a      = 8'(bit_a);
        inject.bit_b      = 8'(bit_b);
        inject.double_bit = inj == 2;
      end
      #0.5;
      // An armed injection sends the beat through the array
      if (inj == 0 && !busy && !stall && !beat_out_valid) begin
        $fatal(1, "an empty buffer did not pass the beat through");
      end
      @(negedge clk);
      beat_in_valid = 1'b0;
      beat_in       = 'x;
    end
    $fclose(fd);
  endtask

  task automatic check_final();
    int    fd;
    string tag;
    int    code;
    int    index;
    int    value;

    fd = $fopen("final.txt", "r");
    if (fd == 0) begin
      $fatal(1, "cannot open final.txt");
    end
    while (!$feof(fd)) begin
      code = $fscanf(fd, "%s %d %d", tag, index, value);
      if (code != 3) begin
        break;
      end
      if (tag == "C" && counters[index] != value) begin
        $fatal(1, "counter %0d: got %0d, expected %0d", index, counters[index], value);
      end
      if (tag == "Q" && faults[index] != value) begin
        $fatal(1, "fault code %0d: got %0d, expected %0d", index, faults[index], value);
      end
      // Faults name the packet of the beat, in any order between stalls
      if (tag == "F") begin
        if (!fault_packets.exists({8'(index), 32'(value)})
            || fault_packets[{8'(index), 32'(value)}] == 0) begin
          $fatal(1, "fault code %0d for packet %h not seen", index, value);
        end
        fault_packets[{8'(index), 32'(value)}]--;
      end
    end
    $fclose(fd);

    // One read lands per cycle, so every event also has its own fault entry
    if (ecc_events[0] != faults[FAULT_ECC_CORRECTED]
        || ecc_events[1] != faults[FAULT_ECC_UNCORRECTED]) begin
      $fatal(1, "ECC events %0d and %0d, faults %0d and %0d", ecc_events[0], ecc_events[1],
             faults[FAULT_ECC_CORRECTED], faults[FAULT_ECC_UNCORRECTED]);
    end
    if (ecc_events[0] == 0 || ecc_events[1] == 0) begin
      $fatal(1, "no ECC event of each kind");
    end
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    rst_n         = 1'b0;
    beat_in       = '0;
    beat_in_valid = 1'b0;
    inject        = '0;
    stall         = 1'b0;
    cycle         = 0;
    idle_cycles   = 0;
    expect_fd = $fopen("expect.txt", "r");
    if (expect_fd == 0) begin
      $fatal(1, "cannot open expect.txt");
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    run_stimulus();
    stall = 1'b0;
    while (busy) @(negedge clk);
    repeat (20) @(negedge clk);
    begin
      string rest;
      if ($fscanf(expect_fd, "%s", rest) == 1) begin
        $fatal(1, "beats missing after %0d checked", beats_checked);
      end
    end
    check_final();
    $display("beats checked %0d, cycles %0d", beats_checked, cycle);
    $display("TEST PASSED");
    $finish;
  end

endmodule
