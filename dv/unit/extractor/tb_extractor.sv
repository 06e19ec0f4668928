// =============================================================================
// tb_extractor.sv : field extractor against the reference script
// =============================================================================

module tb_extractor;

  import sgb_pkg::*;

  localparam int unsigned MAX_ERRORS = 20;
  localparam int unsigned CYCLE_LIMIT = 400_000;
  localparam int unsigned DRAIN_LIMIT = 20_000;
  localparam int unsigned LATENCY = 3;
  localparam int unsigned INIT_LIMIT = 40;
  localparam int SEED_TB = 11;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ===========================================================================
  // Device under test
  // ===========================================================================

  frm_item_t                item;
  logic                     item_valid;
  logic                     item_ready;
  sym_req_t                 sym;
  logic                     sym_valid;
  logic                     sym_ready;
  fld_item_t                fld;
  logic                     fld_valid;
  logic                     fld_ready;
  logic                     busy;
  reg_req_t                 reg_req;
  reg_rsp_t                 reg_rsp;
  count_inc_t               count_inc;
  fault_t                   fault;
  ecc_counts_t              ecc_count;
  scrub_cfg_t               scrub_cfg;
  ecc_inject_t              ecc_inject;
  logic                     inject_done;
  logic                     init_done;
  logic        [ARRAYS-1:0] scrub_wrap;

  sgb_field_extractor u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .item_i       (item),
      .item_valid_i (item_valid),
      .item_ready_o (item_ready),
      .sym_o        (sym),
      .sym_valid_o  (sym_valid),
      .sym_ready_i  (sym_ready),
      .fld_o        (fld),
      .fld_valid_o  (fld_valid),
      .fld_ready_i  (fld_ready),
      .busy_o       (busy),
      .reg_req_i    (reg_req),
      .reg_rsp_o    (reg_rsp),
      .count_inc_o  (count_inc),
      .fault_o      (fault),
      .ecc_count_o  (ecc_count),
      .scrub_cfg_i  (scrub_cfg),
      .ecc_inject_i (ecc_inject),
      .inject_done_o(inject_done),
      .init_done_o  (init_done),
      .scrub_wrap_o (scrub_wrap)
  );

  // ===========================================================================
  // Expected records
  // ===========================================================================

  typedef struct {
    frm_item_t item;
    bit        launch;
  } stim_t;

  typedef struct {
    logic [7:0]  code;
    logic [7:0]  array;
    logic [15:0] index;
    logic [31:0] pkt_id;
    bit          any_pkt;
  } fault_exp_t;

  sym_req_t    sym_exp       [$];
  fld_item_t   fld_exp       [$];
  stim_t       stim          [$];
  fault_exp_t  fault_exp     [$];
  int unsigned launch_cycle  [$];

  int unsigned sym_seen;
  int unsigned fld_seen;
  int unsigned cycle;
  int unsigned errors;
  int unsigned unknown_count;
  int unsigned format_count;
  int unsigned field_wraps;
  int unsigned injections;
  int unsigned worst_latency;
  int unsigned type_corrected;
  int unsigned type_uncorrected;
  int unsigned field_corrected;
  int unsigned field_uncorrected;
  int unsigned lookup_forwards;
  int unsigned side_forwards;
  bit          hold_faults;
  fault_t      held_faults   [$];

  // The cycle of a scrub read is not visible at the ports, so the cycles in
  // which the tables take a scrub read and a host write of each word are
  // taken from inside the extractor. A FIELD word is timed by the row read of
  // the scrub and of the host write.
  localparam int unsigned FIELD_WORDS = TYPES * FIELDS;

  int unsigned type_scrub_cycle [TYPES];
  int unsigned type_write_cycle [TYPES];
  int unsigned field_scrub_cycle[FIELD_WORDS];
  int unsigned field_write_cycle[FIELD_WORDS];
  int unsigned meet_scrub_first [ARRAYS];
  int unsigned meet_write_first [ARRAYS];
  int unsigned meet_next_cycle  [ARRAYS];

  // Traffic profile, in percent
  int unsigned sym_ready_pct;
  int unsigned fld_ready_pct;
  int unsigned valid_pct;
  bit          check_latency;

  function automatic void report(string text);
    errors++;
    if (errors <= MAX_ERRORS) begin
      $display("ERROR at cycle %0d: %s", cycle, text);
    end
  endfunction

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  task automatic load_expected();
    int fd;
    sym_req_t sym_value;
    fld_item_t fld_value;
    fd = $fopen("sym.vec", "r");
    if (fd == 0) begin
      $fatal(1, "cannot open sym.vec");
    end
    while ($fscanf(
        fd, "%h", sym_value
    ) == 1) begin
      sym_exp.push_back(sym_value);
    end
    $fclose(fd);
    fd = $fopen("fld.vec", "r");
    if (fd == 0) begin
      $fatal(1, "cannot open fld.vec");
    end
    while ($fscanf(
        fd, "%h", fld_value
    ) == 1) begin
      fld_exp.push_back(fld_value);
    end
    $fclose(fd);
    $display("expected: %0d symbol requests, %0d field items", sym_exp.size(), fld_exp.size());
    if (sym_exp.size() == 0 || fld_exp.size() == 0) begin
      $fatal(1, "no expected items");
    end
  endtask

  // ===========================================================================
  // Streams, sampled and driven at the clock edge
  // ===========================================================================

  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;

      // Input, never held off while both outputs are taken every cycle
      if (item_valid && !item_ready && check_latency) begin
        report("input stalled with both outputs ready");
      end
      if (item_valid && item_ready) begin
        if (stim[0].launch) begin
          launch_cycle.push_back(cycle);
        end
        void'(stim.pop_front());
        item_valid <= 1'b0;
      end
      if (!(item_valid && !item_ready)) begin
        if (stim.size() > 0 && chance(valid_pct)) begin
          item       <= stim[0].item;
          item_valid <= 1'b1;
        end else begin
          item_valid <= 1'b0;
          item       <= frm_item_t'({$urandom(), $urandom(), $urandom(), $urandom()});
        end
      end

      // Symbol requests
      if (sym_valid && sym_ready) begin
        if (sym_seen >= sym_exp.size()) begin
          report("unexpected symbol request");
        end else if (sym !== sym_exp[sym_seen]) begin
          report($sformatf(
                 "symbol request %0d: got %h, expected %h", sym_seen, sym, sym_exp[sym_seen]));
        end
        sym_seen++;
      end
      sym_ready <= chance(sym_ready_pct);

      // Field items
      if (fld_valid && fld_ready) begin
        int unsigned latency;
        if (fld_seen >= fld_exp.size() || launch_cycle.size() == 0) begin
          report("unexpected field item");
        end else begin
          if (fld !== fld_exp[fld_seen]) begin
            report($sformatf("field item %0d: got %h, expected %h", fld_seen, fld, fld_exp[fld_seen]
                   ));
          end
          latency = cycle - launch_cycle.pop_front();
          if (latency > worst_latency && check_latency) begin
            worst_latency = latency;
          end
          if (latency < LATENCY || (check_latency && latency != LATENCY)) begin
            report($sformatf("field item %0d: latency %0d", fld_seen, latency));
          end
        end
        fld_seen++;
      end
      fld_ready <= chance(fld_ready_pct);

      // Faults
      if (fault.valid) begin
        if (hold_faults) begin
          held_faults.push_back(fault);
        end else if (fault_exp.size() == 0) begin
          report($sformatf("unexpected fault %h", fault));
        end else begin
          fault_exp_t expected;
          expected = fault_exp.pop_front();
          if (fault.code !== expected.code || fault.array !== expected.array
              || fault.index !== expected.index
              || (fault.pkt_id !== expected.pkt_id && !expected.any_pkt)) begin
            report($sformatf(
                   "fault %h, expected code %h array %h index %h packet %h",
                   fault,
                   expected.code,
                   expected.array,
                   expected.index,
                   expected.pkt_id
                   ));
          end
        end
      end

      // ECC events, only in the extractor's own arrays
      type_corrected += int'(ecc_count[ARR_TYPE].corrected);
      type_uncorrected += int'(ecc_count[ARR_TYPE].uncorrected);
      field_corrected += int'(ecc_count[ARR_FIELD].corrected);
      field_uncorrected += int'(ecc_count[ARR_FIELD].uncorrected);
      for (int unsigned a = 0; a < ARRAYS; a++) begin
        if (a != int'(ARR_TYPE) && a != int'(ARR_FIELD) && ecc_count[a] != '0) begin
          report($sformatf("ECC count in array %0d", a));
        end
      end

      // Coverage of the row forwarding inside the tables
      lookup_forwards += int'(u_dut.u_tables.forward_q && u_dut.u_tables.row_lookup_q);
      side_forwards += int'(u_dut.u_tables.forward_q && !u_dut.u_tables.row_lookup_q);

      // Scrub reads and host writes of table words, for the meeting cases
      if (u_dut.u_tables.scrub_type_req) begin
        type_scrub_cycle[u_dut.u_tables.scrub_type_addr] = cycle;
      end
      if (u_dut.u_tables.host_write_type) begin
        type_write_cycle[u_dut.u_tables.host_type_idx] = cycle;
      end
      if (u_dut.u_tables.scrub_field_req) begin
        field_scrub_cycle[u_dut.u_tables.scrub_field_addr] = cycle;
      end
      if (u_dut.u_tables.host_field_start && reg_req.write) begin
        field_write_cycle[u_dut.u_tables.host_field_idx] = cycle;
      end

      unknown_count += int'(count_inc[CNT_MSG_UNKNOWN_TYPE]);
      format_count += int'(count_inc[CNT_MSG_FORMAT]);
      field_wraps += int'(scrub_wrap[ARR_FIELD]);
      injections += int'(inject_done);
      if ((count_inc & ~((COUNTERS'(1) << CNT_MSG_UNKNOWN_TYPE)
                         | (COUNTERS'(1) << CNT_MSG_FORMAT))) != '0) begin
        report("counter outside the extractor's own");
      end

      if (cycle > CYCLE_LIMIT) begin
        $fatal(1, "watchdog: %0d cycles", cycle);
      end
    end
  end

  // ===========================================================================
  // Register access
  // ===========================================================================

  `include "tb_reg_bus.svh"

  function automatic void clear_ecc();
    type_corrected    = 0;
    type_uncorrected  = 0;
    field_corrected   = 0;
    field_uncorrected = 0;
  endfunction

  // The field rows are written empty after reset, and no beat is taken before
  task automatic wait_init();
    int unsigned wait_cycles;
    wait_cycles = 0;
    while (!init_done) begin
      if (item_ready) begin
        report("beat taken before the tables are initialized");
      end
      @(negedge clk);
      wait_cycles++;
      if (wait_cycles > INIT_LIMIT) begin
        $fatal(1, "tables not initialized %0d cycles after reset", INIT_LIMIT);
      end
    end
  endtask

  task automatic drain();
    int unsigned wait_cycles;
    wait_cycles = 0;
    while (stim.size() != 0 || item_valid || busy || launch_cycle.size() != 0) begin
      @(negedge clk);
      wait_cycles++;
      if (wait_cycles > DRAIN_LIMIT) begin
        $fatal(1, "drain: %0d items left, busy %0d", stim.size(), busy);
      end
    end
    repeat (8) @(negedge clk);
    if (sym_valid || fld_valid || busy) begin
      $fatal(1, "outputs still active after drain");
    end
  endtask

  // Reset after some cycles of traffic. The cut traffic's outputs are
  // skipped, and a register read is presented in the first cycle after reset.
  task automatic reset_in_traffic(input int unsigned wait_cycles, input int unsigned sym_mark,
                                  input int unsigned fld_mark);
    repeat (wait_cycles) @(negedge clk);
    if (stim.size() == 0) begin
      report("traffic ended before the reset");
    end
    rst_n = 1'b0;
    item_valid <= 1'b0;
    repeat (3) begin
      @(negedge clk);
      if (item_ready || sym_valid || fld_valid || busy || reg_rsp.ready || fault.valid
          || init_done) begin
        report("outputs active in reset");
      end
    end
    stim.delete();
    launch_cycle.delete();
    sym_seen      = sym_mark;
    fld_seen      = fld_mark;
    unknown_count = 0;
    format_count  = 0;
    clear_ecc();
    reg_req <= '{valid: 1'b1, write: 1'b0, addr: 16'h0400, wdata: '0};
    rst_n = 1'b1;
    @(negedge clk);
    if (!reg_rsp.ready) begin
      @(negedge clk);
    end
    if (!reg_rsp.ready || reg_rsp.error || reg_rsp.rdata !== '0) begin
      report("register read right after reset failed");
    end
    reg_req <= '0;
    wait_init();
  endtask

  // An armed flip that a writer other than the host must take within a limit
  task automatic wait_injection(input int unsigned limit);
    int unsigned wait_cycles;
    wait_cycles = 0;
    while (injections == 0 && wait_cycles < limit) begin
      @(negedge clk);
      wait_cycles++;
    end
    if (injections == 0) begin
      report($sformatf("injection not applied within %0d cycles", limit));
    end
    injections = 0;
    ecc_inject <= '0;
    @(negedge clk);
  endtask

  // Reset with no traffic, and an injection armed a number of cycles after it
  // ends, while the field rows are initialized
  task automatic reset_armed(input int unsigned delay, input ecc_inject_t armed,
                             input bit applied);
    @(negedge clk);
    rst_n = 1'b0;
    item_valid <= 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (delay) @(negedge clk);
    injections = 0;
    ecc_inject <= armed;
    wait_init();
    @(negedge clk);
    if (applied && injections == 0) begin
      report("injection not applied by the initialization");
    end
    if (!applied && injections != 0) begin
      report("injection applied during the initialization");
    end
    if (applied) begin
      injections = 0;
      ecc_inject <= '0;
      @(negedge clk);
    end
  endtask

  // ===========================================================================
  // Scrub read against a host write of the same word
  // ===========================================================================

  localparam int unsigned MEET_INTERVAL = 8;
  localparam int unsigned MEET_LIMIT = 4 * TYPES * FIELDS * MEET_INTERVAL;

  function automatic int unsigned scrub_cycle(input bit is_type, input int unsigned index);
    return is_type ? type_scrub_cycle[index] : field_scrub_cycle[index];
  endfunction

  task automatic wait_scrub(input bit is_type, input int unsigned index, input int unsigned after,
                            input string what);
    int unsigned waited;
    waited = 0;
    while (scrub_cycle(is_type, index) <= after && waited < MEET_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    if (scrub_cycle(is_type, index) <= after) begin
      report($sformatf("%s: no scrub read of word %0d", what, index));
    end
  endtask

  // A TYPE word or a FIELD word (index TYPE * 16 + FIELD) holds a single flip,
  // and the host writes the word with the bits of change inverted, offset
  // cycles from the cycle in which the scrub is due to read it. The host value
  // must stand, and the flip counts once, with its fault, if the scrub read
  // came first.
  task automatic scrub_meets_write(input array_e array, input int unsigned index,
                                   input logic [7:0] flip_bit, input logic [31:0] change,
                                   input int offset);
    bit                    is_type;
    int unsigned           depth;
    logic [REG_ADDR_W-1:0] addr;
    logic [          31:0] mask;
    logic [          31:0] original;
    logic [          31:0] value;
    logic [          31:0] rdata;
    logic                  error;
    int unsigned           previous;
    int unsigned           start;
    int unsigned           due;
    int unsigned           read_cycle;
    int unsigned           write_cycle;
    int unsigned           corrected;
    int unsigned           other_events;
    bit                    scrub_first;
    string                 what;

    is_type  = (array == ARR_TYPE);
    depth    = is_type ? TYPES : FIELD_WORDS;
    addr     = (is_type ? REG_BASE_TYPE : REG_BASE_FIELD) + REG_ADDR_W'(4 * index);
    mask     = is_type ? 32'h0000_0FF7 : 32'h0001_FFFF;
    previous = (index + depth - 1) % depth;
    what     = $sformatf("%s word %0d, host write at %0d", is_type ? "TYPE" : "FIELD", index,
                         offset);

    // Scrub just past the word, then one bit of the word flipped
    start = cycle;
    scrub_cfg <= '{enable: 1'b1, interval: 16'(MEET_INTERVAL)};
    wait_scrub(is_type, index, start, what);
    reg_access(1'b0, addr, '0, original, error);
    injections = 0;
    ecc_inject <= '{arm: 1'b1, array: array, bit_a: flip_bit, bit_b: 8'd0, double_bit: 1'b0};
    reg_access(1'b1, addr, original, rdata, error);
    wait_injection(4);
    value = original ^ change;
    clear_ecc();
    held_faults.delete();
    hold_faults = 1'b1;

    // The scrub reads the word MEET_INTERVAL cycles after the word before it.
    // A request presented in cycle n is taken in cycle n + 1.
    start = cycle;
    wait_scrub(is_type, previous, start, what);
    due = scrub_cycle(is_type, previous) + MEET_INTERVAL;
    while (int'(cycle) + 1 < int'(due) + offset) begin
      @(negedge clk);
    end
    reg_access(1'b1, addr, value, rdata, error);
    if (error) begin
      report($sformatf("%s: write refused", what));
    end
    wait_scrub(is_type, index, start, what);
    scrub_cfg <= '0;

    read_cycle  = scrub_cycle(is_type, index);
    write_cycle = is_type ? type_write_cycle[index] : field_write_cycle[index];
    if (write_cycle <= start || read_cycle == write_cycle) begin
      report($sformatf("%s: scrub read in cycle %0d, host write in cycle %0d", what, read_cycle,
                       write_cycle));
    end
    scrub_first = read_cycle < write_cycle;
    meet_scrub_first[array] += 32'(scrub_first);
    meet_write_first[array] += 32'(!scrub_first);
    meet_next_cycle[array]  += 32'(read_cycle == write_cycle + 1 || write_cycle == read_cycle + 1);
    $display("%s: due %0d, scrub read %0d, host write %0d", what, due, read_cycle, write_cycle);

    reg_access(1'b0, addr, '0, rdata, error);
    if (error || (rdata & mask) !== (value & mask)) begin
      report($sformatf("%s: read %h, host wrote %h", what, rdata, value & mask));
    end
    repeat (4) @(negedge clk);
    corrected    = is_type ? type_corrected : field_corrected;
    other_events = type_corrected + type_uncorrected + field_corrected + field_uncorrected
                 - corrected;
    if (corrected != 32'(scrub_first) || other_events != 0) begin
      report($sformatf("%s: %0d corrected and %0d other events, scrub read first %0d", what,
                       corrected, other_events, scrub_first));
    end
    if (scrub_first) begin
      if (held_faults.size() != 1 || held_faults[0].code !== FAULT_ECC_CORRECTED
          || held_faults[0].array !== 8'(array) || held_faults[0].index !== 16'(index)
          || held_faults[0].pkt_id !== '0) begin
        report($sformatf("%s: %0d faults, first %h", what, held_faults.size(), held_faults[0]));
      end
    end else if (held_faults.size() != 0) begin
      report($sformatf("%s: fault %h without a scrub correction", what, held_faults[0]));
    end
    hold_faults = 1'b0;
    reg_access(1'b1, addr, original, rdata, error);
    clear_ecc();
  endtask

  // Both orders and a meeting in adjacent cycles must have been seen
  task automatic check_meetings(input array_e array);
    string name;
    name = (array == ARR_TYPE) ? "TYPE" : "FIELD";
    if (meet_scrub_first[array] == 0 || meet_write_first[array] == 0
        || meet_next_cycle[array] == 0) begin
      report($sformatf("%s sweep: scrub read first %0d, host write first %0d, adjacent %0d",
                       name, meet_scrub_first[array], meet_write_first[array],
                       meet_next_cycle[array]));
    end
    $display("%s host writes: %0d after the scrub read, %0d before, %0d in an adjacent cycle",
             name, meet_scrub_first[array], meet_write_first[array], meet_next_cycle[array]);
  endtask

  // ===========================================================================
  // Script
  // ===========================================================================

  task automatic run_script();
    int                  fd;
    string               command;
    logic        [127:0] value;
    int unsigned         a;
    int unsigned         b;
    int unsigned         c;
    int unsigned         d;
    int unsigned         e;
    ecc_inject_t         armed;
    logic        [ 31:0] rdata;
    logic                error;
    stim_t               entry;

    fd = $fopen("script.txt", "r");
    if (fd == 0) begin
      $fatal(1, "cannot open script.txt");
    end
    while ($fscanf(
        fd, "%s", command
    ) == 1) begin
      case (command)
        "T": begin
          void'($fscanf(fd, "%h %h", value, a));
          entry.item   = frm_item_t'(value);
          entry.launch = (a != 0);
          stim.push_back(entry);
        end
        "W", "X": begin
          void'($fscanf(fd, "%h %h", a, b));
          reg_access(1'b1, 16'(a), 32'(b), rdata, error);
          if (error !== (command == "X")) begin
            report($sformatf("write %h: error %0d", a, error));
          end
          if (ecc_inject.arm) begin
            repeat (2) @(negedge clk);
            if (injections == 0) begin
              report("injection not applied");
            end
            injections = 0;
            ecc_inject <= '0;
            // The injector rearms only after it has seen ARM low
            @(negedge clk);
          end
        end
        "R": begin
          void'($fscanf(fd, "%h %h %h", a, b, c));
          reg_access(1'b0, 16'(a), '0, rdata, error);
          if (error || ((rdata & 32'(c)) !== 32'(b))) begin
            report($sformatf("read %h: %h error %0d, expected %h", a, rdata, error, b));
          end
        end
        "P": begin
          void'($fscanf(fd, "%d %d %d %d", a, b, c, d));
          sym_ready_pct = a;
          fld_ready_pct = b;
          valid_pct     = c;
          check_latency = (d != 0);
        end
        "S": begin
          void'($fscanf(fd, "%h %h", a, b));
          scrub_cfg <= '{enable: (a != 0), interval: 16'(b)};
        end
        "I": begin
          void'($fscanf(fd, "%h %h %h %h", a, b, c, d));
          injections = 0;
          ecc_inject <= '{
              arm: 1'b1,
              array: array_e'(a),
              bit_a: 8'(b),
              bit_b: 8'(c),
              double_bit: (d != 0)
          };
        end
        "F": begin
          void'($fscanf(fd, "%h %h %h %h", a, b, c, d));
          fault_exp.push_back('{code: 8'(a), array: 8'(b), index: 16'(c), pkt_id: 32'(d),
                               any_pkt: 1'b0});
        end
        "G": begin
          void'($fscanf(fd, "%h %h %h", a, b, c));
          fault_exp.push_back('{code: 8'(a), array: 8'(b), index: 16'(c), pkt_id: '0,
                               any_pkt: 1'b1});
        end
        "M": begin
          void'($fscanf(fd, "%h %h %h %h %d", a, b, c, d, e));
          scrub_meets_write(array_e'(a), b, 8'(c), 32'(d), int'(e));
        end
        "N": begin
          check_meetings(ARR_TYPE);
          check_meetings(ARR_FIELD);
        end
        "V": begin
          if (lookup_forwards == 0 || side_forwards == 0) begin
            report("a lookup or a host read never read a row in the cycle of its write-back");
          end
          $display("rows read in the cycle of their write-back: %0d by lookups, %0d by others",
                   lookup_forwards, side_forwards);
        end
        "Y": begin
          void'($fscanf(fd, "%d", a));
          repeat (a) @(negedge clk);
        end
        "J": begin
          void'($fscanf(fd, "%d", a));
          wait_injection(a);
        end
        "B": begin
          void'($fscanf(fd, "%d %h %h %h %h %h", a, b, c, d, value, e));
          armed = '{
              arm: 1'b1,
              array: array_e'(b),
              bit_a: 8'(c),
              bit_b: 8'(d),
              double_bit: (value != 0)
          };
          reset_armed(a, armed, e != 0);
        end
        "D": begin
          drain();
        end
        "C": begin
          void'($fscanf(fd, "%h %h", a, b));
          if (unknown_count != a || format_count != b) begin
            report($sformatf(
                   "skips: %0d unknown type, %0d format, expected %0d and %0d",
                   unknown_count,
                   format_count,
                   a,
                   b
                   ));
          end
          unknown_count = 0;
          format_count  = 0;
        end
        "Z": begin
          void'($fscanf(fd, "%d %h %h", a, b, c));
          reset_in_traffic(a, b, c);
        end
        "E": begin
          void'($fscanf(fd, "%h %h %h %h", a, b, c, d));
          if (type_corrected != a || type_uncorrected != b || field_corrected != c
              || field_uncorrected != d) begin
            report($sformatf(
                   "ECC events: TYPE %0d/%0d FIELD %0d/%0d, expected %0d/%0d %0d/%0d",
                   type_corrected,
                   type_uncorrected,
                   field_corrected,
                   field_uncorrected,
                   a,
                   b,
                   c,
                   d
                   ));
          end
          clear_ecc();
        end
        "K": begin
          clear_ecc();
        end
        "Q": begin
          break;
        end
        default: begin
          $fatal(1, "unknown script command %s", command);
        end
      endcase
    end
    $fclose(fd);
  endtask

  initial begin
    rst_n         = 1'b0;
    item_valid    = 1'b0;
    item          = '0;
    sym_ready     = 1'b0;
    fld_ready     = 1'b0;
    reg_req       = '0;
    scrub_cfg     = '0;
    ecc_inject    = '0;
    sym_ready_pct = 100;
    fld_ready_pct = 100;
    valid_pct     = 100;
    check_latency = 1'b0;
    hold_faults   = 1'b0;
    type_scrub_cycle  = '{default: 0};
    type_write_cycle  = '{default: 0};
    field_scrub_cycle = '{default: 0};
    field_write_cycle = '{default: 0};
    meet_scrub_first  = '{default: 0};
    meet_write_first  = '{default: 0};
    meet_next_cycle   = '{default: 0};
    void'($urandom(SEED_TB));
    load_expected();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    wait_init();

    run_script();

    if (sym_seen != sym_exp.size() || fld_seen != fld_exp.size()) begin
      report($sformatf(
             "%0d of %0d symbol requests, %0d of %0d field items",
             sym_seen,
             sym_exp.size(),
             fld_seen,
             fld_exp.size()
             ));
    end
    if (fault_exp.size() != 0) begin
      report($sformatf("%0d expected faults missing", fault_exp.size()));
    end
    if (field_wraps == 0) begin
      report("field table scrub never wrapped");
    end
    $display("checked %0d symbol requests, %0d field items, %0d cycles, latency %0d", sym_seen,
             fld_seen, cycle, worst_latency);
    if (errors != 0) begin
      $fatal(1, "%0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
