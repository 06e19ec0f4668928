// =============================================================================
// tb_framer.sv : message framer against the packet-level model
// =============================================================================

`timescale 1ns / 1ps

module tb_framer;
  import sgb_pkg::*;
  import tb_unit_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 5000;
  localparam int unsigned SEED            = 7;

  logic           clk;
  logic           rst_n;
  pay_beat_t      beat;
  logic           beat_valid;
  logic           beat_ready;
  host_state_op_t host_op;
  logic           host_op_valid;
  logic           host_op_ready;
  frm_item_t      item;
  logic           item_valid;
  logic           item_ready;
  gap_declare_t   gap_declare;
  gap_declare_t   random_declare;
  gap_declare_t   directed_declare;
  logic           gap_event;
  logic           busy;
  reg_req_t       reg_req;
  reg_rsp_t       reg_rsp;
  count_inc_t     count_inc;
  fault_t         fault;

  sgb_msg_framer dut (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .beat_i          (beat),
    .beat_valid_i    (beat_valid),
    .beat_ready_o    (beat_ready),
    .host_op_i       (host_op),
    .host_op_valid_i (host_op_valid),
    .host_op_ready_o (host_op_ready),
    .item_o          (item),
    .item_valid_o    (item_valid),
    .item_ready_i    (item_ready),
    .gap_declare_i   (gap_declare),
    .gap_event_o     (gap_event),
    .busy_o          (busy),
    .reg_req_i       (reg_req),
    .reg_rsp_o       (reg_rsp),
    .count_inc_o     (count_inc),
    .fault_o         (fault)
  );

  initial clk = 1'b0;
  always #1.5625 clk = !clk;

  // ===========================================================================
  // Watchdog and bookkeeping
  // ===========================================================================

  int unsigned cycle;
  int unsigned idle_cycles;
  int unsigned counters [COUNTERS];
  int unsigned gap_events;
  int unsigned format_faults;
  int unsigned gap_faults;
  int          fault_fd;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    idle_cycles <= (beat_valid && beat_ready) || (item_valid && item_ready) ? 0 : idle_cycles + 1;
    if (idle_cycles > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no progress for %0d cycles at cycle %0d, %0d items checked",
             idle_cycles, cycle, items_checked);
    end
    if (rst_n) begin
      for (int i = 0; i < COUNTERS; i++) begin
        if (count_inc[i]) begin
          counters[i]++;
        end
      end
      if (gap_event) begin
        gap_events++;
      end
      if (fault.valid && fault.code == FAULT_FORMAT) begin
        check_format_fault();
        format_faults++;
      end
      if (fault.valid && fault.code == FAULT_GAP) begin
        gap_faults++;
        if (directed_mode) begin
          check_gap_fault();
        end else if (declared_open.exists({fault.index[3:0], fault.pkt_id})) begin
          declared_open[{fault.index[3:0], fault.pkt_id}]--;
          if (declared_open[{fault.index[3:0], fault.pkt_id}] == 0) begin
            declared_open.delete({fault.index[3:0], fault.pkt_id});
          end
        end
      end
      if (dut.u_tracker.declare_waiting && !dut.u_tracker.declare_go) begin
        declare_waits++;
      end
      queued_q <= dut.u_tracker.declare_count > 1;
      if (dut.u_tracker.declare_count > 1 && !queued_q) begin
        queued_episodes++;
      end
    end
  end

  // FORMAT entries leave in packet order
  task automatic check_format_fault();
    string       tag;
    int          code;
    logic [15:0] index;
    logic [31:0] pkt_id;

    code = $fscanf(fault_fd, "%s %h %h", tag, index, pkt_id);
    if (code != 3) begin
      $fatal(1, "FORMAT fault %0d not expected (%p)", format_faults, fault);
    end
    if (fault.index != index || fault.pkt_id != pkt_id || fault.array != '0) begin
      $fatal(1, "FORMAT fault %0d: index %h packet %h array %h, expected index %h packet %h",
             format_faults, fault.index, fault.pkt_id, fault.array, index, pkt_id);
    end
  endtask

  // ===========================================================================
  // Gaps declared after the commit, at random times as the context manager
  // would send them
  // ===========================================================================

  int unsigned declared_total;
  int unsigned declared_part  [PARTITIONS];
  int unsigned declared_open  [logic [PART_W+PKT_ID_W-1:0]];
  int unsigned declare_waits;
  int unsigned declare_spacing;
  bit          random_declare_off;

  always @(posedge clk) begin
    if (!rst_n) begin
      random_declare  <= '0;
      declare_spacing <= 0;
    end else begin
      random_declare <= '0;
      declare_spacing <= (declare_spacing == 0) ? 0 : declare_spacing - 1;
      if (!driver_done && !random_declare_off && declare_spacing == 0
          && $urandom_range(0, 99) < 4) begin
        random_declare.valid     <= 1'b1;
        random_declare.partition <= PART_W'($urandom_range(0, PARTITIONS - 1));
        random_declare.pkt_id    <= $urandom();
        declare_spacing          <= $urandom_range(1, 6);
      end
      if (random_declare.valid && !directed_mode) begin
        declared_total++;
        declared_part[random_declare.partition]++;
        if (declared_open.exists({random_declare.partition, random_declare.pkt_id})) begin
          declared_open[{random_declare.partition, random_declare.pkt_id}]++;
        end else begin
          declared_open[{random_declare.partition, random_declare.pkt_id}] = 1;
        end
      end
    end
  end

  // ===========================================================================
  // Declarations queued behind faults of the framer
  // ===========================================================================

  bit          directed_mode;
  logic        queued_q;
  int unsigned queued_episodes;

  assign gap_declare = directed_mode ? directed_declare : random_declare;

  typedef struct packed {
    logic [15:0]         index;
    logic [PKT_ID_W-1:0] pkt_id;
  } gap_entry_t;

  // A GAP entry of the directed cases is the next one of its packet's own gap
  // or the next declared gap. Declared gaps keep their order, but may follow
  // the faults of later packets.
  gap_entry_t own_gaps     [$];
  gap_entry_t declared_gaps[$];

  task automatic check_gap_fault();
    gap_entry_t entry;
    entry = '{index: fault.index, pkt_id: fault.pkt_id};
    if (own_gaps.size() != 0 && own_gaps[0] == entry) begin
      void'(own_gaps.pop_front());
    end else if (declared_gaps.size() != 0 && declared_gaps[0] == entry) begin
      void'(declared_gaps.pop_front());
    end else begin
      $fatal(1, "GAP fault index %h packet %h at cycle %0d, expected %p or %p", fault.index,
             fault.pkt_id, cycle, own_gaps, declared_gaps);
    end
  endtask

  task automatic read_gaps();
    int                  fd;
    string               tag;
    logic [        15:0] index;
    logic [PKT_ID_W-1:0] pkt_id;
    gap_entry_t          entry;

    fd = $fopen("gaps.txt", "r");
    if (fd == 0) begin
      $fatal(1, "cannot open gaps.txt");
    end
    while ($fscanf(fd, "%s %h %h", tag, index, pkt_id) == 3) begin
      entry = '{index: index, pkt_id: pkt_id};
      if (tag == "O") begin
        own_gaps.push_back(entry);
      end else begin
        declared_gaps.push_back(entry);
      end
    end
    $fclose(fd);
  endtask

  // Declarations at their cycles from the one in which the armed beat is
  // taken, driven on falling edges
  gap_declare_t armed_gaps   [$];
  int unsigned  armed_offsets[$];

  task automatic declare_armed();
    gap_declare_t gaps   [$];
    int unsigned  offsets[$];
    gaps    = armed_gaps;
    offsets = armed_offsets;
    armed_gaps.delete();
    armed_offsets.delete();
    for (int unsigned k = 0; gaps.size() != 0; k++) begin
      directed_declare = '0;
      if (offsets[0] == k) begin
        directed_declare = gaps.pop_front();
        void'(offsets.pop_front());
      end
      @(negedge clk);
    end
    directed_declare = '0;
  endtask

  // The framer drains, and the random declarations stop before the directed
  // cases drive the port
  task automatic wait_idle();
    random_declare_off = 1'b1;
    do begin
      repeat (4) @(negedge clk);
    end while (busy || item_valid || random_declare.valid);
    directed_mode = 1'b1;
  endtask

  task automatic read_sequence(input int part, input logic [63:0] expected, input int synced,
                               input logic [31:0] epoch);
    logic [31:0] rdata;
    logic        error;

    reg_access(1'b0, REG_BASE_SEQUENCE + 16'(16 * part), '0, rdata, error);
    if (error || rdata != expected[31:0]) begin
      $fatal(1, "EXPECTED_LO[%0d] %h, expected %h", part, rdata, expected[31:0]);
    end
    reg_access(1'b0, REG_BASE_SEQUENCE + 16'(16 * part + 4), '0, rdata, error);
    if (error || rdata != expected[63:32]) begin
      $fatal(1, "EXPECTED_HI[%0d] %h, expected %h", part, rdata, expected[63:32]);
    end
    reg_access(1'b0, REG_BASE_SEQUENCE + 16'(16 * part + 8), '0, rdata, error);
    if (error || rdata != epoch) begin
      $fatal(1, "EPOCH[%0d] %h, expected %h", part, rdata, epoch);
    end
    reg_access(1'b0, REG_BASE_SEQUENCE + 16'(16 * part + 12), '0, rdata, error);
    if (error || rdata != 32'(synced)) begin
      $fatal(1, "SYNCED[%0d] %h, expected %0d", part, rdata, synced);
    end
  endtask

  task automatic check_partition(input int part, input logic [63:0] expected, input int synced,
                                 input logic [31:0] epoch, input int unsigned gaps);
    epoch += declared_part[part];
    gaps  += declared_total;
    read_sequence(part, expected, synced, epoch);
    if (counters[CNT_GAPS] != gaps || gap_events != gaps || gap_faults != gaps) begin
      $fatal(1, "GAPS %0d, gap events %0d, GAP faults %0d, expected %0d", counters[CNT_GAPS],
             gap_events, gap_faults, gaps);
    end
  endtask

  // ===========================================================================
  // Source
  // ===========================================================================

  bit          driver_done;
  bit          latency_mode;
  logic        beat_taken;
  logic        host_taken;
  int unsigned beats_taken;
  int unsigned taken_cycle [int unsigned];
  int unsigned latency_items;
  int unsigned latency_beats;
  int unsigned latency_first;
  int unsigned latency_last;

  // Handshakes are sampled here and the source drives on the falling edge
  always @(posedge clk) begin
    beat_taken <= beat_valid && beat_ready;
    host_taken <= host_op_valid && host_op_ready;
    if (beat_valid && beat_ready) begin
      beats_taken++;
      taken_cycle[beats_taken] = cycle;
      if (latency_mode) begin
        latency_beats++;
        latency_first = (latency_first == 0) ? cycle : latency_first;
        latency_last  = cycle;
      end
    end
  end

  task automatic drive();
    int    fd;
    int    gap;
    string kind;
    int    code;
    logic [63:0] data;
    int    keep, sop, eop, slot, length, tuser, lenerr, overrun, ecc, op;
    logic [31:0] pkt_id;
    logic [31:0] symbol;
    int unsigned  declarations, offset, part_index;
    logic [31:0]  declared_pkt;
    logic [63:0]  expected;
    int unsigned  synced, gaps, part, cases;
    logic [31:0]  epoch;

    fd = $fopen("stim.txt", "r");
    if (fd == 0) begin
      $fatal(1, "cannot open stim.txt");
    end
    while (!$feof(fd)) begin
      code = $fscanf(fd, "%s", kind);
      if (code != 1) begin
        break;
      end
      if (kind == "B") begin
        code = $fscanf(fd, "%d %h %h %d %d %h %d %d %d %d %d %d", gap, data, keep, sop, eop,
                       pkt_id, slot, length, tuser, lenerr, overrun, ecc);
        repeat (gap) @(negedge clk);
        beat                     = '0;
        beat.data                = data;
        beat.keep                = 8'(keep);
        beat.sop                 = 1'(sop);
        beat.eop                 = 1'(eop);
        beat.pkt_id              = pkt_id;
        beat.model_slot          = 1'(slot);
        beat.length              = PAY_LEN_W'(length);
        beat.status.tuser_error  = 1'(tuser);
        beat.status.length_error = 1'(lenerr);
        beat.status.overrun      = 1'(overrun);
        beat.status.ecc_error    = 1'(ecc);
        beat_valid               = 1'b1;
        if (armed_gaps.size() != 0) begin
          while (!beat_ready) @(negedge clk);
          fork
            declare_armed();
          join_none
        end
        do @(negedge clk); while (!beat_taken);
        beat_valid = 1'b0;
        beat       = 'x;
      end else if (kind == "L") begin
        latency_mode = 1'b1;
      end else if (kind == "Q") begin
        code = $fscanf(fd, "%d", declarations);
        repeat (declarations) begin
          code = $fscanf(fd, "%d %d %h", offset, part_index, declared_pkt);
          armed_offsets.push_back(offset);
          armed_gaps.push_back('{valid: 1'b1, partition: PART_W'(part_index),
                                 pkt_id: declared_pkt});
        end
      end else if (kind == "W") begin
        wait_idle();
      end else if (kind == "E") begin
        code = $fscanf(fd, "%d %h %d %h %d", part, expected, synced, epoch, gaps);
        check_partition(part, expected, synced, epoch, gaps);
      end else if (kind == "X") begin
        code = $fscanf(fd, "%d", cases);
        if (queued_episodes != cases) begin
          $fatal(1, "two declarations queued in %0d of %0d cases", queued_episodes, cases);
        end
        if (own_gaps.size() != 0 || declared_gaps.size() != 0) begin
          $fatal(1, "GAP faults missing: %p %p", own_gaps, declared_gaps);
        end
      end else begin
        code = $fscanf(fd, "%d %d %h", gap, op, symbol);
        repeat (gap) @(negedge clk);
        host_op.op     = host_op_e'(op);
        host_op.symbol = symbol;
        host_op_valid  = 1'b1;
        do @(negedge clk); while (!host_taken);
        host_op_valid = 1'b0;
      end
    end
    $fclose(fd);
    driver_done = 1'b1;
  endtask

  // ===========================================================================
  // Sink with backpressure
  // ===========================================================================

  int unsigned items_checked;
  int unsigned items_expected;
  int          expect_fd;
  int unsigned stall_phase;

  always @(posedge clk) begin
    if (!rst_n) begin
      item_ready  <= 1'b0;
      stall_phase <= 0;
    end else begin
      // Long stalls now and then, otherwise random ready
      if (latency_mode) begin
        item_ready <= 1'b1;
      end else if (stall_phase != 0) begin
        stall_phase <= stall_phase - 1;
        item_ready  <= 1'b0;
      end else if ($urandom_range(0, 999) < 3) begin
        stall_phase <= $urandom_range(20, 300);
        item_ready  <= 1'b0;
      end else begin
        item_ready <= $urandom_range(0, 99) < 70;
      end
    end
  end

  always @(posedge clk) begin
    string       tag;
    int          code;
    int          kind, msg_idx, partition, gapped, slot, keep, beat_idx, first, last;
    int          commit, op, lat, order;
    logic [31:0] pkt_id;
    logic [63:0] data;
    logic [63:0] mask;
    bit          ok;

    if (rst_n && item_valid && item_ready) begin
      code = $fscanf(expect_fd, "%s %d %h %d %d %d %d %h %h %d %d %d %d %d %d %d", tag, kind,
                     pkt_id, msg_idx, partition, gapped, slot, data, keep, beat_idx, first, last,
                     commit, op, lat, order);
      if (code != 16) begin
        $fatal(1, "item %0d: more items than expected (%p)", items_checked, item);
      end
      ok = int'(item.kind) == kind;
      if (kind != int'(ITEM_HOST)) begin
        ok &= item.tag.pkt_id == pkt_id && int'(item.tag.partition) == partition
           && int'(item.tag.gapped) == gapped && int'(item.tag.model_slot) == slot;
      end
      if (kind == int'(ITEM_MSG)) begin
        mask = keep_mask(8'(keep));
        ok &= int'(item.tag.msg_idx) == msg_idx && int'(item.keep) == keep
           && ((item.data & mask) == (data & mask)) && int'(item.beat) == beat_idx
           && int'(item.first) == first && int'(item.last) == last;
      end else if (kind == int'(ITEM_TOKEN)) begin
        ok &= int'(item.commit) == commit;
      end else begin
        ok &= int'(item.host_op) == op && item.data[31:0] == data[31:0];
      end
      if (!ok) begin
        $write("expected kind %0d pkt %h idx %0d part %0d gapped %0d slot %0d", kind, pkt_id,
               msg_idx, partition, gapped, slot);
        $display(" data %h keep %h beat %0d first %0d last %0d commit %0d op %0d", data, keep,
                 beat_idx, first, last, commit, op);
        $write("got      kind %0d pkt %h idx %0d part %0d gapped %0d slot %0d", item.kind,
               item.tag.pkt_id, item.tag.msg_idx, item.tag.partition, item.tag.gapped,
               item.tag.model_slot);
        $display(" data %h keep %h beat %0d first %0d last %0d commit %0d op %0d", item.data,
                 item.keep, item.beat, item.first, item.last, item.commit, item.host_op);
        $fatal(1, "item %0d mismatch at cycle %0d", items_checked, cycle);
      end
      if (lat != 0) begin
        latency_items++;
        if (cycle != taken_cycle[lat] + 2 + order) begin
          $fatal(1, "item %0d left %0d cycles after its beat, expected %0d", items_checked,
                 cycle - taken_cycle[lat], 2 + order);
        end
      end
      items_checked++;
    end
  end

  // ===========================================================================
  // Register access
  // ===========================================================================

  `include "tb_reg_bus.svh"

  task automatic check_final();
    int          fd;
    string       tag;
    int          code;
    int          index;
    int unsigned value;
    int          part, synced;
    logic [63:0] expected;
    logic [31:0] epoch;
    logic [31:0] rdata;
    logic        error;

    fd = $fopen("final.txt", "r");
    if (fd == 0) begin
      $fatal(1, "cannot open final.txt");
    end
    while (!$feof(fd)) begin
      code = $fscanf(fd, "%s", tag);
      if (code != 1) begin
        break;
      end
      if (tag == "C") begin
        code = $fscanf(fd, "%d %d", index, value);
        if (index == int'(CNT_GAPS)) begin
          value += declared_total;
        end
        if (counters[index] != value) begin
          $fatal(1, "counter %0d: got %0d, expected %0d", index, counters[index], value);
        end
        if (index == int'(CNT_GAPS) && (gap_events != value || gap_faults != value)) begin
          $fatal(1, "gap events %0d and faults %0d, expected %0d", gap_events, gap_faults,
                 value);
        end
        if (index == int'(CNT_PKT_FORMAT_ERROR) && format_faults != value) begin
          $fatal(1, "format faults %0d, expected %0d", format_faults, value);
        end
      end else begin
        code = $fscanf(fd, "%d %h %d %h", part, expected, synced, epoch);
        epoch += declared_part[part];
        read_sequence(part, expected, synced, epoch);
      end
    end
    $fclose(fd);

    reg_access(1'b1, REG_BASE_SEQUENCE, 32'h5A5A_A5A5, rdata, error);
    if (!error) $fatal(1, "write to the sequence window was not refused");
    reg_access(1'b0, REG_BASE_SEQUENCE + 16'h2, '0, rdata, error);
    if (!error) $fatal(1, "unaligned read was not refused");
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    void'($urandom(SEED));
    rst_n         = 1'b0;
    beat          = '0;
    beat_valid    = 1'b0;
    host_op       = '0;
    host_op_valid = 1'b0;
    reg_req       = '0;
    cycle         = 0;
    idle_cycles   = 0;
    driver_done   = 1'b0;
    latency_mode  = 1'b0;
    directed_mode = 1'b0;
    directed_declare   = '0;
    random_declare_off = 1'b0;
    beats_taken   = 0;
    latency_items = 0;
    latency_beats = 0;
    latency_first = 0;
    latency_last  = 0;
    expect_fd     = $fopen("expect.txt", "r");
    fault_fd      = $fopen("faults.txt", "r");
    if (expect_fd == 0 || fault_fd == 0) begin
      $fatal(1, "cannot open expect.txt or faults.txt");
    end
    read_gaps();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(negedge clk);

    drive();
    while (busy || item_valid) @(posedge clk);
    repeat (20) @(posedge clk);
    if (!$feof(expect_fd)) begin
      string rest;
      if ($fscanf(expect_fd, "%s", rest) == 1) begin
        $fatal(1, "items missing after %0d checked", items_checked);
      end
    end
    check_final();
    if (latency_items == 0) begin
      $fatal(1, "no latency item was checked");
    end
    if (declared_open.size() != 0) begin
      $fatal(1, "%0d declared gaps without their GAP fault", declared_open.size());
    end
    if (declare_waits == 0) begin
      $fatal(1, "no declared gap met a fault of the framer");
    end
    $display("declared gaps %0d, %0d cycles waiting behind a framer fault, %0d queued cases",
             declared_total, declare_waits, queued_episodes);
    $display("latency checked on %0d items, %0d beats in %0d cycles without gaps",
             latency_items, latency_beats, latency_last - latency_first + 1);
    $display("items checked %0d, cycles %0d", items_checked, cycle);
    $display("TEST PASSED");
    $finish;
  end

endmodule
