// =============================================================================
// tb_gls_reset.sv : netlist reset from unknown state
// =============================================================================

`timescale 1ns / 1ps

module tb_gls_reset;

  // ===========================================================================
  // Port widths and run lengths
  // ===========================================================================

  // Icarus does not elaborate sgb_pkg, so the widths and the register used here
  // are repeated from the interface specification
  localparam int DATA_W = 64;
  localparam int KEEP_W = DATA_W / 8;
  localparam int REG_ADDR_W = 16;
  localparam int REG_DATA_W = 32;
  localparam logic [REG_ADDR_W-1:0] ID_ADDR = 16'h0000;
  localparam logic [REG_DATA_W-1:0] ID_VALUE = 32'h5347_4244;

  localparam int UNRESET_CYCLES = 4;
  localparam int RESET_CYCLES = 16;
  localparam int IN_RESET_SETTLE = 2;
  localparam int AFTER_RESET_CYCLES = 1000;
  localparam int READ_TIMEOUT = 64;

  // ===========================================================================
  // Clock, ports and netlist
  // ===========================================================================

  logic                  clk;
  logic                  rst_n;

  logic [    DATA_W-1:0] s_axis_tdata;
  logic [    KEEP_W-1:0] s_axis_tkeep;
  logic                  s_axis_tvalid;
  logic                  s_axis_tlast;
  logic                  s_axis_tuser;
  wire                   s_axis_tready;
  wire  [    DATA_W-1:0] m_axis_tdata;
  wire  [    KEEP_W-1:0] m_axis_tkeep;
  wire                   m_axis_tvalid;
  wire                   m_axis_tlast;
  logic                  m_axis_tready;
  logic [REG_ADDR_W-1:0] awaddr;
  logic [           2:0] awprot;
  logic                  awvalid;
  wire                   awready;
  logic [REG_DATA_W-1:0] wdata;
  logic [           3:0] wstrb;
  logic                  wvalid;
  wire                   wready;
  wire  [           1:0] bresp;
  wire                   bvalid;
  logic                  bready;
  logic [REG_ADDR_W-1:0] araddr;
  logic [           2:0] arprot;
  logic                  arvalid;
  wire                   arready;
  wire  [REG_DATA_W-1:0] rdata;
  wire  [           1:0] rresp;
  wire                   rvalid;
  logic                  rready;
  wire                   irq;

  initial clk = 1'b0;
  always #2 clk = ~clk;

  sgb_top dut (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .s_axis_tdata_i  (s_axis_tdata),
    .s_axis_tkeep_i  (s_axis_tkeep),
    .s_axis_tvalid_i (s_axis_tvalid),
    .s_axis_tlast_i  (s_axis_tlast),
    .s_axis_tuser_i  (s_axis_tuser),
    .s_axis_tready_o (s_axis_tready),
    .m_axis_tdata_o  (m_axis_tdata),
    .m_axis_tkeep_o  (m_axis_tkeep),
    .m_axis_tvalid_o (m_axis_tvalid),
    .m_axis_tlast_o  (m_axis_tlast),
    .m_axis_tready_i (m_axis_tready),
    .s_axil_awaddr_i (awaddr),
    .s_axil_awprot_i (awprot),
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
    .s_axil_arprot_i (arprot),
    .s_axil_arvalid_i(arvalid),
    .s_axil_arready_o(arready),
    .s_axil_rdata_o  (rdata),
    .s_axil_rresp_o  (rresp),
    .s_axil_rvalid_o (rvalid),
    .s_axil_rready_i (rready),
    .irq_o           (irq)
  );

  // ===========================================================================
  // Known-value monitor
  // ===========================================================================

  int    cycle;
  int    errors;
  int    unknown_samples;
  bit    checking;
  bit    in_reset;
  string unknown_outputs [$];

  function automatic string when();
    if (in_reset) begin
      return "in reset";
    end
    return "after reset";
  endfunction

  function automatic void expect_known(input string name, input logic [63:0] value,
                                       input bit unknown);
    bit seen;
    if (unknown) begin
      unknown_samples++;
      seen = 1'b0;
      foreach (unknown_outputs[i]) begin
        seen |= unknown_outputs[i] == name;
      end
      if (!seen) begin
        unknown_outputs.push_back(name);
        $display("ERROR cycle %0d (%0s): %s is %h", cycle, when(), name, value);
      end
    end
  endfunction

  // Outputs are sampled one time unit after the falling edge
  always begin
    @(negedge clk);
    #1;
    cycle++;
    if (checking) begin
      expect_known("s_axis_tready_o", 64'(s_axis_tready), $isunknown(s_axis_tready));
      expect_known("m_axis_tvalid_o", 64'(m_axis_tvalid), $isunknown(m_axis_tvalid));
      expect_known("s_axil_awready_o", 64'(awready), $isunknown(awready));
      expect_known("s_axil_wready_o", 64'(wready), $isunknown(wready));
      expect_known("s_axil_bvalid_o", 64'(bvalid), $isunknown(bvalid));
      expect_known("s_axil_arready_o", 64'(arready), $isunknown(arready));
      expect_known("s_axil_rvalid_o", 64'(rvalid), $isunknown(rvalid));
      expect_known("m_axis_tlast_o", 64'(m_axis_tlast), $isunknown(m_axis_tlast));
      expect_known("irq_o", 64'(irq), $isunknown(irq));

      // Payload that a valid qualifies
      if (m_axis_tvalid === 1'b1) begin
        expect_known("m_axis_tkeep_o", 64'(m_axis_tkeep), $isunknown(m_axis_tkeep));
        expect_known("m_axis_tdata_o", m_axis_tdata, $isunknown(m_axis_tdata));
      end
      if (bvalid === 1'b1) begin
        expect_known("s_axil_bresp_o", 64'(bresp), $isunknown(bresp));
      end
      if (rvalid === 1'b1) begin
        expect_known("s_axil_rresp_o", 64'(rresp), $isunknown(rresp));
        expect_known("s_axil_rdata_o", 64'(rdata), $isunknown(rdata));
      end
    end
  end

  // ===========================================================================
  // Host read
  // ===========================================================================

  task automatic read_register(input logic [REG_ADDR_W-1:0] addr,
                               output logic [REG_DATA_W-1:0] data, output logic [1:0] resp,
                               output bit timed_out);
    int waited;
    timed_out = 1'b0;
    araddr    = addr;
    arvalid   = 1'b1;
    waited    = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (arready !== 1'b1 && waited < READ_TIMEOUT);
    @(negedge clk);
    arvalid = 1'b0;
    while (rvalid !== 1'b1 && waited < READ_TIMEOUT) begin
      @(posedge clk);
      waited++;
      @(negedge clk);
    end
    data      = rdata;
    resp      = rresp;
    timed_out = waited >= READ_TIMEOUT;
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  logic [REG_DATA_W-1:0] id_data;
  logic [           1:0] id_resp;
  bit                    id_timed_out;

  initial begin
    cycle           = 0;
    errors          = 0;
    unknown_samples = 0;
    checking        = 1'b0;
    in_reset        = 1'b0;

    // Idle inputs at known values
    s_axis_tdata    = '0;
    s_axis_tkeep    = '0;
    s_axis_tvalid   = 1'b0;
    s_axis_tlast    = 1'b0;
    s_axis_tuser    = 1'b0;
    m_axis_tready   = 1'b1;
    awaddr          = '0;
    awprot          = '0;
    awvalid         = 1'b0;
    wdata           = '0;
    wstrb           = '0;
    wvalid          = 1'b0;
    bready          = 1'b1;
    araddr          = '0;
    arprot          = '0;
    arvalid         = 1'b0;
    rready          = 1'b1;

    // Clocks run before reset so that every flop holds unknown state
    rst_n           = 1'b1;
    repeat (UNRESET_CYCLES) @(negedge clk);
    $display("cycle %0d: before reset s_axis_tready %b m_axis_tvalid %b irq %b", cycle,
             s_axis_tready, m_axis_tvalid, irq);

    rst_n    = 1'b0;
    in_reset = 1'b1;
    repeat (IN_RESET_SETTLE) @(negedge clk);
    checking = 1'b1;
    repeat (RESET_CYCLES - IN_RESET_SETTLE) @(negedge clk);

    rst_n    = 1'b1;
    in_reset = 1'b0;
    $display("cycle %0d: reset released", cycle);
    repeat (AFTER_RESET_CYCLES) @(negedge clk);

    read_register(ID_ADDR, id_data, id_resp, id_timed_out);
    if (id_timed_out || id_resp !== 2'd0 || id_data !== ID_VALUE) begin
      errors++;
      $display("ERROR cycle %0d: read of ID returned %h response %b%s", cycle, id_data, id_resp,
               id_timed_out ? " after a time-out" : "");
    end else begin
      $display("cycle %0d: read of ID returned %h", cycle, id_data);
    end
    repeat (4) @(negedge clk);

    $display("checked in and after reset: s_axis_tready_o m_axis_tvalid_o m_axis_tlast_o",
             " s_axil_awready_o s_axil_wready_o s_axil_bvalid_o s_axil_arready_o",
             " s_axil_rvalid_o irq_o, and the payload that a valid qualifies");
    $display("cycles %0d, %0d unknown samples on %0d outputs", cycle, unknown_samples,
             unknown_outputs.size());
    if (errors != 0 || unknown_samples != 0) begin
      $fatal(1, "TEST FAILED");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
