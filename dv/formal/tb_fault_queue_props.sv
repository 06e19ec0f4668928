// =============================================================================
// tb_fault_queue_props.sv : random stimulus for the fault queue properties
// =============================================================================

module tb_fault_queue_props;

  import sgb_pkg::*;

  localparam int unsigned CYCLES = 200000;
  localparam int unsigned RESET_EVERY = 9973;

  localparam logic [7:0] OFF_FAULT_COUNT = 8'h00;
  localparam logic [7:0] OFF_FAULT_LO = 8'h04;
  localparam logic [7:0] OFF_FAULT_HI = 8'h08;
  localparam logic [7:0] OFF_FAULT_FLAGS = 8'h0C;
  localparam logic [7:0] OFF_SCRUB_INTERVAL = 8'h10;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  reg_req_t                        reg_req;
  reg_rsp_t                        reg_rsp;
  fault_t      [FAULT_SOURCES-1:0] fault;
  ecc_counts_t [FAULT_SOURCES-1:0] ecc_count;
  scrub_cfg_t                      scrub_cfg;
  ecc_inject_t                     ecc_inject;
  logic                            init_done;
  logic                            fault_pending;
  logic                            fault_overflow;

  sgb_error_mgr u_dut (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .reg_req_i        (reg_req),
    .reg_rsp_o        (reg_rsp),
    .fault_i          (fault),
    .ecc_count_i      (ecc_count),
    .init_done_units_i(1'b1),
    .scrub_wrap_i     ('0),
    .inject_done_i    (1'b0),
    .scrub_cfg_o      (scrub_cfg),
    .ecc_inject_o     (ecc_inject),
    .init_done_o      (init_done),
    .fault_pending_o  (fault_pending),
    .fault_overflow_o (fault_overflow)
  );

  assign ecc_count = '0;

  // ===========================================================================
  // Faults
  // ===========================================================================

  // Each phase picks its own fault and read rates, so the queue both fills
  // and drains
  int unsigned fault_percent;
  int unsigned read_percent;

  always_ff @(posedge clk) begin
    for (int unsigned s = 0; s < FAULT_SOURCES; s++) begin
      fault[s].valid  <= $urandom_range(0, 99) < fault_percent;
      fault[s].code   <= fault_code_e'($urandom_range(1, 10));
      fault[s].array  <= 8'($urandom);
      fault[s].index  <= 16'($urandom);
      fault[s].pkt_id <= $urandom;
    end
  end

  // ===========================================================================
  // Host reads
  // ===========================================================================

  // A request is held until its ready cycle and dropped in the cycle after
  function automatic logic [7:0] pick_offset();
    unique case ($urandom_range(
      0, 9
    ))
      0:       return OFF_FAULT_COUNT;
      1:       return OFF_FAULT_FLAGS;
      2:       return OFF_SCRUB_INTERVAL;
      3, 4, 5: return OFF_FAULT_LO;
      default: return OFF_FAULT_HI;
    endcase
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_req <= '0;
    end else if (reg_req.valid) begin
      if (reg_rsp.ready) begin
        reg_req <= '0;
      end
    end else if ($urandom_range(0, 99) < read_percent) begin
      reg_req.valid <= 1'b1;
      reg_req.write <= $urandom_range(0, 9) == 0;
      reg_req.addr  <= REG_BASE_ERROR | 16'(pick_offset());
      reg_req.wdata <= $urandom_range(0, 1) ? 32'd1 : 32'd64;
    end
  end

  // ===========================================================================
  // Activity
  // ===========================================================================

  // Watched entries that reached the host and cycles with drops, so that a run
  // that checked nothing shows up
  int unsigned watched_read = 0;
  int unsigned overflow_cycles = 0;

  always_ff @(posedge clk) begin
    if (rst_n && u_dut.u_fault_queue_props.watched_leaves) begin
      watched_read <= watched_read + 1;
    end
    if (rst_n && fault_overflow) begin
      overflow_cycles <= overflow_cycles + 1;
    end
  end

  // ===========================================================================
  // Phases and reset
  // ===========================================================================

  initial begin
    rst_n         = 1'b0;
    fault_percent = 0;
    read_percent  = 0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle % 1000 == 0) begin
        fault_percent = $urandom_range(0, 3) == 0 ? $urandom_range(20, 60) : $urandom_range(0, 2);
        read_percent  = $urandom_range(20, 100);
      end
      @(negedge clk);
      rst_n = (cycle % RESET_EVERY) != RESET_EVERY - 1;
    end

    $display("watched entries read %0d, cycles with drops %0d", watched_read, overflow_cycles);
    if (watched_read < 100 || overflow_cycles == 0) begin
      $fatal(1, "too little activity");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
