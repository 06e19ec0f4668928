// =============================================================================
// tb_tree_env.sv : tree array stimulus and checks for one lane count
// =============================================================================

module tb_tree_env #(
  parameter int unsigned LANES = 16
) (
  input  logic clk_i,
  output logic done_o,
  output int   errors_o
);

  import sgb_pkg::*;

  localparam int unsigned TPL        = TREES / LANES;
  localparam int unsigned EVALS      = 160;
  localparam int unsigned MAX_PUSHES = 1024;

  // ===========================================================================
  // DUT
  // ===========================================================================

  logic                                        rst_n;
  eval_item_t                                  eval_item;
  logic                                        eval_valid;
  logic                                        eval_ready;
  logic           [       1:0]                 slot_usable;
  thr_prefetch_t                               prefetch;
  leaf_slot_t                                  leaf_slot;
  logic           [ LANES-1:0][LEAF_IDX_W-1:0] leaf_idx;
  token_t                                      token;
  logic                                        token_valid;
  logic                                        token_free;
  node_bank_req_t                              node_req;
  logic                                        node_req_ready;
  logic                                        leaf_wait;
  node_bank_rsp_t                              node_rsp;
  logic                                        ue_event;
  logic                                        ue_slot;
  logic                                        busy;
  count_inc_t                                  count_inc;
  fault_t                                      fault;
  ecc_counts_t                                 ecc_count;
  scrub_cfg_t                                  scrub_cfg;
  ecc_inject_t                                 ecc_inject;
  logic                                        inject_done;
  logic                                        init_done;
  logic           [ARRAYS-1:0]                 scrub_wrap;

  sgb_tree_array #(
    .LANES(LANES)
  ) u_dut (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .eval_i          (eval_item),
    .eval_valid_i    (eval_valid),
    .eval_ready_o    (eval_ready),
    .slot_usable_i   (slot_usable),
    .prefetch_o      (prefetch),
    .leaf_slot_o     (leaf_slot),
    .leaf_idx_o      (leaf_idx),
    .token_o         (token),
    .token_valid_o   (token_valid),
    .token_free_i    (token_free),
    .node_req_i      (node_req),
    .node_req_ready_o(node_req_ready),
    .leaf_wait_i     (leaf_wait),
    .node_rsp_o      (node_rsp),
    .ue_event_o      (ue_event),
    .ue_slot_o       (ue_slot),
    .busy_o          (busy),
    .count_inc_o     (count_inc),
    .fault_o         (fault),
    .ecc_count_o     (ecc_count),
    .scrub_cfg_i     (scrub_cfg),
    .ecc_inject_i    (ecc_inject),
    .inject_done_o   (inject_done),
    .init_done_o     (init_done),
    .scrub_wrap_o    (scrub_wrap)
  );

  // ===========================================================================
  // Vectors
  // ===========================================================================

  logic                            eval_slot   [EVALS];
  logic [  FEATURES-1:0]           eval_missing[EVALS];
  logic [  FEATURES-1:0][FP_W-1:0] eval_feature[EVALS];
  logic [LEAF_IDX_W-1:0]           expect_leaf [EVALS] [TREES];
  logic [LEAF_IDX_W-1:0]           expect_zero [EVALS] [TREES];
  bit                              zero_model;

  int                              errors;

  task automatic fail(string message);
    errors++;
    if (errors < 20) $display("[%0d lanes] %0t: %s", LANES, $time, message);
  endtask

  task automatic load_vectors();
    int fd;
    int code;
    fd = $fopen("evals.txt", "r");
    if (fd == 0) $fatal(1, "evals.txt missing");
    for (int e = 0; e < EVALS; e++) begin
      code = $fscanf(fd, "%h %h", eval_slot[e], eval_missing[e]);
      for (int f = 0; f < FEATURES; f++) begin
        code = $fscanf(fd, "%h", eval_feature[e][f]);
      end
    end
    $fclose(fd);
    fd = $fopen("expect.txt", "r");
    if (fd == 0) $fatal(1, "expect.txt missing");
    for (int e = 0; e < EVALS; e++) begin
      for (int t = 0; t < TREES; t++) begin
        code = $fscanf(fd, "%h", expect_leaf[e][t]);
      end
    end
    $fclose(fd);
    fd = $fopen("expect_zero.txt", "r");
    if (fd == 0) $fatal(1, "expect_zero.txt missing");
    for (int e = 0; e < EVALS; e++) begin
      for (int t = 0; t < TREES; t++) begin
        code = $fscanf(fd, "%h", expect_zero[e][t]);
      end
    end
    $fclose(fd);
  endtask

  // ===========================================================================
  // Host port
  // ===========================================================================

  logic [NODE_PAIR_W-1:0] read_data;
  logic                   read_ue;

  // Drive after the clock edge and sample before the next one
  task automatic host_access(logic write, logic slot, int lane, int level, int addr,
                             logic [NODE_PAIR_W-1:0] data);
    node_req = '{
      valid: 1'b1,
      write: write,
      slot: slot,
      lane: 4'(lane),
      level: 3'(level),
      addr: BANK_ADDR_W'(addr),
      wdata: data
    };
    do @(negedge clk_i); while (!node_req_ready);
    @(posedge clk_i);
    #1;
    node_req = '0;
    if (!write) begin
      do @(negedge clk_i); while (!node_rsp.valid);
      read_data = node_rsp.rdata;
      read_ue   = node_rsp.ue;
      @(posedge clk_i);
      #1;
    end
  endtask

  // The word at slot 0, lane 0, level 5, address 0 (node 31 of tree 0) takes a
  // flip armed across initialization. A corrected read writes it back, an uncorrectable one is
  // rewritten here.
  task automatic check_init_flip(logic double_bit);
    int ce_before;
    int ue_before;
    int ue_faults_before;
    ce_before        = node_ce_count;
    ue_before        = node_ue_count;
    ue_faults_before = node_ue_faults;
    last_ce_fault    = '0;
    host_access(1'b0, 1'b0, 0, DEPTH - 1, 0, '0);
    repeat (4) @(posedge clk_i);
    #1;
    if (read_ue !== double_bit) fail("initialization flip: wrong read status");
    if (double_bit) begin
      if (node_ue_count - ue_before != 1 || node_ue_faults - ue_faults_before != 1
          || last_ue_fault.index != 16'h001F) begin
        fail("initialization flip: uncorrectable word not reported");
      end
      host_access(1'b1, 1'b0, 0, DEPTH - 1, 0, '0);
    end else begin
      if (read_data !== '0 || node_ce_count - ce_before != 1 || !last_ce_fault.valid
          || last_ce_fault.index != 16'h001F) begin
        fail("initialization flip: corrected word not reported");
      end
    end
    host_access(1'b0, 1'b0, 0, DEPTH - 1, 0, '0);
    repeat (4) @(posedge clk_i);
    #1;
    if (read_ue || read_data !== '0 || node_ce_count - ce_before != 32'(!double_bit)) begin
      fail("initialization flip: word not repaired");
    end
  endtask

  // Rewrites a clean word with one flip, or two when bit_b is not negative
  task automatic inject_node(logic slot, int lane, int level, int addr, int bit_a, int bit_b,
                             output logic [NODE_PAIR_W-1:0] word);
    host_access(1'b0, slot, lane, level, addr, '0);
    word       = read_data;
    ecc_inject = '{
      arm: 1'b1,
      array: ARR_NODE,
      bit_a: 8'(bit_a),
      bit_b: 8'(bit_b),
      double_bit: bit_b >= 0
    };
    host_access(1'b1, slot, lane, level, addr, word);
    ecc_inject = '0;
  endtask

  task automatic load_nodes();
    int                      fd;
    int                      code;
    int                      slot;
    int                      lane;
    int                      level;
    int                      addr;
    logic  [NODE_PAIR_W-1:0] word;
    int                      count;
    string                   name;
    name  = $sformatf("nodes_%0d.txt", LANES);
    fd    = $fopen(name, "r");
    count = 0;
    if (fd == 0) $fatal(1, "%s missing", name);
    while ($fscanf(
      fd, "%h %h %h %h %h", slot, lane, level, addr, word
    ) == 5) begin
      host_access(1'b1, 1'(slot), lane, level, addr, word);
      count++;
      // Read back one word in seven
      if (count % 7 == 0) begin
        host_access(1'b0, 1'(slot), lane, level, addr, '0);
        if (read_data !== word || read_ue) fail("node read-back mismatch");
      end
    end
    $fclose(fd);
    if (count != 2 * TREES * 32) fail($sformatf("loaded %0d node words", count));
  endtask

  // ===========================================================================
  // Evaluation source
  // ===========================================================================

  int     pushed_evals;
  longint cycle;
  longint accept_cycle  [MAX_PUSHES];
  int     first_latency;
  int     push_eval_id  [MAX_PUSHES];
  int     drops;
  int     suppressed;

  task automatic push_eval(int e, int id);
    eval_item                     = '0;
    eval_item.etag.tag.pkt_id     = pkt_id_t'(id);
    eval_item.etag.tag.model_slot = eval_slot[e];
    eval_item.etag.instrument     = instr_t'(id);
    eval_item.missing             = eval_missing[e];
    eval_item.feature             = eval_feature[e];
    eval_valid                    = 1'b1;
    push_eval_id[id]              = e;
    do @(negedge clk_i); while (!eval_ready);
    @(posedge clk_i);
    accept_cycle[id] = cycle;
    #1;
    eval_valid = 1'b0;
  endtask

  // Tokens carry the number of evaluations pushed before them
  task automatic push_token(int preceding);
    eval_item              = '0;
    eval_item.is_token     = 1'b1;
    eval_item.token.pkt_id = pkt_id_t'(preceding);
    eval_valid             = 1'b1;
    do @(negedge clk_i); while (!eval_ready);
    @(posedge clk_i);
    #1;
    eval_valid = 1'b0;
  endtask

  // ===========================================================================
  // Leaf checker
  // ===========================================================================

  int completed;
  int expected_slot;
  int tokens_seen;
  int prefetch_seen;
  int ue_slots;
  int ue_events;
  int ce_faults;
  int queue_ce_faults;
  int queue_ue_faults;
  int injections;
  int scrub_passes;
  int bubbles;
  int drop_faults;
  int last_id;
  bit expect_node_ue;
  int node_ce_count;
  int node_ue_count;
  int queue_ce_count;
  int queue_ue_count;
  int node_ue_faults;
  int multi_cycles;
  int ecc_cycle_ce;
  int ecc_cycle_ue;
  fault_t last_ue_fault;
  fault_t last_ce_fault;
  fault_t last_queue_fault;

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      if (token_valid) begin
        tokens_seen++;
        if (int'(token.pkt_id) != completed) begin
          fail($sformatf("token after %0d evaluations, expected after %0d", completed, token.pkt_id
               ));
        end
      end
      if (prefetch.valid) prefetch_seen++;
      if (leaf_slot.valid) begin
        int id;
        int e;
        id = int'(leaf_slot.etag.tag.pkt_id);
        e  = push_eval_id[id];
        if (int'(leaf_slot.slot_idx) != expected_slot) begin
          fail($sformatf("slot %0d, expected %0d", leaf_slot.slot_idx, expected_slot));
        end
        if (leaf_slot.model_slot != eval_slot[e]) fail("wrong model slot on leaf");
        if (leaf_slot.node_ue) begin
          ue_slots++;
          if (!expect_node_ue) fail("unexpected node_ue");
        end else begin
          for (int l = 0; l < LANES; l++) begin
            logic [LEAF_IDX_W-1:0] want;
            want = zero_model ? expect_zero[e][int'(leaf_slot.slot_idx)*LANES+l]
                              : expect_leaf[e][int'(leaf_slot.slot_idx)*LANES+l];
            if (leaf_idx[l] !== want) begin
              fail($sformatf(
                   "eval %0d tree %0d: leaf %0d, expected %0d",
                   id,
                   int'(leaf_slot.slot_idx) * LANES + l,
                   leaf_idx[l],
                   want
                   ));
            end
          end
        end
        if (leaf_slot.last_slot != (int'(leaf_slot.slot_idx) == TPL - 1)) fail("last_slot");
        if (leaf_slot.last_slot) begin
          if (id == 0) first_latency = int'(cycle - accept_cycle[0]);
          if (id <= last_id) fail("evaluations out of order");
          last_id = id;
          completed++;
          expected_slot = 0;
        end else begin
          expected_slot++;
        end
      end
      if (ue_event) ue_events++;
      if (scrub_wrap[ARR_NODE]) scrub_passes++;
      if (count_inc[CNT_SCRUB_BUBBLES]) bubbles++;
      if (count_inc[CNT_EVAL_DROPPED]) drops++;
      if (count_inc[CNT_EVAL_SUPPRESSED_MODEL]) suppressed++;
      if (fault.valid && fault.code == FAULT_ECC_CORRECTED) ce_faults++;
      if (fault.valid && fault.code == FAULT_EVAL_QUEUE_FULL) drop_faults++;
      if (fault.valid && fault.array == 8'(ARR_EVAL_QUEUE)) begin
        if (fault.code == FAULT_ECC_CORRECTED) queue_ce_faults++;
        if (fault.code == FAULT_ECC_UNCORRECTED) queue_ue_faults++;
        if (fault.code != FAULT_EVAL_QUEUE_FULL) last_queue_fault = fault;
      end
      if (inject_done) injections++;
      node_ce_count  += int'(ecc_count[ARR_NODE].corrected);
      node_ue_count  += int'(ecc_count[ARR_NODE].uncorrected);
      queue_ce_count += int'(ecc_count[ARR_EVAL_QUEUE].corrected);
      queue_ue_count += int'(ecc_count[ARR_EVAL_QUEUE].uncorrected);
      if (int'(ecc_count[ARR_NODE].corrected) == ecc_cycle_ce
          && int'(ecc_count[ARR_NODE].uncorrected) == ecc_cycle_ue) begin
        multi_cycles++;
      end
      for (int a = 0; a < ARRAYS; a++) begin
        if (a != int'(ARR_NODE) && a != int'(ARR_EVAL_QUEUE) && ecc_count[a] != '0) begin
          fail($sformatf("ECC count for array %0d", a));
        end
      end
      if (fault.valid && fault.array == 8'(ARR_NODE)) begin
        if (fault.code == FAULT_ECC_UNCORRECTED) begin
          node_ue_faults++;
          last_ue_fault = fault;
        end
        if (fault.code == FAULT_ECC_CORRECTED) last_ce_fault = fault;
      end
    end else if (leaf_slot.valid || token_valid || node_req_ready || prefetch.valid) begin
      fail("output while in reset");
    end
  end

  // ===========================================================================
  // Leaf unit token FIFO
  // ===========================================================================

  // Tokens leave at a random pace, one cycle in four at most, so that the
  // credit runs out whenever tokens come back to back
  int tokens_held;
  int tokens_held_max;
  bit hold_tokens;

  always @(posedge clk_i) begin
    bit go;
    if (!rst_n) begin
      tokens_held = 0;
      token_free <= 1'b0;
    end else begin
      go = !hold_tokens && (tokens_held != 0) && ($urandom_range(3) == 0);
      token_free <= go;
      tokens_held = tokens_held + int'(token_valid) - int'(go);
      if (tokens_held > tokens_held_max) tokens_held_max = tokens_held;
      if (tokens_held > int'(LEAF_TOKEN_DEPTH)) begin
        fail($sformatf("%0d tokens held, room for %0d", tokens_held, LEAF_TOKEN_DEPTH));
      end
    end
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================

  task automatic wait_idle();
    do @(negedge clk_i); while (busy);
    @(posedge clk_i);
    #1;
  endtask

  initial begin
    int id;
    int start_cycle;
    int waited;
    errors          = 0;
    done_o          = 1'b0;
    rst_n           = 1'b1;
    eval_item       = '0;
    eval_valid      = 1'b0;
    node_req        = '0;
    slot_usable     = 2'b11;
    scrub_cfg       = '{enable: 1'b0, interval: 16'd0};
    ecc_inject      = '0;
    pushed_evals    = 0;
    cycle           = 0;
    first_latency   = -1;
    completed       = 0;
    expected_slot   = 0;
    tokens_seen     = 0;
    tokens_held_max = 0;
    hold_tokens     = 1'b0;
    prefetch_seen   = 0;
    drops           = 0;
    suppressed      = 0;
    ue_slots        = 0;
    ue_events       = 0;
    ce_faults       = 0;
    queue_ce_faults = 0;
    queue_ue_faults = 0;
    injections      = 0;
    zero_model      = 1'b0;
    scrub_passes    = 0;
    bubbles         = 0;
    leaf_wait       = 1'b0;
    drop_faults     = 0;
    last_id         = -1;
    expect_node_ue  = 1'b0;
    node_ce_count   = 0;
    node_ue_count   = 0;
    queue_ce_count  = 0;
    queue_ue_count  = 0;
    node_ue_faults  = 0;
    multi_cycles    = 0;
    ecc_cycle_ce    = -1;
    ecc_cycle_ue    = -1;
    last_ue_fault   = '0;
    last_ce_fault   = '0;
    last_queue_fault = '0;
    load_vectors();

    // An edge asserts the reset, so no flop keeps its initial value
    #1;
    rst_n = 1'b0;

    // A flip armed across initialization lands on the first initialization write
    ecc_inject = '{arm: 1'b1, array: ARR_NODE, bit_a: 8'd5, bit_b: 8'd0, double_bit: 1'b0};
    repeat (4) @(posedge clk_i);
    #1;
    rst_n = 1'b1;
    do @(posedge clk_i); while (!init_done);
    #1;
    ecc_inject = '0;
    if (injections != 1) fail($sformatf("%0d injections during initialization", injections));
    check_init_flip(1'b0);

    $display("[%0d lanes] %0t: initialized", LANES, $time);

    // Model images for both slots
    load_nodes();
    $display("[%0d lanes] %0t: nodes loaded", LANES, $time);
    scrub_cfg = '{enable: 1'b1, interval: 16'd16};

    // Every evaluation with spacing around the issue interval, tokens between
    id        = 0;
    for (int e = 0; e < EVALS; e++) begin
      repeat ($urandom_range(TPL + 3, TPL - 2)) @(posedge clk_i);
      #1;
      push_eval(e, id);
      id++;
      if ($urandom_range(2) == 0) push_token(id);
    end
    push_token(id);
    wait_idle();
    if (completed != EVALS) fail($sformatf("%0d of %0d evaluations completed", completed, EVALS));
    if (drops != 0) fail("evaluations dropped at line rate");
    if (prefetch_seen != EVALS) fail("prefetch count");
    // Queue and issue take 2 cycles, then 1 per issue slot and 8 to the leaf
    if (first_latency != TPL + 9) fail($sformatf("latency %0d cycles", first_latency));
    $display("[%0d lanes] acceptance to last leaf index: %0d cycles", LANES, first_latency);
    $display("[%0d lanes] %0t: stream done", LANES, $time);

    // Token burst while the leaf unit frees none. The credit lets 16 tokens
    // out; the other 4 and the evaluation among them wait in the queue.
    begin
      int done_before;
      int seen_before;
      wait (tokens_held == 0);
      repeat (2) @(posedge clk_i);
      #1;
      done_before = completed;
      seen_before = tokens_seen;
      hold_tokens = 1'b1;
      push_eval(0, id);
      id++;
      for (int k = 0; k < 19; k++) push_token(id);
      push_eval(1, id);
      id++;
      push_token(id);
      repeat (200) @(posedge clk_i);
      #1;
      if (tokens_seen - seen_before != int'(LEAF_TOKEN_DEPTH)) begin
        fail($sformatf("%0d tokens left without credit", tokens_seen - seen_before));
      end
      if (completed - done_before != 1) fail("evaluation overtook tokens waiting for credit");
      hold_tokens = 1'b0;
      wait_idle();
      if (tokens_seen - seen_before != 20) fail("tokens lost after the credit returned");
      if (completed - done_before != 2) fail("evaluation lost behind the token burst");
    end
    $display("[%0d lanes] %0t: token burst done", LANES, $time);

    // Burst: the queue keeps four, the rest are dropped and counted
    begin
      int burst_start;
      int done_before;
      burst_start = id;
      done_before = completed;
      for (int e = 0; e < 10; e++) begin
        push_eval(e, id);
        id++;
      end
      repeat (2) @(posedge clk_i);
      #1;
      push_token(done_before + 10 - drops);
      wait_idle();
      if (drops + completed - done_before != 10) fail("burst accounting");
      if (drops < 4 || drop_faults != drops) fail($sformatf("burst dropped %0d", drops));
    end

    // Slot 1 unusable: its evaluations are suppressed, slot 0 still runs
    slot_usable = 2'b01;
    begin
      int done_before;
      int expect_suppressed;
      done_before       = completed;
      expect_suppressed = 0;
      for (int e = 20; e < 40; e++) begin
        repeat (TPL) @(posedge clk_i);
        #1;
        push_eval(e, id);
        id++;
        if (eval_slot[e]) expect_suppressed++;
      end
      wait_idle();
      if (suppressed != expect_suppressed) fail("suppressed count");
      if (completed - done_before != 20 - expect_suppressed) fail("suppressed evaluations ran");
    end
    slot_usable = 2'b11;

    // Correctable error in the root word of tree 0, slot 0: leaves stay right,
    // the word is reported once and written back
    begin
      logic [NODE_PAIR_W-1:0] root;
      int                     ce_before;
      scrub_cfg = '{enable: 1'b0, interval: 16'd16};
      host_access(1'b0, 1'b0, 0, 0, 0, '0);
      root       = read_data;
      ce_before  = ce_faults;
      ecc_inject = '{arm: 1'b1, array: ARR_NODE, bit_a: 8'd7, bit_b: 8'd0, double_bit: 1'b0};
      host_access(1'b1, 1'b0, 0, 0, 0, root);
      ecc_inject = '0;
      for (int e = 0; e < 6; e++) begin
        repeat (TPL) @(posedge clk_i);
        #1;
        push_eval(e * 2, id);
        id++;
      end
      wait_idle();
      repeat (20) @(posedge clk_i);
      #1;
      if (ce_faults - ce_before != 1)
        fail($sformatf("%0d corrected faults", ce_faults - ce_before));
      host_access(1'b0, 1'b0, 0, 0, 0, '0);
      repeat (4) @(posedge clk_i);
      #1;
      if (read_data !== root || ce_faults - ce_before != 1) fail("root word not written back");

      // Uncorrectable: the evaluation carries node_ue and the event names slot 0
      ecc_inject = '{arm: 1'b1, array: ARR_NODE, bit_a: 8'd3, bit_b: 8'd60, double_bit: 1'b1};
      host_access(1'b1, 1'b0, 0, 0, 0, root);
      ecc_inject     = '0;
      scrub_cfg      = '{enable: 1'b0, interval: 16'd16};
      expect_node_ue = 1'b1;
      push_eval(0, id);
      id++;
      wait_idle();
      if (ue_slots != 1) fail($sformatf("%0d slots with node_ue", ue_slots));
      if (ue_events == 0) fail("no ue event");
      expect_node_ue = 1'b0;
      host_access(1'b1, 1'b0, 0, 0, 0, root);
      scrub_cfg = '{enable: 1'b1, interval: 16'd16};
    end

    // Scrub finds a corrected word in an idle bank and writes it back
    begin
      logic [NODE_PAIR_W-1:0] word;
      int                     ce_before;
      int                     wraps_before;
      scrub_cfg = '{enable: 1'b0, interval: 16'd4};
      host_access(1'b0, 1'b1, 2, 3, 1, '0);
      word       = read_data;
      ce_before  = ce_faults;
      ecc_inject = '{arm: 1'b1, array: ARR_NODE, bit_a: 8'd40, bit_b: 8'd0, double_bit: 1'b0};
      host_access(1'b1, 1'b1, 2, 3, 1, word);
      ecc_inject   = '0;
      wraps_before = scrub_passes;
      scrub_cfg    = '{enable: 1'b1, interval: 16'd4};
      repeat (2 * 32 * TPL * 4 + 64) @(posedge clk_i);
      #1;
      if (ce_faults - ce_before != 1) fail($sformatf("scrub reported %0d", ce_faults - ce_before));
      if (scrub_passes == wraps_before) fail("no scrub pass");
      scrub_cfg = '{enable: 1'b0, interval: 16'd4};
      repeat (8) @(posedge clk_i);
      #1;
      host_access(1'b0, 1'b1, 2, 3, 1, '0);
      repeat (4) @(posedge clk_i);
      #1;
      if (read_data !== word || ce_faults - ce_before != 1) fail("scrub write-back missing");
      scrub_cfg = '{enable: 1'b1, interval: 16'd16};
    end

    // Evaluation write-back against host writes in its cycle and while pending
    begin
      int                     e;
      int                     ce_before;
      logic [NODE_PAIR_W-1:0] first_root;
      logic [NODE_PAIR_W-1:0] last_root;
      logic [NODE_PAIR_W-1:0] other_root;
      scrub_cfg = '{enable: 1'b0, interval: 16'd16};
      e         = 0;
      while (eval_slot[e]) e++;
      repeat (8) @(posedge clk_i);
      #1;

      // Write to the same word in the cycle of the corrected read: the write stands
      host_access(1'b0, 1'b0, 0, 0, TPL - 1, '0);
      last_root  = read_data;
      ce_before  = ce_faults;
      ecc_inject = '{arm: 1'b1, array: ARR_NODE, bit_a: 8'd11, bit_b: 8'd0, double_bit: 1'b0};
      host_access(1'b1, 1'b0, 0, 0, TPL - 1, last_root);
      ecc_inject = '0;
      push_eval(e, id);
      id++;
      do @(negedge clk_i); while (!prefetch.valid);
      @(posedge clk_i);
      #1;
      // Granted as the last tree leaves level 0, the cycle its root is checked
      host_access(1'b1, 1'b0, 0, 0, TPL - 1, last_root ^ NODE_PAIR_W'(1));
      wait_idle();
      repeat (20) @(posedge clk_i);
      #1;
      if (ce_faults - ce_before != 1)
        fail($sformatf("same-cycle write: %0d corrected faults", ce_faults - ce_before));
      host_access(1'b0, 1'b0, 0, 0, TPL - 1, '0);
      repeat (4) @(posedge clk_i);
      #1;
      if (read_data !== (last_root ^ NODE_PAIR_W'(1)) || ce_faults - ce_before != 1)
        fail("write-back restored old data over a host write");
      host_access(1'b1, 1'b0, 0, 0, TPL - 1, last_root);

      // Write to the same word of the other slot while the write-back waits for
      // the busy bank: the write-back still lands
      host_access(1'b0, 1'b1, 0, 0, 0, '0);
      other_root = read_data;
      host_access(1'b0, 1'b0, 0, 0, 0, '0);
      first_root = read_data;
      ce_before  = ce_faults;
      ecc_inject = '{arm: 1'b1, array: ARR_NODE, bit_a: 8'd23, bit_b: 8'd0, double_bit: 1'b0};
      host_access(1'b1, 1'b0, 0, 0, 0, first_root);
      ecc_inject = '0;
      push_eval(e, id);
      id++;
      do @(negedge clk_i); while (!prefetch.valid);
      repeat (2) @(posedge clk_i);
      #1;
      host_access(1'b1, 1'b1, 0, 0, 0, other_root);
      wait_idle();
      repeat (20) @(posedge clk_i);
      #1;
      if (ce_faults - ce_before != 1)
        fail($sformatf("other-slot write: %0d corrected faults", ce_faults - ce_before));
      host_access(1'b0, 1'b0, 0, 0, 0, '0);
      repeat (4) @(posedge clk_i);
      #1;
      if (read_data !== first_root || ce_faults - ce_before != 1)
        fail("write-back lost to a write of the other slot");
      scrub_cfg = '{enable: 1'b1, interval: 16'd16};
    end

    // Host read of the busy bank under back-to-back evaluations: one bubble
    // after 512 cycles of waiting, spent at the next evaluation start
    begin
      logic [NODE_PAIR_W-1:0] deep;
      int                     bubbles_before;
      scrub_cfg = '{enable: 1'b0, interval: 16'd16};
      host_access(1'b0, 1'b0, 1, 5, 3, '0);
      bubbles_before = bubbles;
      deep = read_data;
      fork
        begin
          for (int e = 0; e < 5200 / TPL; e++) begin
            push_eval(0, id);
            id++;
            repeat (TPL - 1) @(posedge clk_i);
            #1;
          end
        end
        begin
          repeat (40) @(posedge clk_i);
          start_cycle = 0;
          #1;
          node_req = '{
            valid: 1'b1,
            write: 1'b0,
            slot: 1'b0,
            lane: 4'd1,
            level: 3'd5,
            addr: BANK_ADDR_W'(3),
            wdata: '0
          };
          do begin
            @(negedge clk_i);
            start_cycle++;
          end while (!node_req_ready);
          @(posedge clk_i);
          #1;
          node_req = '0;
          waited   = start_cycle;
          do @(negedge clk_i); while (!node_rsp.valid);
          if (node_rsp.rdata !== deep) fail("read under load");
        end
      join
      wait_idle();
      if (waited < 512 || waited > 512 + TPL + 16) fail($sformatf("host waited %0d cycles", waited));
      if (bubbles - bubbles_before != 1) fail($sformatf("%0d bubbles", bubbles - bubbles_before));
      $display("[%0d lanes] host read of a busy bank waited %0d cycles", LANES, waited);
      scrub_cfg = '{enable: 1'b1, interval: 16'd16};
    end

    // Scrub of the active slot under back-to-back evaluations. The walker is
    // stopped at the start of slot 0 after a pass, and a corrected word is
    // placed in step 1 at level 5, where the evaluations never read. Steps 0
    // and 1 and the write-back take a bubble each unless the issue leaves a gap.
    begin
      int                     e;
      int                     lane;
      int                     ce_before;
      int                     bubbles_before;
      int                     wraps_before;
      int                     found_at;
      int                     limit;
      logic [NODE_PAIR_W-1:0] word;
      e = 0;
      while (eval_slot[e]) e++;
      lane = 0;
      while (int'(expect_leaf[e][lane]) / 4 == 1) lane++;
      wraps_before = scrub_passes;
      scrub_cfg    = '{enable: 1'b1, interval: 16'd2};
      while (scrub_passes == wraps_before) @(posedge clk_i);
      #1;
      scrub_cfg = '{enable: 1'b0, interval: 16'd16};
      repeat (12) @(posedge clk_i);
      #1;
      inject_node(1'b0, lane, 5, 1, 21, -1, word);
      ce_before      = ce_faults;
      bubbles_before = bubbles;
      last_ce_fault  = '0;
      found_at       = -1;
      limit          = 2 * (16 + TPL + 530) + 16;
      fork
        begin
          for (int n = 0; n < (limit + 1200) / TPL; n++) begin
            push_eval(e, id);
            id++;
            repeat (TPL - 1) @(posedge clk_i);
            #1;
          end
        end
        begin
          repeat (8) @(posedge clk_i);
          #1;
          scrub_cfg = '{enable: 1'b1, interval: 16'd16};
          for (int c = 0; c < limit && found_at < 0; c++) begin
            @(posedge clk_i);
            if (last_ce_fault.valid) found_at = c;
          end
        end
      join
      wait_idle();
      scrub_cfg = '{enable: 1'b0, interval: 16'd16};
      if (found_at < 0) fail($sformatf("active slot word not scrubbed within %0d cycles", limit));
      if (last_ce_fault.index != 16'((lane << 6) | 33) || last_ce_fault.pkt_id != '0) begin
        fail($sformatf("scrub entry %h packet %0d", last_ce_fault.index, last_ce_fault.pkt_id));
      end
      if (ce_faults - ce_before != 1) fail($sformatf("%0d corrected faults", ce_faults - ce_before));
      if (bubbles - bubbles_before < 2 || bubbles - bubbles_before > 4) begin
        fail($sformatf("%0d bubbles under load", bubbles - bubbles_before));
      end
      host_access(1'b0, 1'b0, lane, 5, 1, '0);
      repeat (4) @(posedge clk_i);
      #1;
      if (read_data !== word || ce_faults - ce_before != 1) fail("scrub write-back under load");
      $display("[%0d lanes] active slot scrub step found its word after %0d cycles, %0d bubbles",
               LANES, found_at, bubbles - bubbles_before);
    end

    // A leaf access waiting for its bank gets a bubble after 512 cycles
    begin
      int bubbles_before;
      int waited_bubble;
      bubbles_before = bubbles;
      waited_bubble  = -1;
      fork
        begin
          for (int n = 0; n < 1200 / TPL; n++) begin
            push_eval(0, id);
            id++;
            repeat (TPL - 1) @(posedge clk_i);
            #1;
          end
        end
        begin
          repeat (40) @(posedge clk_i);
          #1;
          leaf_wait = 1'b1;
          for (int c = 0; c < 600 && waited_bubble < 0; c++) begin
            @(posedge clk_i);
            if (count_inc[CNT_SCRUB_BUBBLES]) waited_bubble = c;
          end
          #1;
          leaf_wait = 1'b0;
        end
      join
      wait_idle();
      if (waited_bubble < 510 || waited_bubble > 512 + TPL + 4) begin
        fail($sformatf("bubble for a leaf access after %0d cycles", waited_bubble));
      end
      if (bubbles - bubbles_before != 1) fail($sformatf("%0d bubbles", bubbles - bubbles_before));
    end

    // Queue word errors: an armed injection stores the first of three
    // back-to-back evaluations, which takes the flips
    for (int double_bit = 0; double_bit < 2; double_bit++) begin
      int done_before;
      int suppressed_before;
      int injections_before;
      done_before = completed;
      suppressed_before = suppressed;
      injections_before = injections;
      ecc_inject = '{
        arm: 1'b1,
        array: ARR_EVAL_QUEUE,
        bit_a: 8'd100,
        bit_b: 8'd201,
        double_bit: 1'(double_bit)
      };
      for (int e = 0; e < 3; e++) begin
        push_eval(4 + e, id);
        id++;
      end
      push_token(done_before + 3 - double_bit);
      wait_idle();
      ecc_inject = '0;
      repeat (4) @(posedge clk_i);
      #1;
      if (injections - injections_before != 1) fail("queue injection not applied once");
      if (completed - done_before != 3 - double_bit) fail("queue error outcome");
      if (suppressed - suppressed_before != double_bit) fail("queue error not suppressed");
      if (last_queue_fault.pkt_id != pkt_id_t'(id - 3)) fail("queue error names another packet");
    end
    if (queue_ce_faults != 1 || queue_ue_faults != 1) fail("queue error faults");

    // Several lanes and levels in one cycle: tree roots of lanes 0 to 3 (three
    // corrected, one uncorrectable) are checked together, then the level 1 word
    // of tree 0 beside the root of issue slot 1 in lane 0.
    begin
      int                     e;
      int                     ce_before;
      int                     ue_before;
      int                     ue_faults_before;
      int                     waited_scrub;
      logic [NODE_PAIR_W-1:0] saved[6];
      scrub_cfg = '{enable: 1'b0, interval: 16'd16};
      e         = 0;
      while (eval_slot[e]) e++;
      repeat (8) @(posedge clk_i);
      #1;
      inject_node(1'b0, 0, 0, 0, 2, -1, saved[0]);
      inject_node(1'b0, 1, 0, 0, 9, -1, saved[1]);
      inject_node(1'b0, 2, 0, 0, 30, -1, saved[2]);
      inject_node(1'b0, 3, 0, 0, 4, 50, saved[3]);
      inject_node(1'b0, 0, 1, 0, 12, -1, saved[4]);
      inject_node(1'b0, 0, 0, 1, 13, -1, saved[5]);
      ce_before        = node_ce_count;
      ue_before        = node_ue_count;
      ue_faults_before = node_ue_faults;
      multi_cycles     = 0;
      ecc_cycle_ce     = 3;
      ecc_cycle_ue     = 1;
      last_ce_fault    = '0;
      expect_node_ue   = 1'b1;
      push_eval(e, id);
      id++;
      wait_idle();
      repeat (20) @(posedge clk_i);
      #1;
      expect_node_ue = 1'b0;
      if (node_ce_count - ce_before != 5 || node_ue_count - ue_before != 1) begin
        fail($sformatf("evaluation counted %0d corrected and %0d uncorrectable",
                       node_ce_count - ce_before, node_ue_count - ue_before));
      end
      if (multi_cycles != 1) fail("three corrected and one uncorrectable word not in one cycle");
      if (node_ue_faults - ue_faults_before != 1
          || last_ue_fault.index != 16'(3 << 6)) begin
        fail($sformatf("uncorrectable entry %h", last_ue_fault.index));
      end
      if (!last_ce_fault.valid || last_ce_fault.index != 16'(LANES << 6)
          || last_ce_fault.pkt_id != pkt_id_t'(id - 1)) begin
        fail($sformatf("corrected entry %h", last_ce_fault.index));
      end
      for (int l = 0; l < 4; l++) host_access(1'b1, 1'b0, l, 0, 0, saved[l]);
      host_access(1'b1, 1'b0, 0, 1, 0, saved[4]);
      host_access(1'b1, 1'b0, 0, 0, 1, saved[5]);

      // One scrub read finds two corrected lanes and one uncorrectable lane
      inject_node(1'b1, 1, 2, 3, 17, -1, saved[0]);
      inject_node(1'b1, 2, 2, 3, 33, -1, saved[1]);
      inject_node(1'b1, 3, 2, 3, 1, 70, saved[2]);
      ce_before        = node_ce_count;
      ue_before        = node_ue_count;
      ue_faults_before = node_ue_faults;
      multi_cycles     = 0;
      ecc_cycle_ce     = 2;
      ecc_cycle_ue     = 1;
      scrub_cfg        = '{enable: 1'b1, interval: 16'd2};
      waited_scrub     = 0;
      while (node_ue_count == ue_before && waited_scrub < 2 * 32 * TPL * 4 + 64) begin
        @(posedge clk_i);
        waited_scrub++;
      end
      #1;
      scrub_cfg = '{enable: 1'b0, interval: 16'd2};
      repeat (8) @(posedge clk_i);
      #1;
      if (multi_cycles != 1 || node_ue_count - ue_before != 1) begin
        fail($sformatf("scrub counted %0d corrected and %0d uncorrectable in %0d cycles",
                       node_ce_count - ce_before, node_ue_count - ue_before, multi_cycles));
      end
      if (node_ue_faults - ue_faults_before != 1 || last_ue_fault.index
          != 16'((1 << 14) | ((LANES + 3) << 6) | 5)) begin
        fail($sformatf("scrub uncorrectable entry %h", last_ue_fault.index));
      end
      host_access(1'b1, 1'b1, 3, 2, 3, saved[2]);
      ce_before = node_ce_count;
      ue_before = node_ue_count;
      for (int l = 1; l < 4; l++) begin
        host_access(1'b0, 1'b1, l, 2, 3, '0);
        if (read_ue || read_data !== saved[l-1]) fail("scrubbed word not restored");
      end
      repeat (4) @(posedge clk_i);
      #1;
      if (node_ce_count != ce_before || node_ue_count != ue_before) fail("scrub write-back missing");
      ecc_cycle_ce = -1;
      ecc_cycle_ue = -1;
      scrub_cfg    = '{enable: 1'b1, interval: 16'd16};
    end

    // Reset in mid-traffic, a host write presented in the first cycle after it,
    // then evaluations against the cleared banks. A double flip armed across
    // the reset lands on the first initialization write.
    for (int e = 0; e < 3; e++) begin
      push_eval(e, id);
      id++;
    end
    repeat (5) @(posedge clk_i);
    #1;
    rst_n = 1'b0;
    repeat (3) @(posedge clk_i);
    #1;
    expected_slot = 0;
    injections    = 0;
    ecc_inject    = '{arm: 1'b1, array: ARR_NODE, bit_a: 8'd3, bit_b: 8'd60, double_bit: 1'b1};
    rst_n         = 1'b1;
    zero_model    = 1'b1;
    host_access(1'b1, 1'b0, 0, 0, 0, '0);
    if (!init_done) fail("host write completed before initialization");
    ecc_inject = '0;
    if (injections != 1) fail("double flip not taken by initialization");
    check_init_flip(1'b1);
    begin
      int done_before;
      done_before = completed;
      for (int e = 0; e < 8; e++) begin
        repeat (TPL) @(posedge clk_i);
        #1;
        push_eval(e, id);
        id++;
      end
      push_token(done_before + 8);
      wait_idle();
      if (completed - done_before != 8) fail("evaluations after reset");
    end

    $display("[%0d lanes] %0d evaluations, %0d tokens (at most %0d held), %0d dropped, %0d suppressed, %0d errors",
             LANES, completed, tokens_seen, tokens_held_max, drops, suppressed, errors);
    errors_o = errors;
    done_o   = 1'b1;
  end

endmodule
