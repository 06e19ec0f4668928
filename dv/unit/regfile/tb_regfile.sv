// =============================================================================
// tb_regfile.sv : register file testbench with AXI4-Lite host
// =============================================================================

module tb_regfile;

  import sgb_pkg::*;

  timeunit 1ns;
  timeprecision 1ps;

  localparam logic [1:0] OKAY   = 2'd0;
  localparam logic [1:0] SLVERR = 2'd2;
  localparam logic [1:0] DECERR = 2'd3;

  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned INSTRUMENTS = 256;

  // Cycles from the handshake edge to the response of an access that is
  // answered at once, with a client that answers in one cycle
  localparam int unsigned AT_ONCE_CYCLES = 4;
  localparam int unsigned HELD_CYCLES = 40;

  // Orders of the write channels
  localparam int unsigned ORDER_TOGETHER = 0;
  localparam int unsigned ORDER_W_FIRST  = 1;
  localparam int unsigned ORDER_AW_FIRST = 2;

  // ===========================================================================
  // Clock, reset and device
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  logic [REG_ADDR_W-1:0]       awaddr = '0;
  logic                        awvalid = 1'b0;
  logic                        awready;
  logic [REG_DATA_W-1:0]       wdata = '0;
  logic [3:0]                  wstrb = '0;
  logic                        wvalid = 1'b0;
  logic                        wready;
  logic [1:0]                  bresp;
  logic                        bvalid;
  logic                        bready = 1'b0;
  logic [REG_ADDR_W-1:0]       araddr = '0;
  logic                        arvalid = 1'b0;
  logic                        arready;
  logic [REG_DATA_W-1:0]       rdata;
  logic [1:0]                  rresp;
  logic                        rvalid;
  logic                        rready = 1'b0;

  reg_req_t [REG_CLIENTS-1:0]  reg_req;
  reg_rsp_t [REG_CLIENTS-1:0]  reg_rsp;
  count_inc_t                  count_inc = '0;
  logic                        init_done = 1'b0;
  logic                        pipeline_busy = 1'b0;
  logic                        enable;
  host_state_op_t              host_op;
  logic                        host_op_valid;
  logic                        host_op_ready = 1'b0;
  logic                        host_op_done = 1'b0;
  logic                        fault_pending = 1'b0;
  logic                        fault_overflow = 1'b0;
  logic                        gap_event = 1'b0;
  logic                        retired_event = 1'b0;
  logic                        verify_done = 1'b0;
  logic                        irq;
  model_open_t                 model_open = '1;

  sgb_regfile #(
    .INSTRUMENTS(INSTRUMENTS)
  ) u_dut (
    .clk_i             (clk),
    .rst_ni            (rst_n),
    .active_i          (rst_n),
    .s_axil_awaddr_i   (awaddr),
    .s_axil_awprot_i   (3'd0),
    .s_axil_awvalid_i  (awvalid),
    .s_axil_awready_o  (awready),
    .s_axil_wdata_i    (wdata),
    .s_axil_wstrb_i    (wstrb),
    .s_axil_wvalid_i   (wvalid),
    .s_axil_wready_o   (wready),
    .s_axil_bresp_o    (bresp),
    .s_axil_bvalid_o   (bvalid),
    .s_axil_bready_i   (bready),
    .s_axil_araddr_i   (araddr),
    .s_axil_arprot_i   (3'd0),
    .s_axil_arvalid_i  (arvalid),
    .s_axil_arready_o  (arready),
    .s_axil_rdata_o    (rdata),
    .s_axil_rresp_o    (rresp),
    .s_axil_rvalid_o   (rvalid),
    .s_axil_rready_i   (rready),
    .reg_req_o         (reg_req),
    .reg_rsp_i         (reg_rsp),
    .model_cmd_open_i  (model_open),
    .count_inc_i       (count_inc),
    .init_done_i       (init_done),
    .pipeline_busy_i   (pipeline_busy),
    .enable_o          (enable),
    .host_op_o         (host_op),
    .host_op_valid_o   (host_op_valid),
    .host_op_ready_i   (host_op_ready),
    .host_op_done_i    (host_op_done),
    .fault_pending_i   (fault_pending),
    .fault_overflow_i  (fault_overflow),
    .gap_event_i       (gap_event),
    .retired_event_i   (retired_event),
    .verify_done_i     (verify_done),
    .irq_o             (irq)
  );

  `include "tb_check.svh"

  // ===========================================================================
  // Register clients
  // ===========================================================================

  // Each client holds a sparse word store. Offset 0xFC of a window answers
  // with an error, as do the refusals of the context, model and decision
  // windows, and client_delay sets how long a client takes.
  localparam int unsigned NO_CLIENT = REG_CLIENTS;  // answered by the register file itself

  logic [REG_DATA_W-1:0] client_mem [int unsigned];
  int unsigned           client_requests [REG_CLIENTS];
  int unsigned           client_delay = 2;
  logic [REG_ADDR_W-1:0] last_client_addr [REG_CLIENTS];

  function automatic bit client_refuses(reg_req_t request);
    logic [7:0] code;
    bit         beyond;
    code   = request.wdata[7:0];
    beyond = request.wdata[9:0] >= INSTRUMENTS;
    if (request.addr[7:0] == 8'hFC) return 1'b1;
    if (!request.write) return 1'b0;
    unique case (request.addr)
      16'h0C04: return request.wdata[31] && beyond;
      16'h2108: return beyond;
      16'h200C:
      return !((code == 8'd1 && model_open.write) || (code == 8'd2 && model_open.read)
          || (code == 8'd3 && model_open.verify) || code == 8'd4 || code == 8'd5);
      default: return 1'b0;
    endcase
  endfunction

  for (genvar c = 0; c < REG_CLIENTS; c++) begin : g_client
    int unsigned wait_count;
    logic        answered;

    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        reg_rsp[c] <= '0;
        wait_count <= 0;
        answered   <= 1'b0;
      end else begin
        reg_rsp[c] <= '0;
        if (reg_req[c].valid && !answered && !reg_rsp[c].ready) begin
          if (wait_count >= client_delay) begin
            wait_count             <= 0;
            answered               <= 1'b1;
            client_requests[c]     += 1;
            last_client_addr[c]    <= reg_req[c].addr;
            reg_rsp[c].ready       <= 1'b1;
            reg_rsp[c].error       <= client_refuses(reg_req[c]);
            if (reg_req[c].write) begin
              if (!client_refuses(reg_req[c])) client_mem[32'(reg_req[c].addr)] = reg_req[c].wdata;
            end else if (client_mem.exists(32'(reg_req[c].addr))) begin
              reg_rsp[c].rdata <= client_mem[32'(reg_req[c].addr)];
            end else begin
              reg_rsp[c].rdata <= {16'hC0DE, reg_req[c].addr};
            end
          end else begin
            wait_count <= wait_count + 1;
          end
        end
        if (!reg_req[c].valid) begin
          answered <= 1'b0;
        end
      end
    end
  end

  function automatic int unsigned total_requests();
    int unsigned sum = 0;
    for (int unsigned c = 0; c < REG_CLIENTS; c++) begin
      sum += client_requests[c];
    end
    return sum;
  endfunction

  // ===========================================================================
  // AXI4-Lite host
  // ===========================================================================

  // Every task starts and ends at a falling edge. Inputs change there, and a
  // ready seen there completes the handshake at the next rising edge.
  task automatic send_aw(input logic [REG_ADDR_W-1:0] addr);
    awaddr  = addr;
    awvalid = 1'b1;
    while (!awready) @(negedge clk);
    @(negedge clk);
    awvalid = 1'b0;
  endtask

  task automatic send_w(input logic [REG_DATA_W-1:0] data, input logic [3:0] strb);
    wdata  = data;
    wstrb  = strb;
    wvalid = 1'b1;
    while (!wready) @(negedge clk);
    @(negedge clk);
    wvalid = 1'b0;
  endtask

  task automatic send_ar(input logic [REG_ADDR_W-1:0] addr);
    araddr  = addr;
    arvalid = 1'b1;
    while (!arready) @(negedge clk);
    @(negedge clk);
    arvalid = 1'b0;
  endtask

  task automatic axi_write(input logic [REG_ADDR_W-1:0] addr, input logic [REG_DATA_W-1:0] data,
                           input logic [3:0] strb, input int unsigned order,
                           output logic [1:0] resp);
    fork
      begin
        if (order == ORDER_W_FIRST) repeat (4) @(negedge clk);
        send_aw(addr);
      end
      begin
        if (order == ORDER_AW_FIRST) repeat (4) @(negedge clk);
        send_w(data, strb);
      end
    join
    bready = 1'b1;
    while (!bvalid) @(negedge clk);
    resp = bresp;
    @(negedge clk);
    bready = 1'b0;
  endtask

  task automatic axi_read(input logic [REG_ADDR_W-1:0] addr, output logic [REG_DATA_W-1:0] data,
                          output logic [1:0] resp);
    send_ar(addr);
    rready  = 1'b1;
    while (!rvalid) @(negedge clk);
    data = rdata;
    resp = rresp;
    @(negedge clk);
    rready = 1'b0;
  endtask

  task automatic write_expect(input logic [REG_ADDR_W-1:0] addr, input logic [REG_DATA_W-1:0] data,
                              input logic [1:0] expected, input string what);
    logic [1:0] resp;
    axi_write(addr, data, 4'hF, ORDER_TOGETHER, resp);
    check(resp == expected, $sformatf("%s: write 0x%04h resp %0d, expected %0d", what, addr,
                                      resp, expected));
  endtask

  task automatic read_expect(input logic [REG_ADDR_W-1:0] addr, input logic [REG_DATA_W-1:0] data,
                             input logic [1:0] expected, input string what);
    logic [REG_DATA_W-1:0] value;
    logic [1:0]            resp;
    axi_read(addr, value, resp);
    check(resp == expected, $sformatf("%s: read 0x%04h resp %0d, expected %0d", what, addr, resp,
                                      expected));
    check(value == data, $sformatf("%s: read 0x%04h data 0x%08h, expected 0x%08h", what, addr,
                                   value, data));
  endtask

  // ===========================================================================
  // Event sources
  // ===========================================================================

  task automatic pulse_counter(input int unsigned id, input int unsigned times);
    for (int unsigned i = 0; i < times; i++) begin
      count_inc[id] = 1'b1;
      @(negedge clk);
      count_inc[id] = 1'b0;
    end
  endtask

  // The host operation is taken after a few cycles and completes later
  int unsigned host_ops_seen = 0;
  host_state_op_t last_host_op;
  int unsigned host_take_delay = 3;
  int unsigned host_done_delay = 20;

  initial begin
    forever begin
      @(negedge clk);
      if (rst_n && host_op_valid) begin
        repeat (host_take_delay) @(negedge clk);
        last_host_op  = host_op;
        host_op_ready = 1'b1;
        @(negedge clk);
        host_op_ready = 1'b0;
        host_ops_seen++;
        repeat (host_done_delay) @(negedge clk);
        host_op_done = 1'b1;
        @(negedge clk);
        host_op_done = 1'b0;
      end
    end
  end

  // ===========================================================================
  // Tests
  // ===========================================================================

  task automatic test_identity();
    read_expect(16'h0000, 32'h5347_4244, OKAY, "ID");
    read_expect(16'h0004, 32'h0001_0000, OKAY, "VERSION");
    read_expect(16'h0008, 32'h0, OKAY, "CTRL after reset");
    read_expect(16'h0014, 32'h0, OKAY, "IRQ_ENABLE after reset");
    read_expect(16'h0020, 32'h0, OKAY, "COMMAND_STATUS after reset");
    read_expect(16'h0018, 32'h0, OKAY, "COMMAND reads zero");
    read_expect(16'h00F0, 32'h0, OKAY, "unused global offset");
  endtask

  // Array registers wait for initialization, other registers answer at once
  task automatic test_init_hold();
    logic [1:0]            wresp;
    logic [1:0]            rresp_held;
    logic [REG_DATA_W-1:0] value;
    bit                    write_done = 1'b0;
    bit                    read_done = 1'b0;
    read_expect(16'h000C, 32'h2, OKAY, "STATUS before init");
    write_expect(16'h0405, 32'h1, SLVERR, "refused table write answers before init");
    write_expect(16'h2210, 32'h1, OKAY, "error window write before init");

    // Plain registers beside the array registers
    write_expect(16'h0C00, 32'h0000_2ABC, OKAY, "SYMBOL_INDEX write before init");
    read_expect(16'h0C00, 32'h0000_2ABC, OKAY, "SYMBOL_INDEX read before init");
    write_expect(16'h2014, 32'h1234_5678, OKAY, "MODEL_CRC write before init");
    read_expect(16'h2000, {16'hC0DE, 16'h2000}, OKAY, "MODEL_ADDR read before init");
    read_expect(16'h200C, {16'hC0DE, 16'h200C}, OKAY, "MODEL_CMD read before init");
    read_expect(16'h2100, {16'hC0DE, 16'h2100}, OKAY, "THR_UPPER read before init");

    // Array registers
    fork
      begin
        axi_write(16'h0C04, 32'h600D_0001, 4'hF, ORDER_TOGETHER, wresp);
        write_done = 1'b1;
      end
      begin
        repeat (30) @(negedge clk);
        check(!write_done, "SYMBOL_ENTRY write held before init");
        read_expect(16'h0304, {16'hC0DE, 16'h0304}, OKAY, "sequence read before init");
        read_expect(16'h2208, {16'hC0DE, 16'h2208}, OKAY, "error window read before init");
        read_expect(16'h0000, 32'h5347_4244, OKAY, "ID before init");
        read_expect(16'h2014, 32'h1234_5678, OKAY, "MODEL_CRC read before init");
        check(!write_done, "SYMBOL_ENTRY write still held");
        fork
          begin
            axi_read(16'h2108, value, rresp_held);
            read_done = 1'b1;
          end
          begin
            repeat (20) @(negedge clk);
            check(!read_done, "THR_INSTR read held before init");
            init_done = 1'b1;
          end
        join
      end
    join
    check(wresp == OKAY, "held write completes");
    check(rresp_held == OKAY && value == {16'hC0DE, 16'h2108}, "held read completes");
    read_expect(16'h0C04, 32'h600D_0001, OKAY, "held write landed");
  endtask

  // ===========================================================================
  // Accesses before initialization
  // ===========================================================================

  // A reset that leaves the arrays uninitialized, also used to abandon an
  // access that the register file holds
  task automatic restart_uninitialized();
    awvalid = 1'b0;
    wvalid  = 1'b0;
    arvalid = 1'b0;
    bready  = 1'b0;
    rready  = 1'b0;
    rst_n   = 1'b0;
    init_done = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
  endtask

  // One access with AW and W together. The latency counts the cycles from
  // the edge that completes the request to the edge that presents the
  // response, and -1 means no response within HELD_CYCLES.
  task automatic timed_access(input logic write, input logic [REG_ADDR_W-1:0] addr,
                              input logic [REG_DATA_W-1:0] data, output int latency,
                              output logic [1:0] resp, output logic [REG_DATA_W-1:0] value);
    bit taken_aw;
    bit taken_w;
    bit responded;
    latency = -1;
    resp    = OKAY;
    value   = '0;
    if (write) begin
      awaddr  = addr;
      awvalid = 1'b1;
      wdata   = data;
      wstrb   = 4'hF;
      wvalid  = 1'b1;
      bready  = 1'b1;
      taken_aw = 1'b0;
      taken_w  = 1'b0;
      while (!(taken_aw && taken_w)) begin
        if (awvalid && awready) taken_aw = 1'b1;
        if (wvalid && wready) taken_w = 1'b1;
        @(negedge clk);
        if (taken_aw) awvalid = 1'b0;
        if (taken_w) wvalid = 1'b0;
      end
    end else begin
      araddr  = addr;
      arvalid = 1'b1;
      rready  = 1'b1;
      while (!arready) @(negedge clk);
      @(negedge clk);
      arvalid = 1'b0;
    end
    responded = 1'b0;
    for (int k = 0; k <= HELD_CYCLES && !responded; k++) begin
      if (write ? bvalid : rvalid) begin
        responded = 1'b1;
        latency   = k;
        resp      = write ? bresp : rresp;
        value     = rdata;
      end
      @(negedge clk);
    end
    bready = 1'b0;
    rready = 1'b0;
  endtask

  task automatic expect_at_once(input logic write, input logic [REG_ADDR_W-1:0] addr,
                                input logic [REG_DATA_W-1:0] data, input logic [1:0] expected,
                                input int unsigned client, input string what);
    int                    latency;
    int unsigned           requests_before;
    logic [1:0]            resp;
    logic [REG_DATA_W-1:0] value;
    requests_before = total_requests();
    timed_access(write, addr, data, latency, resp, value);
    check(latency >= 0 && latency <= AT_ONCE_CYCLES,
          $sformatf("%s: answered in %0d cycles before init", what, latency));
    check(resp == expected, $sformatf("%s: resp %0d, expected %0d", what, resp, expected));
    check(write || client != NO_CLIENT || value == '0,
          $sformatf("%s: read 0x%08h", what, value));
    check(!init_done, $sformatf("%s: still before init", what));
    if (client == NO_CLIENT) begin
      check(total_requests() == requests_before, $sformatf("%s: reaches no client", what));
    end else begin
      check(total_requests() == requests_before + 1 && last_client_addr[client] == addr,
            $sformatf("%s: reaches its client", what));
    end
    if (latency < 0) restart_uninitialized();
  endtask

  task automatic expect_held(input logic write, input logic [REG_ADDR_W-1:0] addr,
                             input logic [REG_DATA_W-1:0] data, input string what);
    int                    latency;
    int unsigned           requests_before;
    logic [1:0]            resp;
    logic [REG_DATA_W-1:0] value;
    requests_before = total_requests();
    timed_access(write, addr, data, latency, resp, value);
    check(latency < 0, $sformatf("%s: answered before init", what));
    check(total_requests() == requests_before, $sformatf("%s: held from its client", what));
    restart_uninitialized();
  endtask

  // Unused window addresses and refusals need no array, so they are answered
  // at once while initialization runs
  task automatic test_at_once_before_init();
    restart_uninitialized();
    client_delay = 0;
    model_open   = '1;

    // Unused addresses of the filter and type windows
    expect_at_once(1'b1, 16'h0280, 32'h1, SLVERR, NO_CLIENT, "write 0x0280");
    expect_at_once(1'b0, 16'h0280, 32'h0, OKAY, NO_CLIENT, "read 0x0280");
    expect_at_once(1'b1, 16'h02FC, 32'h1, SLVERR, NO_CLIENT, "write 0x02FC");
    expect_at_once(1'b0, 16'h02C4, 32'h0, OKAY, NO_CLIENT, "read 0x02C4");
    expect_at_once(1'b1, 16'h0440, 32'h1, SLVERR, NO_CLIENT, "write 0x0440");
    expect_at_once(1'b0, 16'h04FC, 32'h0, OKAY, NO_CLIENT, "read 0x04FC");
    expect_held(1'b1, 16'h027C, 32'h1, "write of FILTER_PORT[15]");
    expect_held(1'b0, 16'h043C, 32'h0, "read of TYPE[15]");

    // Refusals decided from the written value
    expect_at_once(1'b1, 16'h0C04, 32'h8000_0000 | INSTRUMENTS, SLVERR, REG_CLIENT_CONTEXT,
                   "SYMBOL_ENTRY with a slot out of range");
    expect_at_once(1'b1, 16'h0C04, 32'h8000_03FF, SLVERR, REG_CLIENT_CONTEXT,
                   "SYMBOL_ENTRY with slot 1023");
    expect_held(1'b1, 16'h0C04, 32'h8000_0000 | (INSTRUMENTS - 1), "SYMBOL_ENTRY in range");
    expect_held(1'b1, 16'h0C04, 32'h0000_03FF, "invalid SYMBOL_ENTRY with a large slot");
    expect_at_once(1'b1, 16'h2108, 32'(INSTRUMENTS), SLVERR, REG_CLIENT_DECISION,
                   "THR_INSTR out of range");
    expect_at_once(1'b1, 16'h2108, 32'h8000_0000 | 32'(INSTRUMENTS + 44), SLVERR,
                   REG_CLIENT_DECISION, "THR_INSTR read select out of range");
    expect_held(1'b1, 16'h2108, 32'(INSTRUMENTS - 1), "THR_INSTR in range");
    expect_held(1'b1, 16'h2108, 32'h8000_0005, "THR_INSTR read select in range");

    // Model commands: unknown codes, ACTIVATE and REVERT, and the refusals
    // that the model store reports
    expect_at_once(1'b1, 16'h200C, 32'h0, SLVERR, REG_CLIENT_MODEL, "MODEL_CMD code 0");
    expect_at_once(1'b1, 16'h200C, 32'h6, SLVERR, REG_CLIENT_MODEL, "MODEL_CMD code 6");
    expect_at_once(1'b1, 16'h200C, 32'h0000_01FF, SLVERR, REG_CLIENT_MODEL, "MODEL_CMD code 255");
    expect_at_once(1'b1, 16'h200C, 32'h4, OKAY, REG_CLIENT_MODEL, "ACTIVATE");
    expect_at_once(1'b1, 16'h200C, 32'h5, OKAY, REG_CLIENT_MODEL, "REVERT");
    expect_held(1'b1, 16'h200C, 32'h1, "WRITE that the model store would perform");
    expect_held(1'b1, 16'h200C, 32'h2, "READ that the model store would perform");
    expect_held(1'b1, 16'h200C, 32'h3, "VERIFY that the model store would perform");
    model_open = '0;
    expect_at_once(1'b1, 16'h200C, 32'h1, SLVERR, REG_CLIENT_MODEL, "refused WRITE");
    expect_at_once(1'b1, 16'h200C, 32'h2, SLVERR, REG_CLIENT_MODEL, "refused READ");
    expect_at_once(1'b1, 16'h200C, 32'h3, SLVERR, REG_CLIENT_MODEL, "refused VERIFY");
    model_open = '1;
    expect_at_once(1'b0, 16'h200C, 32'h0, OKAY, REG_CLIENT_MODEL, "MODEL_CMD read");

    // The same registers answer at once after initialization too
    init_done = 1'b1;
    @(negedge clk);
    begin
      int                    latency;
      logic [1:0]            resp;
      logic [REG_DATA_W-1:0] value;
      timed_access(1'b1, 16'h02FC, 32'h1, latency, resp, value);
      check(latency >= 0 && latency <= AT_ONCE_CYCLES && resp == SLVERR,
            "unused filter address after init");
      timed_access(1'b0, 16'h0440, 32'h0, latency, resp, value);
      check(latency >= 0 && latency <= AT_ONCE_CYCLES && resp == OKAY && value == '0,
            "unused type address after init");
      timed_access(1'b1, 16'h0C04, 32'h8000_0000 | INSTRUMENTS, latency, resp, value);
      check(latency >= 0 && latency <= AT_ONCE_CYCLES && resp == SLVERR,
            "refused SYMBOL_ENTRY after init");
    end
    client_delay = 2;
  endtask

  // HOST_CLEAR and HOST_READ written before initialization wait without a
  // response, then set BUSY and answer
  task automatic test_command_before_init();
    logic [1:0] codes [2] = '{2'd2, 2'd3};
    foreach (codes[i]) begin
      logic [1:0]  wresp;
      bit          write_done;
      int unsigned seen;
      int unsigned released_at;
      int unsigned answered_at;
      restart_uninitialized();
      seen = host_ops_seen;
      write_expect(16'h001C, 32'h0000_0500 + i, OKAY, "COMMAND_ARG before init");
      write_done = 1'b0;
      fork
        begin
          axi_write(16'h0018, 32'(codes[i]), 4'hF, ORDER_TOGETHER, wresp);
          answered_at = cycle;
          write_done = 1'b1;
        end
        begin
          repeat (HELD_CYCLES) @(negedge clk);
          check(!write_done, "state command held before init");
          check(!host_op_valid && host_ops_seen == seen, "no host operation before init");
          read_expect(16'h0020, 32'h0, OKAY, "BUSY still 0 while the command is held");
          read_expect(16'h000C, 32'h2, OKAY, "STATUS while the command is held");
          check(!write_done, "state command still held");
          init_done   = 1'b1;
          released_at = cycle;
        end
      join
      check(wresp == OKAY, "held state command answered with OKAY");
      check(answered_at > released_at && answered_at <= released_at + AT_ONCE_CYCLES + 4,
            $sformatf("held state command answered %0d cycles after init",
                      answered_at - released_at));
      read_expect(16'h0020, 32'h1, OKAY, "BUSY after the held command");
      while (host_ops_seen == seen) @(negedge clk);
      check(last_host_op.op == ((codes[i] == 2'd2) ? HOST_OP_CLEAR : HOST_OP_READ),
            "held command performs its operation");
      check(last_host_op.symbol == 32'h0000_0500 + i, "held command carries its argument");
      repeat (host_done_delay + 4) @(negedge clk);
      read_expect(16'h0020, 32'h0, OKAY, "BUSY falls after the held command");
    end

    // Leave the counters as the later tests expect them
    restart_uninitialized();
    init_done = 1'b1;
    @(negedge clk);
  endtask

  task automatic test_write_orders();
    logic [1:0] resp;
    axi_write(16'h001C, 32'h1111_0001, 4'hF, ORDER_TOGETHER, resp);
    check(resp == OKAY, "ARG write, AW and W together");
    read_expect(16'h001C, 32'h1111_0001, OKAY, "ARG after AW and W together");
    axi_write(16'h001C, 32'h2222_0002, 4'hF, ORDER_W_FIRST, resp);
    check(resp == OKAY, "ARG write, W before AW");
    read_expect(16'h001C, 32'h2222_0002, OKAY, "ARG after W before AW");
    axi_write(16'h001C, 32'h3333_0003, 4'hF, ORDER_AW_FIRST, resp);
    check(resp == OKAY, "ARG write, AW before W");
    read_expect(16'h001C, 32'h3333_0003, OKAY, "ARG after AW before W");
    axi_write(16'h0C04, 32'hABCD_0001, 4'hF, ORDER_W_FIRST, resp);
    check(resp == OKAY, "client write, W before AW");
    read_expect(16'h0C04, 32'hABCD_0001, OKAY, "client readback after W before AW");
  endtask

  task automatic test_errors();
    logic [1:0]            resp;
    int unsigned           requests_before;
    logic [REG_ADDR_W-1:0] holes [9] = '{16'h0500, 16'h07FC, 16'h0D00, 16'h0FFC, 16'h1900,
                                         16'h1FFC, 16'h2300, 16'h8000, 16'hFFFC};

    // Strobes
    for (int unsigned strb = 0; strb < 15; strb++) begin
      axi_write(16'h001C, 32'hDEAD_0000 | strb, 4'(strb), ORDER_TOGETHER, resp);
      check(resp == SLVERR, $sformatf("wstrb 0x%0h gives SLVERR", strb));
    end
    read_expect(16'h001C, 32'h3333_0003, OKAY, "ARG unchanged by partial strobes");
    requests_before = total_requests();
    axi_write(16'h2100, 32'h1, 4'h3, ORDER_TOGETHER, resp);
    check(resp == SLVERR, "client write with partial strobes");
    check(total_requests() == requests_before, "partial strobe write reaches no client");

    // Alignment
    for (int unsigned low = 1; low < 4; low++) begin
      write_expect(16'h001C | 16'(low), 32'h5, SLVERR, "unaligned global write");
      read_expect(16'h0000 | 16'(low), 32'h0, SLVERR, "unaligned global read");
      write_expect(16'h2000 | 16'(low), 32'h5, SLVERR, "unaligned client write");
      read_expect(16'h2000 | 16'(low), 32'h0, SLVERR, "unaligned client read");
    end
    check(total_requests() == requests_before, "unaligned accesses reach no client");
    read_expect(16'h001C, 32'h3333_0003, OKAY, "ARG unchanged by unaligned write");

    // Holes in the map
    foreach (holes[i]) begin
      write_expect(holes[i], 32'h1, DECERR, "write outside every window");
      read_expect(holes[i], 32'h0, DECERR, "read outside every window");
      write_expect(holes[i] | 16'h1, 32'h1, DECERR, "unaligned write outside every window");
    end
    check(total_requests() == requests_before, "DECERR accesses reach no client");

    // Read-only and unknown registers
    write_expect(16'h0000, 32'h1, SLVERR, "write to ID");
    write_expect(16'h0004, 32'h1, SLVERR, "write to VERSION");
    write_expect(16'h000C, 32'h1, SLVERR, "write to STATUS");
    write_expect(16'h0020, 32'h1, SLVERR, "write to COMMAND_STATUS");
    write_expect(16'h0040, 32'h1, SLVERR, "write to unused global offset");
    write_expect(16'h0018, 32'h7, SLVERR, "unknown command");
    write_expect(16'h0100, 32'h1, SLVERR, "write to a counter");
    write_expect(16'h01FC, 32'h1, SLVERR, "write past the counters");
    read_expect(16'h0000, 32'h5347_4244, OKAY, "ID unchanged");

    // Client errors
    write_expect(16'h22FC, 32'h1, SLVERR, "client write error");
    read_expect(16'h03FC, {16'hC0DE, 16'h03FC}, SLVERR, "client read error");
  endtask

  task automatic test_clients();
    logic [REG_ADDR_W-1:0] addrs [8] = '{16'h0200, 16'h0304, 16'h0408, 16'h0BF8, 16'h0C40,
                                         16'h17F4, 16'h2010, 16'h2204};
    int unsigned           owners [8] = '{REG_CLIENT_PARSER, REG_CLIENT_FRAMER,
                                          REG_CLIENT_EXTRACTOR, REG_CLIENT_EXTRACTOR,
                                          REG_CLIENT_CONTEXT, REG_CLIENT_FEATURE,
                                          REG_CLIENT_MODEL, REG_CLIENT_ERROR};
    logic [REG_ADDR_W-1:0] read_addrs [3] = '{16'h18FC - 16'h4, 16'h2108, 16'h0300};
    int unsigned           read_owners [3] = '{REG_CLIENT_FEATURE, REG_CLIENT_DECISION,
                                               REG_CLIENT_FRAMER};
    for (int unsigned i = 0; i < 8; i++) begin
      int unsigned requests_before;
      requests_before = client_requests[owners[i]];
      client_delay = i % 4;
      write_expect(addrs[i], 32'h1000_0000 + i, OKAY, "client write");
      check(client_requests[owners[i]] == requests_before + 1, $sformatf("write 0x%04h reaches client %0d",
                                                                 addrs[i], owners[i]));
      check(last_client_addr[owners[i]] == addrs[i], "client sees the full byte address");
      read_expect(addrs[i], 32'h1000_0000 + i, OKAY, "client readback");
    end
    for (int unsigned i = 0; i < 3; i++) begin
      int unsigned requests_before;
      requests_before = client_requests[read_owners[i]];
      read_expect(read_addrs[i], {16'hC0DE, read_addrs[i]}, OKAY, "client read");
      check(client_requests[read_owners[i]] == requests_before + 1, "read reaches its client");
    end
    client_delay = 2;
  endtask

  task automatic test_tables();
    logic [REG_ADDR_W-1:0] tables [4] = '{16'h0400, 16'h0800, 16'h1000, 16'h1800};
    int unsigned           requests_before;
    // Enabled
    write_expect(16'h0008, 32'h1, OKAY, "enable");
    read_expect(16'h0008, 32'h1, OKAY, "CTRL enabled");
    check(enable, "enable_o follows CTRL");
    read_expect(16'h000C, 32'h5, OKAY, "STATUS enabled and running");
    requests_before = total_requests();
    foreach (tables[i]) begin
      write_expect(tables[i], 32'h55, SLVERR, "table write while enabled");
    end
    check(total_requests() == requests_before, "refused table writes reach no client");
    read_expect(16'h0400, {16'hC0DE, 16'h0400}, OKAY, "table read while enabled");
    write_expect(16'h0200, 32'h77, OKAY, "filter write while enabled");

    // Disabled but the pipeline still busy
    write_expect(16'h0008, 32'h0, OKAY, "disable");
    pipeline_busy = 1'b1;
    read_expect(16'h000C, 32'h1, OKAY, "STATUS busy");
    requests_before = total_requests();
    foreach (tables[i]) begin
      write_expect(tables[i] + 16'h4, 32'h66, SLVERR, "table write while busy");
    end
    check(total_requests() == requests_before, "busy table writes reach no client");

    // Idle
    pipeline_busy = 1'b0;
    read_expect(16'h000C, 32'h3, OKAY, "STATUS idle");
    foreach (tables[i]) begin
      write_expect(tables[i] + 16'h8, 32'h99 + i, OKAY, "table write while idle");
      read_expect(tables[i] + 16'h8, 32'h99 + i, OKAY, "table readback");
    end
    read_expect(16'h000C, 32'h3, OKAY, "STATUS idle and init done");
    write_expect(16'h0008, 32'h1, OKAY, "enable again");
    read_expect(16'h000C, 32'h5, OKAY, "STATUS running");
    write_expect(16'h0008, 32'h0, OKAY, "disable again");
  endtask

  task automatic test_counters();
    int unsigned counts [COUNTERS];
    for (int unsigned i = 0; i < COUNTERS; i++) begin
      counts[i] = (i * 7) % 13;
    end
    // Several counters in one cycle
    for (int unsigned step = 0; step < 13; step++) begin
      for (int unsigned i = 0; i < COUNTERS; i++) begin
        count_inc[i] = step < counts[i];
      end
      @(negedge clk);
    end
    count_inc = '0;
    for (int unsigned i = 0; i < COUNTERS; i++) begin
      read_expect(16'h0100 + 16'(4 * i), 32'h0, OKAY, "shadow before the first snapshot");
    end
    write_expect(16'h0018, 32'h1, OKAY, "STATS_SNAPSHOT");
    for (int unsigned i = 0; i < COUNTERS; i++) begin
      read_expect(16'h0100 + 16'(4 * i), (i <= CNT_EVAL_SUPPRESSED_ECC) ? counts[i] : 0, OKAY,
                  $sformatf("counter %0d", i));
    end
    read_expect(16'h01C0, 32'h0, OKAY, "counter id 48 reads zero");
    read_expect(16'h01FC, 32'h0, OKAY, "counter id 63 reads zero");

    // Live counts move while the shadow holds
    pulse_counter(CNT_FRAMES, 5);
    read_expect(16'h0100, counts[0], OKAY, "shadow holds until the next snapshot");
    write_expect(16'h0018, 32'h1, OKAY, "second STATS_SNAPSHOT");
    read_expect(16'h0100, counts[0] + 5, OKAY, "shadow after the second snapshot");

    // Increments during the snapshot write are not lost
    fork
      pulse_counter(CNT_SIGNALS, 40);
      write_expect(16'h0018, 32'h1, OKAY, "snapshot during increments");
    join
    write_expect(16'h0018, 32'h1, OKAY, "snapshot after increments");
    read_expect(16'h0100 + 16'(4 * CNT_SIGNALS), counts[CNT_SIGNALS] + 40, OKAY,
                "all increments counted");
  endtask

  task automatic test_irq();
    check(!irq, "no interrupt after reset");
    read_expect(16'h0010, 32'h20, OKAY, "INIT_DONE event latched");
    write_expect(16'h0010, 32'h20, OKAY, "clear INIT_DONE");
    read_expect(16'h0010, 32'h0, OKAY, "IRQ_STATUS cleared");

    @(negedge clk);
    gap_event = 1'b1;
    @(negedge clk);
    gap_event = 1'b0;
    retired_event = 1'b1;
    @(negedge clk);
    retired_event = 1'b0;
    read_expect(16'h0010, 32'h0C, OKAY, "GAP and RETIRED latched");
    repeat (2) @(negedge clk);
    check(!irq, "no interrupt while disabled");
    write_expect(16'h0014, 32'h04, OKAY, "enable GAP");
    repeat (2) @(negedge clk);
    check(irq, "interrupt on GAP");
    write_expect(16'h0010, 32'h04, OKAY, "clear GAP");
    repeat (2) @(negedge clk);
    check(!irq, "interrupt gone after clearing GAP");
    read_expect(16'h0010, 32'h08, OKAY, "RETIRED still latched");

    // The fault bit follows its level and ignores a clear
    write_expect(16'h0014, 32'h01, OKAY, "enable FAULT");
    fault_pending = 1'b1;
    repeat (2) @(negedge clk);
    check(irq, "interrupt on pending fault");
    write_expect(16'h0010, 32'h01, OKAY, "try to clear FAULT");
    read_expect(16'h0010, 32'h09, OKAY, "FAULT stays while pending");
    fault_pending = 1'b0;
    repeat (2) @(negedge clk);
    check(!irq, "interrupt follows the fault level");

    fault_overflow = 1'b1;
    verify_done = 1'b1;
    @(negedge clk);
    fault_overflow = 1'b0;
    verify_done = 1'b0;
    read_expect(16'h0010, 32'h1A, OKAY, "OVERFLOW and VERIFY_DONE latched");
    write_expect(16'h0014, 32'h3F, OKAY, "enable all");
    repeat (2) @(negedge clk);
    check(irq, "interrupt with all enabled");
    write_expect(16'h0010, 32'h3F, OKAY, "clear all");
    repeat (2) @(negedge clk);
    check(!irq, "no interrupt after clearing all");
    write_expect(16'h0014, 32'h00, OKAY, "disable all");
  endtask

  task automatic test_commands();
    int unsigned seen;
    seen = host_ops_seen;
    write_expect(16'h001C, 32'h0000_1234, OKAY, "ARG for HOST_CLEAR");
    write_expect(16'h0018, 32'h2, OKAY, "HOST_CLEAR");
    read_expect(16'h0020, 32'h1, OKAY, "BUSY after HOST_CLEAR");
    write_expect(16'h0018, 32'h3, SLVERR, "HOST_READ while busy");
    write_expect(16'h0018, 32'h2, SLVERR, "HOST_CLEAR while busy");
    write_expect(16'h0018, 32'h1, OKAY, "STATS_SNAPSHOT while busy");
    while (host_ops_seen == seen) @(negedge clk);
    check(last_host_op.op == HOST_OP_CLEAR, "host operation is a clear");
    check(last_host_op.symbol == 32'h1234, "host operation carries the argument");
    repeat (host_done_delay + 4) @(negedge clk);
    read_expect(16'h0020, 32'h0, OKAY, "BUSY falls at done");
    write_expect(16'h001C, 32'h0000_0042, OKAY, "ARG for HOST_READ");
    write_expect(16'h0018, 32'h3, OKAY, "HOST_READ");
    while (host_ops_seen == seen + 1) @(negedge clk);
    check(last_host_op.op == HOST_OP_READ, "host operation is a read");
    check(last_host_op.symbol == 32'h42, "host read carries the argument");
    repeat (host_done_delay + 4) @(negedge clk);
    read_expect(16'h0020, 32'h0, OKAY, "BUSY falls after the read");

    // An operation that waits to be taken, as behind a packet, keeps the
    // argument of its command write
    host_take_delay = 40;
    write_expect(16'h001C, 32'h0000_0077, OKAY, "ARG for a waiting HOST_READ");
    write_expect(16'h0018, 32'h3, OKAY, "waiting HOST_READ");
    write_expect(16'h001C, 32'h0000_0099, OKAY, "ARG changed while the read waits");
    read_expect(16'h001C, 32'h0000_0099, OKAY, "ARG after the change");
    check(host_ops_seen == seen + 2, "read still waits after the ARG change");
    while (host_ops_seen == seen + 2) @(negedge clk);
    check(last_host_op.symbol == 32'h77, "waiting host read carries the argument of its write");
    host_take_delay = 3;
    repeat (host_done_delay + 4) @(negedge clk);
    read_expect(16'h0020, 32'h0, OKAY, "BUSY falls after the waiting read");
  endtask

  task automatic test_concurrent();
    logic [1:0]            wresp;
    logic [1:0]            rresp_local;
    logic [REG_DATA_W-1:0] value;
    client_delay = 5;
    for (int unsigned i = 0; i < 8; i++) begin
      fork
        axi_write(16'h2104 + 16'(8 * i), 32'hFACE_0000 + i, 4'hF, i % 3, wresp);
        axi_read(i[0] ? 16'h2000 : 16'h0000, value, rresp_local);
      join
      check(wresp == OKAY, "concurrent write");
      check(rresp_local == OKAY, "concurrent read");
      check(value == (i[0] ? {16'hC0DE, 16'h2000} : 32'h5347_4244), "concurrent read data");
      read_expect(16'h2104 + 16'(8 * i), 32'hFACE_0000 + i, OKAY, "concurrent write landed");
    end
    client_delay = 2;
  endtask

  // A reset while a client request is open, then accesses in the first
  // cycle after reset.
  task automatic test_reset_mid_access();
    logic [REG_DATA_W-1:0] value;
    logic [1:0]            resp;
    client_delay = 50;
    fork
      send_aw(16'h2204);
      send_w(32'hBAD0_BAD0, 4'hF);
      send_ar(16'h0200);
    join
    while (!reg_req[REG_CLIENT_ERROR].valid && !reg_req[REG_CLIENT_PARSER].valid) begin
      @(negedge clk);
    end
    repeat (3) @(negedge clk);
    awvalid = 1'b0;
    wvalid  = 1'b0;
    arvalid = 1'b0;
    rst_n   = 1'b0;
    repeat (2) @(negedge clk);
    check(!awready && !wready && !arready, "ready outputs low in reset");
    check(!bvalid && !rvalid, "no response in reset");
    check(reg_req == '0, "no client request in reset");
    check(!irq && !host_op_valid && !enable, "outputs cleared in reset");
    client_delay = 2;
    repeat (3) @(negedge clk);

    // Present a write and a read in the first cycle after reset
    rst_n   = 1'b1;
    #1;
    check(awready && wready && arready, "ready in the first cycle after reset");
    fork
      send_aw(16'h001C);
      send_w(32'h0F0F_F0F0, 4'hF);
      send_ar(16'h0000);
    join
    bready = 1'b1;
    rready = 1'b1;
    fork
      begin
        while (!bvalid) @(negedge clk);
        check(bresp == OKAY, "write in the first cycle after reset");
      end
      begin
        while (!rvalid) @(negedge clk);
        check(rresp == OKAY && rdata == 32'h5347_4244, "read in the first cycle after reset");
      end
    join
    @(negedge clk);
    bready = 1'b0;
    rready = 1'b0;
    axi_read(16'h001C, value, resp);
    check(resp == OKAY && value == 32'h0F0F_F0F0, "write after reset landed");
    read_expect(16'h0100, 32'h0, OKAY, "counters cleared by reset");
    read_expect(16'h0020, 32'h0, OKAY, "command state cleared by reset");
    read_expect(16'h2204, 32'h1000_0007, OKAY, "write cut by reset never reached the client");
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    for (int unsigned c = 0; c < REG_CLIENTS; c++) begin
      client_requests[c] = 0;
    end
    repeat (3) @(negedge clk);
    check(!awready && !wready && !arready, "ready outputs low in reset");
    rst_n = 1'b1;
    @(negedge clk);

    test_identity();
    test_init_hold();
    test_at_once_before_init();
    test_command_before_init();
    test_write_orders();
    test_errors();
    test_clients();
    test_tables();
    test_counters();
    test_irq();
    test_commands();
    test_concurrent();
    test_reset_mid_access();

    repeat (5) @(negedge clk);
    $display("%0d cycles, %0d client requests", cycle, total_requests());
    finish_test();
  end

endmodule
