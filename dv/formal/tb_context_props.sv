// =============================================================================
// tb_context_props.sv : random packets for the context manager properties
// =============================================================================

module tb_context_props;

  import sgb_pkg::*;
  import sgb_context_pkg::*;

  localparam int unsigned INSTRUMENTS = 4;
  localparam int unsigned CYCLES = 150000;
  localparam int unsigned RESET_AT = 83117;
  localparam int unsigned SYMBOLS_USED = 10;
  localparam logic [7:0] OFF_SYMBOL_INDEX = 8'h00;
  localparam logic [7:0] OFF_SYMBOL_ENTRY = 8'h04;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  sym_req_t                  sym;
  logic                      sym_valid;
  logic                      sym_ready;
  ctx_rsp_t                  rsp;
  logic                      rsp_valid;
  logic                      rsp_ready;
  ctx_wb_t                   wb;
  logic                      wb_valid;
  ctx_token_t                token;
  logic                      token_valid;
  logic                      token_ready;
  gap_declare_t              gap_declare;
  logic                      host_op_done;
  logic                      busy;
  reg_req_t                  reg_req;
  reg_rsp_t                  reg_rsp;
  count_inc_t                count_inc;
  fault_t                    fault;
  ecc_counts_t               ecc_count;
  scrub_cfg_t                scrub_cfg;
  ecc_inject_t               ecc_inject;
  logic                      inject_done;
  logic                      init_done;
  logic         [ARRAYS-1:0] scrub_wrap;

  sgb_context_mgr #(
    .INSTRUMENTS(INSTRUMENTS)
  ) u_mgr (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .sym_i         (sym),
    .sym_valid_i   (sym_valid),
    .sym_ready_o   (sym_ready),
    .rsp_o         (rsp),
    .rsp_valid_o   (rsp_valid),
    .rsp_ready_i   (rsp_ready),
    .wb_i          (wb),
    .wb_valid_i    (wb_valid),
    .token_i       (token),
    .token_valid_i (token_valid),
    .token_ready_o (token_ready),
    .gap_declare_o (gap_declare),
    .host_op_done_o(host_op_done),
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

  // ===========================================================================
  // Activity
  // ===========================================================================

  int unsigned allocations = 0;
  int unsigned commits = 0;
  int unsigned aborts = 0;
  int unsigned drains = 0;
  int unsigned forwards = 0;
  int unsigned resolves_speculative = 0;
  int unsigned resolves_committed = 0;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      allocations <= allocations + 32'(u_mgr.alloc);
      commits <= commits + 32'(token_valid && token.commit);
      aborts <= aborts + 32'(token_valid && !token.commit);
      drains <= drains + 32'(u_mgr.drain_done);
      forwards <= forwards + 32'(u_mgr.u_lookup.rsp_load && u_mgr.u_lookup.forward);
      resolves_speculative <= resolves_speculative
                            + 32'(u_mgr.u_lookup.resolve_ok && !u_mgr.u_lookup.look_skip_q
                                  && u_mgr.u_lookup.resolved_source == SRC_SPEC);
      resolves_committed <= resolves_committed
                          + 32'(u_mgr.u_lookup.resolve_ok && !u_mgr.u_lookup.look_skip_q
                                && u_mgr.u_lookup.resolved_source == SRC_COM);
    end
  end

  // ===========================================================================
  // Extractor and feature unit
  // ===========================================================================

  typedef struct packed {
    logic       is_token;
    sym_req_t   req;
    ctx_token_t token;
  } item_t;

  typedef struct packed {
    int unsigned due;
    ctx_wb_t     wb;
  } owed_t;

  sym_req_t    sym_queue     [$];
  item_t       fu_queue      [$];
  owed_t       owed          [$];
  int unsigned now;
  int unsigned tokens_passed;
  int unsigned ready_percent;
  int unsigned pkt_count;
  logic        sym_sent;

  // One packet of one to six messages, after host operations now and then
  task automatic add_packet();
    item_t       item;
    int unsigned messages;

    while ($urandom_range(
      0, 7
    ) == 0) begin
      item               = '0;
      item.req.host      = 1'b1;
      item.req.host_op   = ($urandom_range(0, 1) == 0) ? HOST_OP_CLEAR : HOST_OP_READ;
      item.req.symbol    = SYMBOL_W'($urandom_range(0, SYMBOLS_USED - 1));
      item.req.token_seq = TOKEN_SEQ_W'(tokens_passed);
      sym_queue.push_back(item.req);
      fu_queue.push_back(item);
    end

    pkt_count++;
    messages = $urandom_range(0, 6);
    for (int unsigned m = 0; m < messages; m++) begin
      item               = '0;
      item.req.symbol    = SYMBOL_W'($urandom_range(0, SYMBOLS_USED - 1));
      item.req.token_seq = TOKEN_SEQ_W'(tokens_passed);
      item.req.pkt_id    = pkt_id_t'(pkt_count);
      item.req.partition = PART_W'($urandom_range(0, 15) == 0);
      item.req.snapshot  = $urandom_range(0, 7) == 0;
      sym_queue.push_back(item.req);
      fu_queue.push_back(item);
    end

    item              = '0;
    item.is_token     = 1'b1;
    item.token.pkt_id = pkt_id_t'(pkt_count);
    item.token.commit = $urandom_range(0, 3) != 0;
    item.token.lost   = !item.token.commit && ($urandom_range(0, 7) == 0);
    item.token.gapped = $urandom_range(0, 7) == 0;
    fu_queue.push_back(item);
    tokens_passed++;
  endtask

  task automatic register_write(logic [7:0] offset, logic [31:0] data);
    @(negedge clk);
    reg_req = '{
      valid: 1'b1,
      write: 1'b1,
      addr: REG_BASE_CONTEXT | REG_ADDR_W'(offset),
      wdata: data
    };
    do @(posedge clk); while (!reg_rsp.ready);
    @(negedge clk);
    reg_req = '0;
  endtask

  // Symbols 0 to 7 name the four slots in partition 0, symbols 8 and up stay
  // unknown
  task automatic start_up();
    rst_n       = 1'b0;
    sym_valid   = 1'b0;
    rsp_ready   = 1'b0;
    wb_valid    = 1'b0;
    token_valid = 1'b0;
    reg_req     = '0;
    sym_queue.delete();
    fu_queue.delete();
    owed.delete();
    tokens_passed = 0;
    sym_sent      = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    wait (init_done);
    for (int unsigned s = 0; s < 8; s++) begin
      register_write(OFF_SYMBOL_INDEX, 32'(s));
      register_write(OFF_SYMBOL_ENTRY, {1'b1, 17'd0, 4'd0, 10'(s % INSTRUMENTS)});
    end
  endtask

  initial begin
    sym        = '0;
    wb         = '0;
    token      = '0;
    scrub_cfg  = '{enable: 1'b1, interval: 16'd5};
    ecc_inject = '0;
    now        = 0;

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      if ((cycle == 0) || (cycle == RESET_AT)) begin
        start_up();
      end
      if (cycle % 1000 == 0) begin
        ready_percent = $urandom_range(30, 100);
      end
      while (fu_queue.size() < 12) begin
        add_packet();
      end

      @(negedge clk);
      now++;
      wb_valid    = 1'b0;
      token_valid = 1'b0;
      rsp_ready   = 1'b0;

      // Requests in order, numbered by the tokens passed before them
      if (sym_sent) begin
        sym_valid = 1'b0;
      end
      if (!sym_valid && (sym_queue.size() > 0) && ($urandom_range(0, 3) != 0)) begin
        sym       = sym_queue.pop_front();
        sym_valid = 1'b1;
      end

      // Write-backs in response order, a few cycles after each response
      if ((owed.size() > 0) && (owed[0].due <= now)) begin
        wb       = owed[0].wb;
        wb_valid = 1'b1;
        void'(owed.pop_front());
      end

      // Items in order: a message takes its response, a token waits for the
      // write-backs of its packet
      if (fu_queue[0].is_token) begin
        if ((owed.size() == 0) && !wb_valid && token_ready) begin
          token       = fu_queue[0].token;
          token_valid = 1'b1;
          void'(fu_queue.pop_front());
        end
      end else if (rsp_valid && ($urandom_range(1, 100) <= ready_percent)) begin
        rsp_ready = 1'b1;
        if (!rsp.skip && !(fu_queue[0].req.host && fu_queue[0].req.host_op == HOST_OP_READ)) begin
          owed_t entry;
          entry.due            = now + $urandom_range(1, 6);
          entry.wb             = '0;
          entry.wb.ctx_id      = rsp.ctx_id;
          entry.wb.instrument  = rsp.instrument;
          entry.wb.modified    = fu_queue[0].req.host || ($urandom_range(0, 3) != 0);
          entry.wb.ctx.epoch   = rsp.epoch_eff;
          entry.wb.ctx.word[0] = 32'($urandom);
          owed.push_back(entry);
        end
        void'(fu_queue.pop_front());
      end

      // The ready depends on state only, so it holds until the edge
      #1 sym_sent = sym_valid && sym_ready;
    end

    $display("allocations %0d, commits %0d, aborts %0d, drains %0d, forwards %0d", allocations,
             commits, aborts, drains, forwards);
    $display("resolved to a speculative entry %0d, to a committed entry %0d", resolves_speculative,
             resolves_committed);
    if ((allocations < 5000) || (aborts < 500) || (drains < 2000) || (forwards < 200)
        || (resolves_speculative < 1000) || (resolves_committed < 500)) begin
      $fatal(1, "too little activity");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
