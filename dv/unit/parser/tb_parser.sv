// =============================================================================
// tb_parser.sv : ingress parser against the frame acceptance model
// =============================================================================

`timescale 1ns / 1ps

module tb_parser;
  import sgb_pkg::*;
  import tb_unit_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 20000;
  localparam int unsigned SCRUB_INTERVAL  = 8;

  logic              clk;
  logic              rst_n;
  logic [DATA_W-1:0] tdata;
  logic [KEEP_W-1:0] tkeep;
  logic              tvalid;
  logic              tlast;
  logic              tuser;
  logic              tready;
  logic              accept;
  logic              overrun;
  logic              slot;
  logic              frame_start;
  pay_beat_t         beat;
  logic              beat_valid;
  logic              busy;
  reg_req_t          reg_req;
  reg_rsp_t          reg_rsp;
  count_inc_t        count_inc;
  fault_t            fault;
  ecc_counts_t       ecc_count;
  scrub_cfg_t        scrub_cfg;
  ecc_inject_t       inject;
  logic              inject_done;
  logic              init_done;
  logic [ARRAYS-1:0] scrub_wrap;

  sgb_ingress_parser dut (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .active_i         (rst_n),
    .s_axis_tdata_i   (tdata),
    .s_axis_tkeep_i   (tkeep),
    .s_axis_tvalid_i  (tvalid),
    .s_axis_tlast_i   (tlast),
    .s_axis_tuser_i   (tuser),
    .s_axis_tready_o  (tready),
    .accept_i         (accept),
    .buffer_overrun_i (overrun),
    .frame_slot_i     (slot),
    .frame_start_o    (frame_start),
    .beat_o           (beat),
    .beat_valid_o     (beat_valid),
    .busy_o           (busy),
    .reg_req_i        (reg_req),
    .reg_rsp_o        (reg_rsp),
    .count_inc_o      (count_inc),
    .fault_o          (fault),
    .ecc_count_o      (ecc_count),
    .scrub_cfg_i      (scrub_cfg),
    .ecc_inject_i     (inject),
    .inject_done_o    (inject_done),
    .init_done_o      (init_done),
    .scrub_wrap_o     (scrub_wrap)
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
  fault_t      last_fault;
  int unsigned ecc_corrected;
  int unsigned ecc_uncorrected;
  int unsigned frame_starts;
  int unsigned first_beats;
  int unsigned wraps;
  int unsigned beats_checked;
  int unsigned waited_write_backs;
  int          expect_fd;

  always @(posedge clk) begin
    cycle       <= cycle + 1;
    idle_cycles <= (tvalid || beat_valid || reg_req.valid) ? 0 : idle_cycles + 1;
    if (idle_cycles > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no progress for %0d cycles", idle_cycles);
    end
    if (rst_n) begin
      for (int i = 0; i < COUNTERS; i++) begin
        if (count_inc[i]) begin
          counters[i]++;
        end
      end
      ecc_corrected += int'(ecc_count[ARR_FILTER].corrected);
      ecc_uncorrected += int'(ecc_count[ARR_FILTER].uncorrected);
      for (int a = 0; a < ARRAYS; a++) begin
        if (a != int'(ARR_FILTER) && ecc_count[a] != '0) begin
          $fatal(1, "ECC count in array %0d", a);
        end
      end
      if (fault.valid) begin
        last_fault = fault;
        faults[fault.code]++;
        if (fault.array != 8'(ARR_FILTER)) begin
          $fatal(1, "fault from array %0d", fault.array);
        end
      end
      if (frame_start) begin
        frame_starts++;
      end
      if (scrub_wrap[ARR_FILTER]) begin
        wraps++;
      end
      // Write-backs that waited, seen inside the filter
      if (dut.u_filter.wb_valid && dut.u_filter.write_en
          && (dut.u_filter.write_word != dut.u_filter.wb_word)) begin
        waited_write_backs++;
      end
      if (tvalid && !tready) begin
        $fatal(1, "beat presented while not ready");
      end
    end
  end

  // ===========================================================================
  // Payload beat check
  // ===========================================================================

  always @(posedge clk) begin
    string       tag;
    int          code;
    logic [63:0] data;
    int          keep, sop, eop, slot_exp, length, tuser_exp, lenerr;
    logic [31:0] pkt_id;

    if (rst_n && beat_valid) begin
      code = $fscanf(expect_fd, "%s %h %h %d %d %h %d %d %d %d", tag, data, keep, sop, eop,
                     pkt_id, slot_exp, length, tuser_exp, lenerr);
      if (code != 10) begin
        $fatal(1, "beat %0d: more beats than expected", beats_checked);
      end
      if (int'(beat.keep) != keep
          || (beat.data & keep_mask(beat.keep)) != (data & keep_mask(8'(keep)))
          || int'(beat.sop) != sop || int'(beat.eop) != eop || beat.pkt_id != pkt_id
          || int'(beat.model_slot) != slot_exp || int'(beat.length) != length
          || int'(beat.status.tuser_error) != tuser_exp
          || int'(beat.status.length_error) != lenerr
          || beat.status.overrun || beat.status.ecc_error) begin
        $write("expected data %h keep %h sop %0d eop %0d pkt %h", data, keep, sop, eop, pkt_id);
        $display(" slot %0d len %0d tuser %0d lenerr %0d", slot_exp, length, tuser_exp, lenerr);
        $write("got      data %h keep %h sop %0d eop %0d pkt %h", beat.data, beat.keep, beat.sop,
               beat.eop, beat.pkt_id);
        $display(" slot %0d len %0d tuser %0d lenerr %0d", beat.model_slot, beat.length,
                 beat.status.tuser_error, beat.status.length_error);
        $fatal(1, "beat %0d mismatch at cycle %0d", beats_checked, cycle);
      end
      beats_checked++;
    end
  end

  // ===========================================================================
  // Host and injection
  // ===========================================================================

  `include "tb_reg_bus.svh"

  always @(posedge clk) begin
    if (inject_done) begin
      inject.arm <= 1'b0;
    end
  end

  // Host write presented in the same cycle as one beat of the next frame
  int          race_beat;
  logic [15:0] race_addr;
  logic [31:0] race_value;
  logic        race_open;

  task automatic write_with_beat(input logic [15:0] addr, input logic [31:0] value);
    logic [31:0] rdata;
    logic        error;
    reg_access(1'b1, addr, value, rdata, error);
    if (error) begin
      $fatal(1, "W %h with a frame beat: response error", addr);
    end
    race_open = 1'b0;
  endtask

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  task automatic run_stimulus();
    int          fd;
    string       kind;
    int          code;
    int          gap, keep, last, user, ready, ovr, slot_in, experr, count;
    int          array, bit_a, bit_b, double_bit;
    int          frame_beat, pkt;
    logic [63:0] data;
    logic [15:0] addr;
    logic [31:0] value;
    logic [31:0] rdata;
    logic        error;
    logic        in_frame;

    in_frame   = 1'b0;
    frame_beat = 0;
    race_beat  = -1;
    race_open  = 1'b0;
    fd = $fopen("stim.txt", "r");
    if (fd == 0) begin
      $fatal(1, "cannot open stim.txt");
    end
    while (!$feof(fd)) begin
      code = $fscanf(fd, "%s", kind);
      if (code != 1) begin
        break;
      end
      if (kind == "F") begin
        code = $fscanf(fd, "%d %h %h %d %d %d %d %d", gap, data, keep, last, user, ready, ovr,
                       slot_in);
        repeat (gap) @(negedge clk);
        tdata   = data;
        tkeep   = 8'(keep);
        tlast   = 1'(last);
        tuser   = 1'(user);
        accept  = 1'(ready);
        overrun = 1'(ovr);
        slot    = 1'(slot_in);
        tvalid  = 1'b1;
        if (!in_frame) begin
          first_beats++;
          frame_beat = 0;
        end

        // The request goes out at this falling edge beside the beat
        if (frame_beat == race_beat) begin
          race_beat = -1;
          race_open = 1'b1;
          fork
            write_with_beat(race_addr, race_value);
          join_none
        end
        frame_beat++;
        in_frame = !last;
        @(negedge clk);
        tvalid = 1'b0;
        tdata  = 'x;
        tkeep  = 'x;
        tlast  = 1'bx;
        tuser  = 1'bx;
      end else if (kind == "W" || kind == "R") begin
        code = $fscanf(fd, "%h %h %d", addr, value, experr);
        wait (!race_open);
        reg_access(kind == "W", addr, value, rdata, error);
        if (int'(error) != experr) begin
          $fatal(1, "%s %h: response error %0d, expected %0d", kind, addr, error, experr);
        end
        if (kind == "R" && !error && rdata != value) begin
          $fatal(1, "R %h: read %h, expected %h", addr, rdata, value);
        end
      end else if (kind == "H") begin
        code = $fscanf(fd, "%d %h %h", race_beat, addr, value);
        race_addr  = addr;
        race_value = value;
      end else if (kind == "I") begin
        code = $fscanf(fd, "%d %d %d %d", array, bit_a, bit_b, double_bit);
        inject.arm        = 1'b1;
        inject.array      = array_e'(array);
        inject.bit_a      = 8'(bit_a);
        inject.bit_b      = 8'(bit_b);
        inject.double_bit = 1'(double_bit);
      end else if (kind == "C") begin
        code = $fscanf(fd, "%d %d", array, count);
        scrub_cfg.enable   = 1'(array);
        scrub_cfg.interval = 16'(count);
      end else if (kind == "Q") begin
        code = $fscanf(fd, "%d %d", array, count);
        if (faults[array] != count) begin
          $fatal(1, "fault code %0d: %0d so far, expected %0d", array, faults[array], count);
        end
      end else if (kind == "E") begin
        // ECC events since the last check
        code = $fscanf(fd, "%d %d", array, count);
        if (ecc_corrected != array || ecc_uncorrected != count) begin
          $fatal(1, "ECC events %0d corrected, %0d uncorrected, expected %0d and %0d",
                 ecc_corrected, ecc_uncorrected, array, count);
        end
        ecc_corrected   = 0;
        ecc_uncorrected = 0;
      end else if (kind == "K") begin
        ecc_corrected   = 0;
        ecc_uncorrected = 0;
      end else if (kind == "L") begin
        // A packet ID of -1 is not checked
        code = $fscanf(fd, "%d %d %d", array, count, pkt);
        if (int'(last_fault.code) != array || int'(last_fault.index) != count
            || (pkt >= 0 && last_fault.pkt_id != 32'(pkt))) begin
          $fatal(1, "last fault code %0d index %0d packet %0d, expected %0d, %0d and %0d",
                 last_fault.code, last_fault.index, last_fault.pkt_id, array, count, pkt);
        end
      end else if (kind == "S") begin
        code = $fscanf(fd, "%d", count);
        repeat (count) @(negedge clk);
      end else begin
        code = $fscanf(fd, "%d", count);
        wait (!race_open);
        repeat (4) @(negedge clk);
        rst_n = 1'b0;
        repeat (count) @(negedge clk);
        rst_n = 1'b1;
        in_frame = 1'b0;
        while (!tready) @(negedge clk);
      end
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
      if (tag == "B" && waited_write_backs != value) begin
        $fatal(1, "write-backs that waited for a host write: %0d, expected %0d",
               waited_write_backs, value);
      end
    end
    $fclose(fd);
    if (frame_starts != first_beats) begin
      $fatal(1, "frame starts %0d, first beats %0d", frame_starts, first_beats);
    end
    if (wraps == 0) begin
      $fatal(1, "the filter scrub never completed a pass");
    end
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    rst_n       = 1'b0;
    tvalid      = 1'b0;
    tdata       = '0;
    tkeep       = '0;
    tlast       = 1'b0;
    tuser       = 1'b0;
    accept      = 1'b0;
    overrun     = 1'b0;
    slot        = 1'b0;
    reg_req     = '0;
    inject      = '0;
    cycle       = 0;
    idle_cycles = 0;
    waited_write_backs = 0;
    scrub_cfg.enable   = 1'b1;
    scrub_cfg.interval = 16'(SCRUB_INTERVAL);
    expect_fd = $fopen("expect.txt", "r");
    if (expect_fd == 0) begin
      $fatal(1, "cannot open expect.txt");
    end
    repeat (3) @(negedge clk);
    if (tready) begin
      $fatal(1, "ready during reset");
    end
    rst_n = 1'b1;
    while (!tready) @(negedge clk);

    run_stimulus();
    repeat (30) @(negedge clk);
    begin
      string rest;
      if ($fscanf(expect_fd, "%s", rest) == 1) begin
        $fatal(1, "beats missing after %0d checked", beats_checked);
      end
    end
    check_final();
    $display("beats checked %0d, frames %0d, cycles %0d", beats_checked, first_beats, cycle);
    $display("TEST PASSED");
    $finish;
  end

endmodule
