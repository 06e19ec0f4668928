// =============================================================================
// tb_axil_props.sv : random stimulus for the AXI4-Lite slave properties
// =============================================================================

module tb_axil_props;

  import sgb_pkg::*;

  localparam int unsigned CYCLES = 40000;
  localparam int unsigned RESET_EVERY = 9001;
  localparam int unsigned CLIENT_BOUND = 3;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ===========================================================================
  // Device
  // ===========================================================================

  logic           [ REG_ADDR_W-1:0] awaddr;
  logic                             awvalid;
  logic                             awready;
  logic           [ REG_DATA_W-1:0] wdata;
  logic           [            3:0] wstrb;
  logic                             wvalid;
  logic                             wready;
  logic           [            1:0] bresp;
  logic                             bvalid;
  logic                             bready;
  logic           [ REG_ADDR_W-1:0] araddr;
  logic                             arvalid;
  logic                             arready;
  logic           [ REG_DATA_W-1:0] rdata;
  logic           [            1:0] rresp;
  logic                             rvalid;
  logic                             rready;

  reg_req_t       [REG_CLIENTS-1:0] reg_req;
  reg_rsp_t       [REG_CLIENTS-1:0] reg_rsp;
  count_inc_t                       count_inc;
  logic                             init_done;
  logic                             pipeline_busy;
  logic                             enable;
  host_state_op_t                   host_op;
  logic                             host_op_valid;
  logic                             host_op_ready;
  logic                             host_op_done;
  logic                             irq;
  model_open_t                      model_open;

  sgb_regfile u_dut (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .active_i        (rst_n),
    .s_axil_awaddr_i (awaddr),
    .s_axil_awprot_i (3'd0),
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
    .s_axil_arprot_i (3'd0),
    .s_axil_arvalid_i(arvalid),
    .s_axil_arready_o(arready),
    .s_axil_rdata_o  (rdata),
    .s_axil_rresp_o  (rresp),
    .s_axil_rvalid_o (rvalid),
    .s_axil_rready_i (rready),
    .reg_req_o       (reg_req),
    .reg_rsp_i       (reg_rsp),
    .model_cmd_open_i(model_open),
    .count_inc_i     (count_inc),
    .init_done_i     (init_done),
    .pipeline_busy_i (pipeline_busy),
    .enable_o        (enable),
    .host_op_o       (host_op),
    .host_op_valid_o (host_op_valid),
    .host_op_ready_i (host_op_ready),
    .host_op_done_i  (host_op_done),
    .fault_pending_i (1'b0),
    .fault_overflow_i(1'b0),
    .gap_event_i     (1'b0),
    .retired_event_i (1'b0),
    .verify_done_i   (1'b0),
    .irq_o           (irq)
  );

  // ===========================================================================
  // Host
  // ===========================================================================

  // Window pages, one unmapped page and offsets of the global registers
  function automatic logic [REG_ADDR_W-1:0] pick_address();
    logic [7:0] page;
    logic [7:0] offset;
    unique case ($urandom_range(
      0, 11
    ))
      0:       page = 8'h00;
      1:       page = 8'h01;
      2:       page = 8'h02;
      3:       page = 8'h03;
      4:       page = 8'h04;
      5:       page = 8'h0A;
      6:       page = 8'h0C;
      7:       page = 8'h13;
      8:       page = 8'h21;
      9:       page = 8'h22;
      10:      page = 8'h05;
      default: page = 8'($urandom);
    endcase
    offset = $urandom_range(0, 7) == 0 ? 8'($urandom) : 8'(4 * $urandom_range(0, 9));
    return {page, offset};
  endfunction

  int unsigned request_percent;
  int unsigned ready_percent;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awvalid <= 1'b0;
      wvalid  <= 1'b0;
      arvalid <= 1'b0;
      awaddr  <= '0;
      wdata   <= '0;
      wstrb   <= '0;
      araddr  <= '0;
      bready  <= 1'b0;
      rready  <= 1'b0;
    end else begin
      if (awvalid && awready) begin
        awvalid <= 1'b0;
      end
      if (!awvalid || awready) begin
        if ($urandom_range(0, 99) < request_percent) begin
          awvalid <= 1'b1;
          awaddr  <= pick_address();
        end
      end
      if (wvalid && wready) begin
        wvalid <= 1'b0;
      end
      if (!wvalid || wready) begin
        if ($urandom_range(0, 99) < request_percent) begin
          wvalid <= 1'b1;
          wdata  <= $urandom_range(0, 1) ? 32'($urandom_range(0, 3)) : $urandom;
          wstrb  <= $urandom_range(0, 7) == 0 ? 4'($urandom) : 4'hF;
        end
      end
      if (arvalid && arready) begin
        arvalid <= 1'b0;
      end
      if (!arvalid || arready) begin
        if ($urandom_range(0, 99) < request_percent) begin
          arvalid <= 1'b1;
          araddr  <= pick_address();
        end
      end
      bready <= $urandom_range(0, 99) < ready_percent;
      rready <= $urandom_range(0, 99) < ready_percent;
    end
  end

  // ===========================================================================
  // Clients and block status
  // ===========================================================================

  // Each open request is answered after 0 to CLIENT_BOUND - 1 wait cycles
  int unsigned client_wait;
  int unsigned client_delay;
  int unsigned init_delay;
  int unsigned init_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_rsp       <= '0;
      client_wait   <= 0;
      client_delay  <= 0;
      init_count    <= 0;
      init_done     <= 1'b0;
      host_op_done  <= 1'b0;
      count_inc     <= '0;
      pipeline_busy <= 1'b0;
      host_op_ready <= 1'b0;
      model_open    <= 3'($urandom);
    end else begin
      reg_rsp <= '0;
      for (int unsigned c = 0; c < REG_CLIENTS; c++) begin
        if (reg_req[c].valid && !reg_rsp[c].ready) begin
          if (client_wait >= client_delay) begin
            reg_rsp[c].ready <= 1'b1;
            reg_rsp[c].error <= $urandom_range(0, 7) == 0;
            reg_rsp[c].rdata <= $urandom;
          end
        end
      end
      if (|reg_rsp) begin
        client_wait  <= 0;
        client_delay <= $urandom_range(0, CLIENT_BOUND - 2);
      end else if (reg_req != '0) begin
        client_wait <= client_wait + 1;
      end

      if (init_count < init_delay) begin
        init_count <= init_count + 1;
      end else begin
        init_done <= 1'b1;
      end

      host_op_ready <= $urandom_range(0, 1);
      if (init_done) begin
        model_open <= 3'($urandom);
      end
      host_op_done  <= host_op_valid && host_op_ready;
      count_inc     <= count_inc_t'({$urandom, $urandom});
      pipeline_busy <= $urandom_range(0, 1);
    end
  end

  // ===========================================================================
  // Activity
  // ===========================================================================

  // Responses and client accesses, so that a run that checked nothing shows up
  int unsigned responses = 0;
  int unsigned client_answers = 0;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      responses      <= responses + 32'(bvalid && bready) + 32'(rvalid && rready);
      client_answers <= client_answers + 32'(|reg_rsp);
    end
  end

  // ===========================================================================
  // Phases and reset
  // ===========================================================================

  initial begin
    rst_n           = 1'b0;
    request_percent = 50;
    ready_percent   = 50;
    init_delay      = 20;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle % 500 == 0) begin
        request_percent = $urandom_range(5, 100);
        ready_percent   = $urandom_range(10, 100);
      end
      @(negedge clk);
      rst_n = (cycle % RESET_EVERY) != RESET_EVERY - 1;
      if (!rst_n) begin
        init_delay = $urandom_range(0, 200);
      end
    end

    $display("responses %0d, client answers %0d", responses, client_answers);
    if (responses < 1000 || client_answers < 100) begin
      $fatal(1, "too little activity");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
