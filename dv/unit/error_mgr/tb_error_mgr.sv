// =============================================================================
// tb_error_mgr.sv : error manager testbench
// =============================================================================

module tb_error_mgr;

  import sgb_pkg::*;

  timeunit 1ns;
  timeprecision 1ps;

  localparam int unsigned WATCHDOG_CYCLES = 400000;
  localparam int unsigned DEPTH = FAULT_QUEUE_DEPTH;

  localparam logic [REG_ADDR_W-1:0] FAULT_COUNT = REG_BASE_ERROR + 16'h00;
  localparam logic [REG_ADDR_W-1:0] FAULT_LO = REG_BASE_ERROR + 16'h04;
  localparam logic [REG_ADDR_W-1:0] FAULT_HI = REG_BASE_ERROR + 16'h08;
  localparam logic [REG_ADDR_W-1:0] FAULT_FLAGS = REG_BASE_ERROR + 16'h0C;
  localparam logic [REG_ADDR_W-1:0] SCRUB_INTERVAL = REG_BASE_ERROR + 16'h10;
  localparam logic [REG_ADDR_W-1:0] ECC_INJECT = REG_BASE_ERROR + 16'h14;
  localparam logic [REG_ADDR_W-1:0] SCRUB_ROUNDS = REG_BASE_ERROR + 16'h20;
  localparam logic [REG_ADDR_W-1:0] ECC_COUNTERS = REG_BASE_ERROR + 16'h40;
  localparam logic [REG_ADDR_W-1:0] SCRUB_PASSES = REG_BASE_ERROR + 16'hC0;

  localparam logic [ARRAYS-1:0] SCRUBBED_ARRAYS = 16'b1001_1101_1011_1101;

  // ===========================================================================
  // Clock, reset and device
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  reg_req_t                         reg_req = '0;
  reg_rsp_t                         reg_rsp;
  fault_t      [FAULT_SOURCES-1:0]  fault = '0;
  ecc_counts_t [FAULT_SOURCES-1:0]  ecc_count = '0;
  logic                             init_done_units = 1'b0;
  logic        [       ARRAYS-1:0]  scrub_wrap = '0;
  logic                             inject_done = 1'b0;
  scrub_cfg_t                       scrub_cfg;
  ecc_inject_t                      ecc_inject;
  logic                             init_done;
  logic                             fault_pending;
  logic                             fault_overflow;

  sgb_error_mgr u_dut (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .reg_req_i        (reg_req),
    .reg_rsp_o        (reg_rsp),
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

  `include "tb_check.svh"

  bit expect_pending = 1'b0;

  always @(negedge clk) begin
    if (expect_pending) begin
      check(fault_pending, "fault pending without a gap");
    end
  end

  // ===========================================================================
  // Reference queue
  // ===========================================================================

  // Faults of one cycle are taken in source order while fewer than 64 entries
  // are held. A read of FAULT_HI removes the head, and the queue sees the
  // removal from the cycle after the read is taken. A removed entry that
  // carries a single flip enters an ECC_CORRECTED fault in that cycle, after
  // the faults of the sources. Its INDEX is the entry's position, the number
  // of entries taken before it since reset, modulo 64.
  typedef enum logic [1:0] {
    FLIP_NONE,
    FLIP_SINGLE,
    FLIP_DOUBLE
  } flip_e;

  logic [63:0] model_queue [$];
  int unsigned model_position [$];
  flip_e       model_flip [$];
  logic [63:0] popped [$];
  bit          model_overflow = 1'b0;
  int unsigned size_at_access = 0;
  reg_req_t    request_at_access = '0;
  int unsigned drops_seen = 0;
  int unsigned overflow_pulses = 0;
  int unsigned taken_total = 0;
  flip_e       armed_flip = FLIP_NONE;
  longint unsigned model_corrected [ARRAYS];
  longint unsigned model_uncorrected [ARRAYS];

  function automatic logic [63:0] entry_of(fault_t f);
    return {f.pkt_id, f.index, f.array, f.code};
  endfunction

  // The first entry written after a queue arming takes its flip. Only flips
  // inside the 72-bit codeword are armed by the tests.
  function automatic void model_take(logic [63:0] entry);
    if (model_queue.size() < DEPTH) begin
      model_queue.push_back(entry);
      model_position.push_back(taken_total % DEPTH);
      model_flip.push_back(armed_flip);
      armed_flip = FLIP_NONE;
      taken_total++;
    end else begin
      model_overflow = 1'b1;
      drops_seen++;
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      model_queue.delete();
      model_position.delete();
      model_flip.delete();
      popped.delete();
      model_overflow    = 1'b0;
      size_at_access    = 0;
      request_at_access = '0;
      taken_total       = 0;
      armed_flip        = FLIP_NONE;
    end else begin
      int unsigned removed_position;
      flip_e       removed_flip;
      removed_position = 0;
      removed_flip     = FLIP_NONE;

      // Removal by the read answered now, taken at the previous edge
      if (reg_rsp.ready && request_at_access.valid && !request_at_access.write
          && (request_at_access.addr == FAULT_HI) && (size_at_access != 0)) begin
        popped.push_back(model_queue.pop_front());
        removed_position = model_position.pop_front();
        removed_flip     = model_flip.pop_front();
      end
      size_at_access    = model_queue.size();
      request_at_access = reg_req;

      // An arming written in this cycle reaches the faults taken at this edge,
      // because they are written in the next cycle
      if (reg_req.valid && reg_req.write && !reg_rsp.ready && (reg_req.addr == ECC_INJECT)) begin
        armed_flip = FLIP_NONE;
        if (reg_req.wdata[0] && (reg_req.wdata[5:1] == 5'(ARR_FAULT_QUEUE))) begin
          armed_flip = reg_req.wdata[22] ? FLIP_DOUBLE : FLIP_SINGLE;
        end
      end

      for (int unsigned s = 0; s < FAULT_SOURCES; s++) begin
        if (fault[s].valid) begin
          model_take(entry_of(fault[s]));
        end
      end
      if (removed_flip == FLIP_SINGLE) begin
        model_take({32'd0, 16'(removed_position), 8'(ARR_FAULT_QUEUE), FAULT_ECC_CORRECTED});
      end

      for (int unsigned a = 0; a < ARRAYS; a++) begin
        for (int unsigned s = 0; s < FAULT_SOURCES; s++) begin
          model_corrected[a] += ecc_count[s][a].corrected;
          model_uncorrected[a] += ecc_count[s][a].uncorrected;
        end
      end
      if (fault_overflow) begin
        overflow_pulses++;
      end
    end
  end

  // ===========================================================================
  // Register bus
  // ===========================================================================

  `include "tb_reg_bus.svh"
  `include "tb_reg_checks.svh"

  // Ends a request presented by hand as reg_access ends its own
  task automatic release_request();
    @(posedge clk);
    reg_req <= '0;
    @(negedge clk);
  endtask

  // Reads the head entry and compares it with the one the model removed
  task automatic pop_expect(input string what);
    logic [REG_DATA_W-1:0] low;
    logic [REG_DATA_W-1:0] high;
    reg_read(FAULT_LO, low);
    reg_read(FAULT_HI, high);
    @(negedge clk);
    if (popped.size() == 0) begin
      errors++;
      $error("%s: read an entry the model does not hold (0x%08h_%08h)", what, high, low);
    end else begin
      logic [63:0] expected;
      expected = popped.pop_front();
      check({high, low} == expected, $sformatf("%s: entry 0x%08h_%08h, expected 0x%016h", what,
                                               high, low, expected));
    end
  endtask

  task automatic drain_expect(input string what);
    int unsigned guard = 0;
    while ((model_queue.size() != 0) && (guard < 2 * DEPTH)) begin
      pop_expect(what);
      guard++;
    end
    repeat (3) @(negedge clk);
    read_expect(FAULT_COUNT, 32'd0, {what, ": count after draining"});
    read_expect(FAULT_LO, 32'd0, {what, ": FAULT_LO when empty"});
    read_expect(FAULT_HI, 32'd0, {what, ": FAULT_HI when empty"});
    check(!fault_pending, {what, ": no fault pending when empty"});
    check(popped.size() == 0, {what, ": every removed entry was read"});
  endtask

  // ===========================================================================
  // Fault sources
  // ===========================================================================

  int unsigned serial = 0;

  function automatic fault_t make_fault(int unsigned source);
    fault_t f;
    serial++;
    f.valid  = 1'b1;
    f.code   = fault_code_e'(8'(1 + (serial % 10)));
    f.array  = 8'(serial % ARRAYS);
    f.index  = 16'(serial * 37 + source);
    f.pkt_id = {4'(source), 28'(serial)};
    return f;
  endfunction

  // Drives the sources in mask for one cycle
  task automatic fire(input logic [FAULT_SOURCES-1:0] mask);
    for (int unsigned s = 0; s < FAULT_SOURCES; s++) begin
      fault[s] = mask[s] ? make_fault(s) : fault_t'('0);
    end
    @(negedge clk);
    fault = '0;
  endtask

  task automatic settle();
    repeat (6) @(negedge clk);
  endtask

  // Fills the queue to a number of entries, one source at a time
  task automatic fill_to(input int unsigned entries);
    while (model_queue.size() < entries) begin
      fire(FAULT_SOURCES'(1) << (model_queue.size() % FAULT_SOURCES));
    end
    settle();
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  task automatic test_reset_values();
    logic [REG_DATA_W-1:0] value;
    read_expect(FAULT_COUNT, 32'd0, "FAULT_COUNT after reset");
    read_expect(FAULT_LO, 32'd0, "FAULT_LO after reset");
    read_expect(FAULT_HI, 32'd0, "FAULT_HI after reset");
    read_expect(FAULT_FLAGS, 32'd0, "FAULT_FLAGS after reset");
    read_expect(SCRUB_INTERVAL, 32'h40, "SCRUB_INTERVAL after reset");
    read_expect(ECC_INJECT, 32'd0, "ECC_INJECT after reset");
    read_expect(SCRUB_ROUNDS, 32'd0, "SCRUB_ROUNDS after reset");
    for (int unsigned a = 0; a < ARRAYS; a++) begin
      read_expect(ECC_COUNTERS + 16'(8 * a), 32'd0, $sformatf("ECC_CORRECTED[%0d] after reset", a));
      read_expect(ECC_COUNTERS + 16'(8 * a + 4), 32'd0,
                  $sformatf("ECC_UNCORRECTABLE[%0d] after reset", a));
      read_expect(SCRUB_PASSES + 16'(4 * a), 32'd0, $sformatf("SCRUB_PASSES[%0d] after reset", a));
    end
    check(!scrub_cfg.enable, "scrub disabled before initialization");
    check(!init_done, "initialization not done after reset");
    check(!fault_pending && !fault_overflow, "no fault after reset");

    // Read-only registers refuse writes
    reg_write(FAULT_COUNT, 32'h1, 1'b1, "write to FAULT_COUNT");
    reg_write(FAULT_HI, 32'h1, 1'b1, "write to FAULT_HI");
    reg_write(SCRUB_ROUNDS, 32'h1, 1'b1, "write to SCRUB_ROUNDS");
    reg_write(ECC_COUNTERS + 16'h0C, 32'h1, 1'b1, "write to an ECC counter");
    reg_write(SCRUB_PASSES + 16'h3C, 32'h1, 1'b1, "write to a scrub pass counter");
    reg_read(16'h2218, value);
    check(value == 32'd0, "unused offset reads 0");
  endtask

  task automatic test_init_and_scrub();
    int unsigned passes [ARRAYS];
    check(!init_done, "init_done low while the units initialize");
    init_done_units = 1'b1;
    repeat (2) @(negedge clk);
    check(init_done, "init_done follows the units");
    check(scrub_cfg.enable && (scrub_cfg.interval == 16'd64), "scrub enabled at 64 cycles");

    reg_write(SCRUB_INTERVAL, 32'hABCD_0123, 1'b0, "SCRUB_INTERVAL write");
    read_expect(SCRUB_INTERVAL, 32'h0000_0123, "SCRUB_INTERVAL keeps bits 15:0");
    check(scrub_cfg.enable && (scrub_cfg.interval == 16'h0123), "scrub interval driven");
    reg_write(SCRUB_INTERVAL, 32'h0, 1'b0, "SCRUB_INTERVAL 0");
    @(negedge clk);
    check(!scrub_cfg.enable, "interval 0 stops the scrub");
    reg_write(SCRUB_INTERVAL, 32'h40, 1'b0, "SCRUB_INTERVAL back to 64");
    @(negedge clk);
    check(scrub_cfg.enable, "scrub enabled again");

    // Passes per array and rounds over the scrubbed arrays
    for (int unsigned a = 0; a < ARRAYS; a++) begin
      passes[a] = 0;
    end
    for (int unsigned a = 0; a < ARRAYS; a++) begin
      if (a != ARR_MAP) begin
        scrub_wrap = ARRAYS'(1) << a;
        passes[a]++;
        @(negedge clk);
      end
    end
    scrub_wrap = '0;
    settle();
    read_expect(SCRUB_ROUNDS, 32'd0, "no round before the map wraps");
    scrub_wrap = ARRAYS'(1) << ARR_MAP;
    passes[ARR_MAP]++;
    @(negedge clk);
    scrub_wrap = SCRUBBED_ARRAYS & ~(ARRAYS'(1) << ARR_NODE);
    for (int unsigned a = 0; a < ARRAYS; a++) begin
      passes[a] += scrub_wrap[a];
    end
    @(negedge clk);
    scrub_wrap = '0;
    settle();
    read_expect(SCRUB_ROUNDS, 32'd1, "one round after every scrubbed array wrapped");
    scrub_wrap = ARRAYS'(1) << ARR_NODE;
    passes[ARR_NODE]++;
    @(negedge clk);
    scrub_wrap = ~SCRUBBED_ARRAYS;
    for (int unsigned a = 0; a < ARRAYS; a++) begin
      passes[a] += scrub_wrap[a];
    end
    @(negedge clk);
    scrub_wrap = '0;
    settle();
    read_expect(SCRUB_ROUNDS, 32'd2, "second round, unscrubbed arrays do not count");
    for (int unsigned a = 0; a < ARRAYS; a++) begin
      read_expect(SCRUB_PASSES + 16'(4 * a), passes[a], $sformatf("SCRUB_PASSES[%0d]", a));
    end
  endtask

  task automatic test_all_sources();
    fire('1);
    settle();
    check(model_queue.size() == FAULT_SOURCES, "ten faults of one cycle held");
    read_expect(FAULT_COUNT, FAULT_SOURCES, "ten faults of one cycle counted");
    check(fault_pending, "fault pending with entries");
    fire(10'b10_1010_0101);
    fire(10'b01_0000_0001);
    settle();
    read_expect(FAULT_COUNT, FAULT_SOURCES + 7, "faults of later cycles counted");
    drain_expect("all sources");
    read_expect(FAULT_FLAGS, 32'd0, "no overflow for simultaneous sources");
  endtask

  // A source that faults in consecutive cycles while other sources are
  // written loses nothing while the queue has room
  task automatic test_burst_almost_empty();
    fill_to(2);
    fire('1);
    for (int unsigned i = 0; i < 12; i++) begin
      fire(10'b00_0010_0000 | ((i % 3 == 0) ? 10'b10_0000_0001 : 10'b0));
    end
    settle();
    check(model_queue.size() == 32, "burst into an almost empty queue all held");
    read_expect(FAULT_COUNT, 32'd32, "burst into an almost empty queue counted");
    read_expect(FAULT_FLAGS, 32'd0, "no overflow for a burst with room");
    check(drops_seen == 0, "model saw no drop");
    drain_expect("burst into an almost empty queue");
  endtask

  // Faults enter until the 64 entries are taken, and only then are dropped
  task automatic test_burst_almost_full();
    int unsigned pulses_before;
    pulses_before = overflow_pulses;
    fill_to(DEPTH - 14);
    fire('1);
    for (int unsigned i = 0; i < 6; i++) begin
      fire(10'b00_1000_0000);
    end
    settle();
    check(model_queue.size() == DEPTH, "burst into an almost full queue fills it");
    check(drops_seen == 2, $sformatf("two faults dropped, model saw %0d", drops_seen));
    read_expect(FAULT_COUNT, DEPTH, "full queue counted");
    read_expect(FAULT_FLAGS, 32'd1, "OVERFLOW after the drops");
    check(overflow_pulses - pulses_before == 2, "one overflow event per dropping cycle");
    drain_expect("burst into an almost full queue");
    reg_write(FAULT_FLAGS, 32'h1, 1'b0, "clear OVERFLOW");
    read_expect(FAULT_FLAGS, 32'd0, "OVERFLOW cleared");
    drops_seen = 0;
  endtask

  task automatic test_full_and_overflow();
    fill_to(DEPTH);
    read_expect(FAULT_FLAGS, 32'd0, "a full queue alone sets no OVERFLOW");
    fire(10'b00_0000_1000);
    settle();
    check(drops_seen == 1, "fault at a full queue dropped");
    read_expect(FAULT_FLAGS, 32'd1, "OVERFLOW set by the drop");
    read_expect(FAULT_COUNT, DEPTH, "count stays at 64");
    reg_write(FAULT_FLAGS, 32'h0, 1'b0, "write 0 to FAULT_FLAGS");
    read_expect(FAULT_FLAGS, 32'd1, "writing 0 keeps OVERFLOW");

    // One removal makes room for exactly one of the next faults
    pop_expect("head of the full queue");
    settle();
    fire(10'b00_0110_0000);
    settle();
    check(drops_seen == 2, "second fault of the cycle dropped");
    read_expect(FAULT_COUNT, DEPTH, "queue full again");
    drain_expect("full queue");
    reg_write(FAULT_FLAGS, 32'h1, 1'b0, "clear OVERFLOW");
    read_expect(FAULT_FLAGS, 32'd0, "OVERFLOW cleared");
    drops_seen = 0;
  endtask

  task automatic test_pending_level();
    check(!fault_pending, "pending low when empty");
    fire(10'b00_0000_0010);
    repeat (2) @(negedge clk);
    check(fault_pending, "pending rises with the first entry");
    pop_expect("single entry");
    @(negedge clk);
    check(!fault_pending, "pending falls when the last entry is read");
  endtask

  task automatic test_ecc_counters();
    for (int unsigned a = 0; a < ARRAYS; a++) begin
      model_corrected[a]   = 0;
      model_uncorrected[a] = 0;
    end

    // Every source reports the most events on every array in one cycle
    for (int unsigned s = 0; s < FAULT_SOURCES; s++) begin
      for (int unsigned a = 0; a < ARRAYS; a++) begin
        ecc_count[s][a].corrected   = '1;
        ecc_count[s][a].uncorrected = '1;
      end
    end
    @(negedge clk);

    // Random events from several lanes and banks in one cycle
    for (int unsigned step = 0; step < 300; step++) begin
      for (int unsigned s = 0; s < FAULT_SOURCES; s++) begin
        for (int unsigned a = 0; a < ARRAYS; a++) begin
          ecc_count[s][a].corrected   = ($urandom_range(3) == 0) ? 7'($urandom_range(16)) : 7'd0;
          ecc_count[s][a].uncorrected = ($urandom_range(7) == 0) ? 7'($urandom_range(4)) : 7'd0;
        end
      end
      @(negedge clk);
    end
    ecc_count = '0;
    settle();
    for (int unsigned a = 0; a < ARRAYS; a++) begin
      read_expect(ECC_COUNTERS + 16'(8 * a), 32'(model_corrected[a]),
                  $sformatf("ECC_CORRECTED[%0d]", a));
      read_expect(ECC_COUNTERS + 16'(8 * a + 4), 32'(model_uncorrected[a]),
                  $sformatf("ECC_UNCORRECTABLE[%0d]", a));
    end
  endtask

  // Errors planted in the queue's own words
  task automatic test_queue_injection();
    logic [REG_DATA_W-1:0] low;
    logic [REG_DATA_W-1:0] high;
    logic [          63:0] expected;
    logic [REG_DATA_W-1:0] inject_word;

    // Single flip in the first entry of a cycle with three faults
    inject_word = {9'd0, 1'b0, 8'd0, 8'd5, 5'(ARR_FAULT_QUEUE), 1'b1};
    reg_write(ECC_INJECT, inject_word, 1'b0, "arm a single flip");
    read_expect(ECC_INJECT, inject_word, "ECC_INJECT reads back");
    check(ecc_inject.arm && (ecc_inject.array == ARR_FAULT_QUEUE), "injection driven");
    fire(10'b10_0001_0010);
    settle();
    read_expect(ECC_INJECT, inject_word & ~32'h1, "ARM clears after the flip");
    pop_expect("corrected first entry");
    read_expect(ECC_COUNTERS + 16'(8 * ARR_FAULT_QUEUE), 32'(model_corrected[ARR_FAULT_QUEUE]) + 1,
                "corrected queue word counted");
    pop_expect("second entry clean");
    pop_expect("third entry clean");
    read_expect(ECC_COUNTERS + 16'(8 * ARR_FAULT_QUEUE), 32'(model_corrected[ARR_FAULT_QUEUE]) + 1,
                "clean words not counted");
    pop_expect("fault of the corrected entry");

    // Double flip: the entry is returned as read and counted
    inject_word = {9'd0, 1'b1, 8'd40, 8'd2, 5'(ARR_FAULT_QUEUE), 1'b1};
    reg_write(ECC_INJECT, inject_word, 1'b0, "arm a double flip");
    fire(10'b00_0100_0000);
    fire(10'b00_0000_0100);
    settle();
    reg_read(FAULT_LO, low);
    reg_read(FAULT_HI, high);
    @(negedge clk);
    expected = popped.pop_front();
    check({high, low} != expected, "double flip reaches the host");
    read_expect(ECC_COUNTERS + 16'(8 * ARR_FAULT_QUEUE + 4),
                32'(model_uncorrected[ARR_FAULT_QUEUE]) + 1, "uncorrectable queue word counted");
    pop_expect("entry after the double flip");

    // Another unit applying the flip disarms it
    inject_word = {9'd0, 1'b0, 8'd0, 8'd1, 5'(ARR_NODE), 1'b1};
    reg_write(ECC_INJECT, inject_word, 1'b0, "arm for another array");
    fire(10'b00_0000_0001);
    settle();
    read_expect(ECC_INJECT, inject_word, "a queue write leaves another array's flip armed");
    inject_done = 1'b1;
    @(negedge clk);
    inject_done = 1'b0;
    @(negedge clk);
    read_expect(ECC_INJECT, inject_word & ~32'h1, "inject_done disarms");
    pop_expect("entry written while another array was armed");
    read_expect(ECC_COUNTERS + 16'(8 * ARR_FAULT_QUEUE), 32'(model_corrected[ARR_FAULT_QUEUE]) + 1,
                "no flip in that entry");
  endtask

  // An arming of an ARRAY that names no array is refused and leaves the register
  task automatic test_inject_no_array();
    logic [REG_DATA_W-1:0] held_word;

    held_word = {9'd0, 1'b1, 8'd20, 8'd9, 5'(ARR_NODE), 1'b1};
    reg_write(ECC_INJECT, held_word, 1'b0, "arm for NODE");
    for (int unsigned array = ARRAYS; array < 32; array++) begin
      reg_write(ECC_INJECT, {9'd0, 1'b0, 8'd0, 8'd1, 5'(array), 1'b1}, 1'b1,
                $sformatf("arm for array %0d", array));
    end
    reg_write(ECC_INJECT, 32'hFFFF_FFFF, 1'b1, "ECC_INJECT of ones");
    read_expect(ECC_INJECT, held_word, "refused armings leave the NODE arming");
    check(ecc_inject.arm && (ecc_inject.array == ARR_NODE), "NODE injection still driven");

    reg_write(ECC_INJECT, 32'hFFFF_FFFE, 1'b0, "array 31 without ARM");
    read_expect(ECC_INJECT, 32'h007F_FFFE, "array 31 without ARM reads back");
    check(!ecc_inject.arm, "nothing armed for array 31");
    reg_write(ECC_INJECT, '0, 1'b0, "clear ECC_INJECT");
  endtask

  // A new arming written in the cycle of a flip, or in the cycle the flip is
  // reported, is kept and lands in the next entry
  task automatic test_rearm_beside_flip();
    logic [REG_DATA_W-1:0] first_word;
    logic [REG_DATA_W-1:0] second_word;
    logic [REG_DATA_W-1:0] corrected_before;
    logic [REG_DATA_W-1:0] corrected_after;

    first_word  = {9'd0, 1'b0, 8'd0, 8'd5, 5'(ARR_FAULT_QUEUE), 1'b1};
    second_word = {9'd0, 1'b0, 8'd0, 8'd9, 5'(ARR_FAULT_QUEUE), 1'b1};

    for (int unsigned delay = 0; delay < 2; delay++) begin
      reg_read(ECC_COUNTERS + 16'(8 * ARR_FAULT_QUEUE), corrected_before);
      reg_write(ECC_INJECT, first_word, 1'b0, "arm the first flip");

      // The fault is taken at the next edge and written with the flip one cycle
      // later. The flip is reported in the cycle after that.
      fire(10'b00_0000_0001);
      repeat (delay) @(negedge clk);
      reg_write(ECC_INJECT, second_word, 1'b0,
                $sformatf("re-arm %0d cycles after the flip", delay));
      read_expect(ECC_INJECT, second_word, $sformatf("re-arming %0d kept", delay));

      fire(10'b00_0000_0100);
      settle();
      read_expect(ECC_INJECT, second_word & ~32'h1,
                  $sformatf("re-arming %0d clears after its flip", delay));
      pop_expect("entry of the first flip");
      pop_expect("entry of the second flip");
      reg_read(ECC_COUNTERS + 16'(8 * ARR_FAULT_QUEUE), corrected_after);
      check(corrected_after == corrected_before + 2,
            $sformatf("re-arming %0d: %0d corrected queue words, expected 2", delay,
                      corrected_after - corrected_before));
      pop_expect("fault of the first flip");
      pop_expect("fault of the second flip");
    end
  endtask

  // Reads FAULT_HI and drives the sources in mask in its ready cycle, which
  // is the cycle in which the fault of a corrected head arrives
  task automatic pop_beside(input logic [FAULT_SOURCES-1:0] mask, input string what);
    logic [REG_DATA_W-1:0] low;
    logic [REG_DATA_W-1:0] high;
    logic [          63:0] expected;
    reg_read(FAULT_LO, low);
    reg_req.valid = 1'b1;
    reg_req.write = 1'b0;
    reg_req.addr  = FAULT_HI;
    reg_req.wdata = '0;
    @(negedge clk);
    while (!reg_rsp.ready) @(negedge clk);
    high = reg_rsp.rdata;
    fork
      fire(mask);
      release_request();
    join
    expected = popped.pop_front();
    check({high, low} == expected, $sformatf("%s: entry 0x%08h_%08h, expected 0x%016h", what, high,
                                             low, expected));
  endtask

  // A corrected entry enters its own fault when the host removes it
  task automatic test_corrected_entry();
    logic [REG_DATA_W-1:0] single_word;
    logic [REG_DATA_W-1:0] value;
    int unsigned           corrected_before;

    single_word = {9'd0, 1'b0, 8'd0, 8'd70, 5'(ARR_FAULT_QUEUE), 1'b1};
    drain_expect("before the corrected entries");
    reg_read(ECC_COUNTERS + 16'(8 * ARR_FAULT_QUEUE), value);
    corrected_before = value;

    // The last entry: FAULT stays asserted until its fault is taken
    reg_write(ECC_INJECT, single_word, 1'b0, "arm a check bit flip");
    fire(10'b00_0000_1000);
    settle();
    read_expect(FAULT_COUNT, 32'd1, "one corrected entry held");
    expect_pending = 1'b1;
    pop_expect("corrected last entry");
    settle();
    expect_pending = 1'b0;
    read_expect(FAULT_COUNT, 32'd1, "the fault of the corrected entry replaces it");
    read_expect(ECC_COUNTERS + 16'(8 * ARR_FAULT_QUEUE), corrected_before + 1,
                "corrected entry counted at its removal");
    pop_expect("fault of the corrected last entry");

    // The fault of a corrected entry can itself take a flip
    reg_write(ECC_INJECT, single_word, 1'b0, "arm for an entry");
    fire(10'b00_0100_0000);
    settle();
    reg_write(ECC_INJECT, single_word, 1'b0, "arm for the fault of that entry");
    pop_expect("corrected entry whose fault takes a flip");
    settle();
    pop_expect("flipped fault of the corrected entry");
    settle();
    pop_expect("fault of the flipped fault");
    read_expect(ECC_COUNTERS + 16'(8 * ARR_FAULT_QUEUE), corrected_before + 3,
                "entry and flipped fault counted");

    // A full queue: the removal leaves the room that the fault takes
    reg_write(ECC_INJECT, single_word, 1'b0, "arm for the head of a full queue");
    fill_to(DEPTH);
    pop_expect("corrected head of a full queue");
    settle();
    read_expect(FAULT_COUNT, DEPTH, "the fault refills the queue");
    read_expect(FAULT_FLAGS, 32'd0, "no overflow for the fault of a corrected head");
    check(drops_seen == 0, "model saw no drop");
    drain_expect("after a corrected head of a full queue");

    // Faults of every source in the cycle of the fault: source 0 takes the
    // room and the rest are dropped
    reg_write(ECC_INJECT, single_word, 1'b0, "arm for the head of a full queue again");
    fill_to(DEPTH);
    pop_beside('1, "corrected head beside faults of every source");
    settle();
    check(drops_seen == FAULT_SOURCES, $sformatf("%0d faults dropped, expected %0d", drops_seen,
                                                 FAULT_SOURCES));
    read_expect(FAULT_COUNT, DEPTH, "queue full after the drops");
    read_expect(FAULT_FLAGS, 32'd1, "OVERFLOW for the dropped fault of the corrected head");
    drain_expect("after the dropped fault of a corrected head");
    read_expect(ECC_COUNTERS + 16'(8 * ARR_FAULT_QUEUE), corrected_before + 5,
                "every corrected entry counted");
    reg_write(FAULT_FLAGS, 32'h1, 1'b0, "clear OVERFLOW");
    drops_seen = 0;
  endtask

  // Random faults and reads in parallel, checked against the reference queue
  task automatic test_random();
    bit done = 1'b0;
    fork
      begin
        for (int unsigned step = 0; step < 3000; step++) begin
          logic [FAULT_SOURCES-1:0] mask;
          mask = '0;
          if ($urandom_range(2) == 0) begin
            for (int unsigned s = 0; s < FAULT_SOURCES; s++) begin
              mask[s] = $urandom_range(4) == 0;
            end
          end
          fire(mask);
        end
        done = 1'b1;
      end
      begin
        while (!done) begin
          if (model_queue.size() != 0 && $urandom_range(1) == 0) begin
            pop_expect("random");
          end else begin
            @(negedge clk);
          end
        end
      end
    join
    settle();
    check(drops_seen != 0, "random traffic reached a full queue");
    drain_expect("random");
    reg_write(FAULT_FLAGS, 32'h1, 1'b0, "clear OVERFLOW after random traffic");
    drops_seen = 0;
  endtask

  // Reset with entries queued and faults arriving, then a fault and a read in
  // the first cycle after reset
  task automatic test_reset_mid_traffic();
    logic [REG_DATA_W-1:0] value;
    fill_to(20);
    fork
      fire('1);
      begin
        #1;
        rst_n = 1'b0;
      end
    join
    repeat (2) @(negedge clk);
    check(!fault_pending && !fault_overflow && !init_done, "outputs cleared in reset");
    check(!reg_rsp.ready, "no response in reset");
    init_done_units = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    fault[4] = make_fault(4);
    reg_req.valid = 1'b1;
    reg_req.addr = SCRUB_INTERVAL;
    @(negedge clk);
    fault = '0;
    while (!reg_rsp.ready) @(negedge clk);
    check(reg_rsp.rdata == 32'h40, "read in the first cycle after reset");
    release_request();
    settle();
    read_expect(FAULT_COUNT, 32'd1, "only the fault after reset is held");
    read_expect(FAULT_FLAGS, 32'd0, "no overflow after reset");
    reg_read(ECC_COUNTERS + 16'(8 * ARR_STATE), value);
    check(value == 0, "counters cleared by reset");
    drain_expect("after reset");
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    for (int unsigned a = 0; a < ARRAYS; a++) begin
      model_corrected[a]   = 0;
      model_uncorrected[a] = 0;
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    test_reset_values();
    test_init_and_scrub();
    test_all_sources();
    test_burst_almost_empty();
    test_burst_almost_full();
    test_full_and_overflow();
    test_pending_level();
    test_ecc_counters();
    test_queue_injection();
    test_inject_no_array();
    test_rearm_beside_flip();
    test_corrected_entry();
    test_random();
    test_reset_mid_traffic();

    repeat (5) @(negedge clk);
    $display("%0d cycles", cycle);
    finish_test();
  end

endmodule
