// =============================================================================
// tb_reduce_lanes.sv : reduction test harness for one lane count
// =============================================================================

module tb_reduce_lanes
  import sgb_pkg::*;
#(
  parameter int unsigned LANES = 16,
  parameter int unsigned SEED  = 1
) (
  input  logic clk_i,
  output logic done_o,
  output int   errors_o
);

  localparam int unsigned SLOTS   = TREES / LANES;
  localparam int unsigned LATENCY = 16;
  localparam int unsigned PAIRS   = LEAVES_PER_TREE / 2;

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic                             rst_n;
  leaf_slot_t                       leaf_slot;
  logic [LANES-1:0][LEAF_IDX_W-1:0] leaf_idx;
  token_t                           token;
  logic                             token_valid;
  logic                             token_free;
  score_t                           score;
  leaf_bank_req_t                   leaf_req;
  logic                             leaf_req_ready;
  leaf_bank_rsp_t                   leaf_rsp;
  logic                             leaf_wait;
  logic                             ue_event;
  logic                             ue_slot;
  logic                             busy;
  fault_t                           fault;
  ecc_counts_t                      ecc_count;
  scrub_cfg_t                       scrub_cfg;
  ecc_inject_t                      ecc_inject;
  logic                             inject_done;
  logic                             init_done;
  logic [ARRAYS-1:0]                scrub_wrap;

  sgb_leaf_reduce #(
    .LANES            (LANES)
  ) u_dut (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .leaf_slot_i      (leaf_slot),
    .leaf_idx_i       (leaf_idx),
    .token_i          (token),
    .token_valid_i    (token_valid),
    .token_free_o     (token_free),
    .score_o          (score),
    .leaf_req_i       (leaf_req),
    .leaf_req_ready_o (leaf_req_ready),
    .leaf_rsp_o       (leaf_rsp),
    .leaf_wait_o      (leaf_wait),
    .ue_event_o       (ue_event),
    .ue_slot_o        (ue_slot),
    .busy_o           (busy),
    .fault_o          (fault),
    .ecc_count_o      (ecc_count),
    .scrub_cfg_i      (scrub_cfg),
    .ecc_inject_i     (ecc_inject),
    .inject_done_o    (inject_done),
    .init_done_o      (init_done),
    .scrub_wrap_o     (scrub_wrap)
  );

  // ===========================================================================
  // Model image
  // ===========================================================================

  logic [FP_W-1:0] image [2][TREES][LEAVES_PER_TREE];
  int              ce_site [3];
  int              ue_site [3];
  int              first_ue_site [3];

  task automatic load_files();
    int fd;
    int got;
    fd = $fopen("leaves.txt", "r");
    if (fd == 0) $fatal(1, "cannot open leaves.txt");
    for (int s = 0; s < 2; s++) begin
      for (int t = 0; t < TREES; t++) begin
        for (int j = 0; j < LEAVES_PER_TREE; j++) begin
          got = $fscanf(fd, "%h", image[s][t][j]);
          if (got != 1) $fatal(1, "leaves.txt is short");
        end
      end
    end
    $fclose(fd);
    fd = $fopen("sites.txt", "r");
    if (fd == 0) $fatal(1, "cannot open sites.txt");
    got = $fscanf(fd, "%d %d %d %d %d %d", ce_site[0], ce_site[1], ce_site[2],
                  ue_site[0], ue_site[1], ue_site[2]);
    if (got != 6) $fatal(1, "sites.txt is short");
    $fclose(fd);
  endtask

  // ===========================================================================
  // Host port
  // ===========================================================================

  function automatic logic [BANK_ADDR_W-1:0] pair_addr(int tree, int pair);
    return BANK_ADDR_W'((tree / LANES) * PAIRS + pair);
  endfunction

  // Whole-struct assignments only, so the nonblocking updates cannot reorder
  task automatic host_write(int slot, int tree, int pair);
    leaf_bank_req_t request;
    request       = '0;
    request.valid = 1'b1;
    request.write = 1'b1;
    request.slot  = 1'(slot);
    request.lane  = 4'(tree % LANES);
    request.addr  = pair_addr(tree, pair);
    request.wdata = {image[slot][tree][2*pair+1], image[slot][tree][2*pair]};
    leaf_req <= request;
    do @(posedge clk_i); while (!leaf_req_ready);
  endtask

  task automatic host_read_check(int slot, int tree, int pair);
    leaf_bank_req_t request;
    request       = '0;
    request.valid = 1'b1;
    request.slot  = 1'(slot);
    request.lane  = 4'(tree % LANES);
    request.addr  = pair_addr(tree, pair);
    leaf_req <= request;
    do @(posedge clk_i); while (!leaf_req_ready);
    leaf_req <= '0;
    do @(posedge clk_i); while (!leaf_rsp.valid);
    if (leaf_rsp.ue || leaf_rsp.rdata != {image[slot][tree][2*pair+1], image[slot][tree][2*pair]})
    begin
      $display("ERROR: " , "LANES=%0d read slot %0d tree %0d pair %0d: got %h ue %0d", LANES, slot, tree, pair,
             leaf_rsp.rdata, leaf_rsp.ue);
      errors_o++;
    end
  endtask

  task automatic inject_write(int site [3], logic double_bit);
    ecc_inject_t arming;
    arming            = '0;
    arming.arm        = 1'b1;
    arming.array      = ARR_LEAF;
    arming.bit_a      = double_bit ? 8'd3 : 8'd10;
    arming.bit_b      = 8'd40;
    arming.double_bit = double_bit;
    ecc_inject <= arming;
    @(posedge clk_i);
    host_write(site[0], site[1], site[2]);
    leaf_req <= '0;
    do @(posedge clk_i); while (!inject_done);
    ecc_inject <= '0;
    @(posedge clk_i);
  endtask

  // ===========================================================================
  // Expected stream
  // ===========================================================================

  int          expected_kind [$];
  logic [31:0] expected_value [$];
  int          expected_flags [$];
  int          expected_ue [$];
  int          expected_check [$];
  longint      last_slot_cycle [$];
  longint      cycle;
  int          scores_seen;
  int          tokens_seen;
  int          ue_events [2];
  int          ce_faults;
  int          ue_faults;
  logic        free_run;
  int          cancels;
  int          leaf_ce_count;
  int          leaf_ue_count;
  int          multi_cycles;

  // Write-backs that a host write overtook
  always @(posedge clk_i) begin
    if (rst_n && u_dut.u_banks.wb_valid_q && u_dut.u_banks.wb_clash) cancels++;
  end

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
  end

  // One credit back to the tree array in the cycle after each token leaves
  logic token_left_q;

  always @(posedge clk_i) begin
    if (!rst_n) begin
      token_left_q <= 1'b0;
    end else begin
      if (token_free != token_left_q) begin
        $display("ERROR: " , "LANES=%0d token_free_o %0d, a token left the cycle before: %0d", LANES,
                 token_free, token_left_q);
        errors_o++;
      end
      token_left_q <= score.valid && score.is_token;
    end
  end

  task automatic load_expected();
    int          fd;
    int          kind;
    logic [31:0] value;
    int          flags;
    int          ue;
    int          check;
    fd = $fopen("expected.txt", "r");
    if (fd == 0) $fatal(1, "cannot open expected.txt");
    while ($fscanf(fd, "%d %h %h %d %d", kind, value, flags, ue, check) == 5) begin
      expected_kind.push_back(kind);
      expected_value.push_back(value);
      expected_flags.push_back(flags);
      expected_ue.push_back(ue);
      expected_check.push_back(check);
    end
    $fclose(fd);
  endtask

  always @(posedge clk_i) begin
    if (rst_n && score.valid && !free_run) begin
      if (expected_kind.size() == 0) begin
        $display("ERROR: " , "LANES=%0d unexpected output item", LANES);
        errors_o++;
      end else begin
        automatic int          kind  = expected_kind.pop_front();
        automatic logic [31:0] value = expected_value.pop_front();
        automatic int          flags = expected_flags.pop_front();
        automatic int          ue    = expected_ue.pop_front();
        automatic int          check = expected_check.pop_front();
        if (kind == 1) begin
          tokens_seen++;
          if (!score.is_token || score.token.pkt_id != value || score.token.commit != 1'(flags))
          begin
            $display("ERROR: " , "LANES=%0d token %0d expected, got is_token %0d pkt %0d", LANES, value,
                   score.is_token, score.token.pkt_id);
            errors_o++;
          end
        end else begin
          automatic longint issued = last_slot_cycle.pop_front();
          scores_seen++;
          if (score.is_token) begin
            $display("ERROR: " , "LANES=%0d score %0d expected, got a token", LANES, scores_seen);
            errors_o++;
          end else if (score.ue != 1'(ue) || (check != 0 && (score.score != value
                       || score.flags != 5'(flags)))) begin
            $display("ERROR: " , "LANES=%0d score %0d: got %h flags %h ue %0d, expected %h flags %h ue %0d",
                   LANES, scores_seen, score.score, score.flags, score.ue, value, flags, ue);
            errors_o++;
          end
          if (cycle - issued != longint'(LATENCY)) begin
            $display("ERROR: " , "LANES=%0d score %0d latency %0d", LANES, scores_seen, cycle - issued);
            errors_o++;
          end
        end
      end
    end
    if (rst_n && ue_event) begin
      ue_events[ue_slot]++;
    end
    if (rst_n && fault.valid) begin
      if (fault.code == FAULT_ECC_CORRECTED) ce_faults++;
      if (fault.code == FAULT_ECC_UNCORRECTED) begin
        ue_faults++;
        if (fault.index != 16'((ue_site[0] << 14) | (1 << 13) | (ue_site[1] << 6)
                               | (2 * ue_site[2]))) begin
          $display("ERROR: " , "LANES=%0d fault index %h", LANES, fault.index);
          errors_o++;
        end
      end
      if (fault.array != 8'(ARR_LEAF)) begin
        $display("ERROR: " , "LANES=%0d fault names array %0d", LANES, fault.array);
        errors_o++;
      end
    end
    if (rst_n) begin
      leaf_ce_count += int'(ecc_count[ARR_LEAF].corrected);
      leaf_ue_count += int'(ecc_count[ARR_LEAF].uncorrected);
      if (ecc_count[ARR_LEAF].corrected == 7'd2 && ecc_count[ARR_LEAF].uncorrected == 7'd1) begin
        multi_cycles++;
      end
      for (int a = 0; a < ARRAYS; a++) begin
        if (a != int'(ARR_LEAF) && ecc_count[a] != '0) begin
          $display("ERROR: ", "LANES=%0d ECC count for array %0d", LANES, a);
          errors_o++;
        end
      end
    end
  end

  // ===========================================================================
  // Evaluation driver
  // ===========================================================================

  int unsigned rng_state;

  function automatic int unsigned next_random();
    rng_state = rng_state * 1103515245 + 12345;
    return rng_state >> 8;
  endfunction

  token_t pending_tokens [$];
  longint last_slot_at;

  // One cycle: an optional slot and, once the previous last slot has passed,
  // an optional token.
  task automatic drive_cycle(logic slot_valid, leaf_slot_t slot_value,
                             logic [LANES-1:0][LEAF_IDX_W-1:0] index, logic force_tokens);
    leaf_slot   <= slot_valid ? slot_value : '0;
    leaf_idx    <= index;
    token_valid <= 1'b0;
    if (pending_tokens.size() != 0 && cycle + 1 > last_slot_at
        && (force_tokens || next_random() % 2 == 0)) begin
      token       <= pending_tokens.pop_front();
      token_valid <= 1'b1;
    end
    // The counter still holds the previous cycle's number here
    if (slot_valid && slot_value.last_slot) begin
      last_slot_at = cycle + 1;
      last_slot_cycle.push_back(cycle + 1);
    end
    @(posedge clk_i);
  endtask

  task automatic run_evaluations();
    int         fd;
    int         kind;
    int         a;
    int         b;
    int         indices [TREES];
    leaf_slot_t slot_value;
    logic [LANES-1:0][LEAF_IDX_W-1:0] index;
    fd = $fopen("evals.txt", "r");
    if (fd == 0) $fatal(1, "cannot open evals.txt");
    forever begin
      if ($fscanf(fd, "%d %d %d", kind, a, b) != 3) $fatal(1, "evals.txt is malformed");
      if (kind == 3) break;
      if (kind == 1) begin
        automatic token_t item = '0;
        item.pkt_id = pkt_id_t'(a);
        item.commit = 1'(b);
        pending_tokens.push_back(item);
        continue;
      end
      if (kind == 2) begin
        while (pending_tokens.size() != 0) begin
          drive_cycle(1'b0, '0, '0, 1'b1);
        end
        repeat (4) drive_cycle(1'b0, '0, '0, 1'b0);
        inject_write(ce_site, 1'b0);
        inject_write(ue_site, 1'b1);
        continue;
      end
      for (int t = 0; t < TREES; t++) begin
        if ($fscanf(fd, "%d", indices[t]) != 1) $fatal(1, "evals.txt is short");
      end
      for (int s = 0; s < int'(SLOTS); s++) begin
        slot_value                 = '0;
        slot_value.valid           = 1'b1;
        slot_value.slot_idx        = ISSUE_SLOT_W'(s);
        slot_value.last_slot       = (s == int'(SLOTS) - 1);
        slot_value.model_slot      = 1'(a);
        slot_value.node_ue         = (b >= 0) && (b / int'(LANES) == s);
        for (int l = 0; l < int'(LANES); l++) begin
          index[l] = LEAF_IDX_W'(indices[s * int'(LANES) + l]);
        end
        while (next_random() % 8 == 0) begin
          drive_cycle(1'b0, '0, '0, 1'b0);
        end
        // Earlier tokens must be out by the last slot, the last one may share it
        while (slot_value.last_slot && pending_tokens.size() > 1) begin
          drive_cycle(1'b0, '0, '0, 1'b1);
        end
        drive_cycle(1'b1, slot_value, index, slot_value.last_slot);
      end
      repeat (next_random() % 3) drive_cycle(1'b0, '0, '0, 1'b0);
    end
    while (pending_tokens.size() != 0) begin
      drive_cycle(1'b0, '0, '0, 1'b1);
    end
    leaf_slot   <= '0;
    token_valid <= 1'b0;
    $fclose(fd);
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    done_o         = 1'b0;
    errors_o       = 0;
    cycle          = 0;
    scores_seen    = 0;
    tokens_seen    = 0;
    ue_events      = '{0, 0};
    ce_faults      = 0;
    ue_faults      = 0;
    free_run       = 1'b0;
    cancels        = 0;
    leaf_ce_count  = 0;
    leaf_ue_count  = 0;
    multi_cycles   = 0;
    rng_state      = SEED;
    last_slot_at   = -1;
    rst_n          = 1'b0;
    leaf_slot      = '0;
    leaf_idx       = '0;
    token          = '0;
    token_valid    = 1'b0;
    leaf_req       = '0;
    ecc_inject     = '0;
    scrub_cfg      = '0;
    load_files();
    first_ue_site = ue_site;
    load_expected();
    repeat (5) @(posedge clk_i);
    rst_n <= 1'b1;
    do @(posedge clk_i); while (!init_done);
    scrub_cfg <= '{enable: 1'b1, interval: 16'd8};

    // Model image, then a read-back sample
    for (int s = 0; s < 2; s++) begin
      for (int t = 0; t < TREES; t++) begin
        for (int p = 0; p < int'(PAIRS); p++) begin
          host_write(s, t, p);
        end
      end
    end
    leaf_req <= '0;
    for (int n = 0; n < 64; n++) begin
      host_read_check(n % 2, (n * 37) % TREES, (n * 11) % PAIRS);
    end

    run_evaluations();
    repeat (LATENCY + 20) @(posedge clk_i);

    if (expected_kind.size() != 0) begin
      $display("ERROR: " , "LANES=%0d %0d output items missing", LANES, expected_kind.size());
      errors_o++;
    end
    if (busy) begin
      $display("ERROR: " , "LANES=%0d busy after the last score", LANES);
      errors_o++;
    end
    if (ue_events[1] == 0 || ue_events[0] != 0) begin
      $display("ERROR: " , "LANES=%0d slot events %0d %0d", LANES, ue_events[0], ue_events[1]);
      errors_o++;
    end
    if (leaf_ce_count < ce_faults || leaf_ue_count < ue_faults) begin
      $display("ERROR: ", "LANES=%0d ECC counts %0d %0d below the faults", LANES, leaf_ce_count,
               leaf_ue_count);
      errors_o++;
    end
    if (ce_faults == 0 || ue_faults == 0) begin
      $display("ERROR: " , "LANES=%0d faults corrected %0d uncorrectable %0d", LANES, ce_faults, ue_faults);
      errors_o++;
    end
    host_read_check(ce_site[0], ce_site[1], ce_site[2]);

    // A host write that lands while a corrected word waits for its
    // write-back must survive it
    scrub_cfg <= '0;
    free_run = 1'b1;
    begin
      int          victim_tree;
      leaf_slot_t  slot_value;
      logic [LANES-1:0][LEAF_IDX_W-1:0] index;
      victim_tree = 1;
      inject_write('{0, victim_tree, 7}, 1'b0);
      image[0][victim_tree][14] = 32'h1234_5678;
      fork
        begin
          for (int s = 0; s < int'(SLOTS); s++) begin
            slot_value            = '0;
            slot_value.valid      = 1'b1;
            slot_value.slot_idx   = ISSUE_SLOT_W'(s);
            slot_value.last_slot  = (s == int'(SLOTS) - 1);
            index                 = '0;
            index[victim_tree]    = LEAF_IDX_W'(14);
            drive_cycle(1'b1, slot_value, index, 1'b0);
          end
          leaf_slot <= '0;
        end
        begin
          @(posedge clk_i);
          host_write(0, victim_tree, 7);
          leaf_req <= '0;
        end
      join
      repeat (LATENCY + 4) @(posedge clk_i);
      host_read_check(0, victim_tree, 7);
      if (cancels == 0) begin
        $display("ERROR: " , "LANES=%0d no write-back was cancelled", LANES);
        errors_o++;
      end
    end

    // Lanes 0 and 2 corrected and lane 1 uncorrectable in the same read: all
    // three counted in one cycle, and the entry is the uncorrectable one
    begin
      int         ce_before;
      int         ue_before;
      int         ue_faults_before;
      leaf_slot_t slot_value;
      logic [LANES-1:0][LEAF_IDX_W-1:0] index;
      ue_site = '{0, 1, 5};
      inject_write('{0, 0, 5}, 1'b0);
      inject_write('{0, 1, 5}, 1'b1);
      inject_write('{0, 2, 5}, 1'b0);
      ce_before        = leaf_ce_count;
      ue_before        = leaf_ue_count;
      ue_faults_before = ue_faults;
      multi_cycles     = 0;
      for (int s = 0; s < int'(SLOTS); s++) begin
        slot_value           = '0;
        slot_value.valid     = 1'b1;
        slot_value.slot_idx  = ISSUE_SLOT_W'(s);
        slot_value.last_slot = (s == int'(SLOTS) - 1);
        index                = '0;
        if (s == 0) begin
          index[0] = LEAF_IDX_W'(10);
          index[1] = LEAF_IDX_W'(11);
          index[2] = LEAF_IDX_W'(10);
        end
        drive_cycle(1'b1, slot_value, index, 1'b0);
      end
      leaf_slot <= '0;
      repeat (LATENCY + 4) @(posedge clk_i);
      if (leaf_ce_count - ce_before != 2 || leaf_ue_count - ue_before != 1 || multi_cycles != 1)
      begin
        $display("ERROR: ", "LANES=%0d one read counted %0d corrected, %0d uncorrectable", LANES,
                 leaf_ce_count - ce_before, leaf_ue_count - ue_before);
        errors_o++;
      end
      if (ue_faults - ue_faults_before != 1) begin
        $display("ERROR: ", "LANES=%0d %0d uncorrectable entries", LANES,
                 ue_faults - ue_faults_before);
        errors_o++;
      end
    end

    // One scrub read of slot 0 takes word 5 of every lane: lanes 0 and 2
    // corrected and lane 1 uncorrectable, counted in one cycle. Lane 0 is
    // written back at once and lane 2 by the next pass.
    begin
      int ce_before;
      int ue_faults_before;
      int waited;
      host_write(first_ue_site[0], first_ue_site[1], first_ue_site[2]);
      leaf_req <= '0;
      inject_write('{0, 0, 5}, 1'b0);
      inject_write('{0, 1, 5}, 1'b1);
      inject_write('{0, 2, 5}, 1'b0);
      ue_faults_before = ue_faults;
      multi_cycles     = 0;
      waited           = 0;
      scrub_cfg <= '{enable: 1'b1, interval: 16'd1};
      while (multi_cycles == 0 && waited < 2 * 2 * int'(SLOTS * PAIRS) + 64) begin
        @(posedge clk_i);
        waited++;
      end
      repeat (2 * 2 * SLOTS * PAIRS + 64) @(posedge clk_i);
      scrub_cfg <= '0;
      repeat (8) @(posedge clk_i);
      if (multi_cycles != 1) begin
        $display("ERROR: ", "LANES=%0d scrub read found the three words together %0d times",
                 LANES, multi_cycles);
        errors_o++;
      end
      if (ue_faults - ue_faults_before < 2) begin
        $display("ERROR: ", "LANES=%0d %0d scrub uncorrectable entries", LANES,
                 ue_faults - ue_faults_before);
        errors_o++;
      end
      host_write(0, 1, 5);
      leaf_req <= '0;
      ce_before = leaf_ce_count;
      for (int t = 0; t < 3; t++) host_read_check(0, t, 5);
      repeat (4) @(posedge clk_i);
      if (leaf_ce_count != ce_before) begin
        $display("ERROR: ", "LANES=%0d scrubbed words not written back", LANES);
        errors_o++;
      end
    end

    // A host read of a slot that evaluation holds raises the bubble request
    // until the first free cycle serves it
    begin
      leaf_slot_t slot_value;
      logic [LANES-1:0][LEAF_IDX_W-1:0] index;
      int         raised;
      raised = 0;
      index  = '0;
      fork
        begin
          for (int c = 0; c < 24; c++) begin
            slot_value           = '0;
            slot_value.valid     = 1'b1;
            slot_value.slot_idx  = ISSUE_SLOT_W'(c % int'(SLOTS));
            slot_value.last_slot = ((c % int'(SLOTS)) == int'(SLOTS) - 1);
            drive_cycle(1'b1, slot_value, index, 1'b0);
            if (c >= 4 && leaf_wait) raised++;
          end
          leaf_slot <= '0;
        end
        begin
          @(posedge clk_i);
          host_read_check(0, 3, 9);
        end
      join
      repeat (3) @(posedge clk_i);
      if (raised != 20 || leaf_wait) begin
        $display("ERROR: ", "LANES=%0d bubble request held %0d of 20 cycles, %0d after", LANES,
                 raised, leaf_wait);
        errors_o++;
      end
      repeat (LATENCY + 4) @(posedge clk_i);
    end

    $display("LANES=%0d: %0d scores, %0d tokens, latency %0d, %0d CE and %0d UE faults",
             LANES, scores_seen, tokens_seen, LATENCY, ce_faults, ue_faults);
    done_o = 1'b1;
  end

endmodule
