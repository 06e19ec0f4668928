// =============================================================================
// tb_axil_host.sv : AXI4-Lite host model
// =============================================================================

module tb_axil_host (
  input  logic        clk_i,
  output logic [15:0] awaddr_o,
  output logic [2:0]  awprot_o,
  output logic        awvalid_o,
  input  logic        awready_i,
  output logic [31:0] wdata_o,
  output logic [3:0]  wstrb_o,
  output logic        wvalid_o,
  input  logic        wready_i,
  input  logic [1:0]  bresp_i,
  input  logic        bvalid_i,
  output logic        bready_o,
  output logic [15:0] araddr_o,
  output logic [2:0]  arprot_o,
  output logic        arvalid_o,
  input  logic        arready_i,
  input  logic [31:0] rdata_i,
  input  logic [1:0]  rresp_i,
  input  logic        rvalid_i,
  output logic        rready_o
);

  int unsigned write_accept_cycles;
  int unsigned read_accept_cycles;

  // A reset abandons the access in progress: abort drops the valid and ready
  // outputs and ends the task without a response
  bit          abort;
  bit          write_busy;
  bit          read_busy;

  // Cycles by which AW, W, bready and rready are held back in each access
  int          aw_delay;
  int          w_delay;
  int          b_delay;
  int          r_delay;

  task automatic configure(input int aw, input int w, input int b, input int r);
    aw_delay = aw;
    w_delay  = w;
    b_delay  = b;
    r_delay  = r;
  endtask

  initial begin
    abort      = 1'b0;
    write_busy = 1'b0;
    read_busy  = 1'b0;
    aw_delay   = 0;
    w_delay    = 0;
    b_delay    = 0;
    r_delay    = 0;
    awaddr_o  = '0;
    awprot_o  = '0;
    awvalid_o = 1'b0;
    wdata_o   = '0;
    wstrb_o   = '0;
    wvalid_o  = 1'b0;
    bready_o  = 1'b0;
    araddr_o  = '0;
    arprot_o  = '0;
    arvalid_o = 1'b0;
    rready_o  = 1'b0;
  end

  // Inputs change at the falling edge. DUT outputs are sampled a moment later,
  // so a handshake seen there takes place at the next rising edge.
  localparam int SETTLE = 1;

  task automatic write(input logic [15:0] addr, input logic [31:0] data, input logic [3:0] strb,
                       output logic [1:0] resp);
    bit aw_done;
    bit w_done;
    bit aw_now;
    bit w_now;
    bit b_now;
    int waited;
    aw_done             = 1'b0;
    w_done              = 1'b0;
    write_accept_cycles = 0;
    write_busy          = 1'b1;
    resp                = 2'bxx;
    @(negedge clk_i);
    awaddr_o  = addr;
    awvalid_o = aw_delay == 0;
    wdata_o   = data;
    wstrb_o   = strb;
    wvalid_o  = w_delay == 0;
    while (!(aw_done && w_done)) begin
      #(SETTLE);
      aw_now = awvalid_o && awready_i;
      w_now  = wvalid_o && wready_i;
      @(negedge clk_i);
      write_accept_cycles++;
      if (abort) begin
        awvalid_o  = 1'b0;
        wvalid_o   = 1'b0;
        write_busy = 1'b0;
        return;
      end
      if (aw_now) begin
        aw_done   = 1'b1;
        awvalid_o = 1'b0;
      end
      if (w_now) begin
        w_done   = 1'b1;
        wvalid_o = 1'b0;
      end
      if (!aw_done && int'(write_accept_cycles) >= aw_delay) begin
        awvalid_o = 1'b1;
      end
      if (!w_done && int'(write_accept_cycles) >= w_delay) begin
        wvalid_o = 1'b1;
      end
    end
    for (waited = 0; waited < b_delay && !abort; waited++) begin
      @(negedge clk_i);
    end
    bready_o = 1'b1;
    do begin
      #(SETTLE);
      b_now = bvalid_i;
      resp  = bresp_i;
      @(negedge clk_i);
      if (abort && !b_now) begin
        resp = 2'bxx;
        break;
      end
    end while (!b_now);
    bready_o   = 1'b0;
    write_busy = 1'b0;
  endtask

  task automatic read(input logic [15:0] addr, output logic [31:0] data, output logic [1:0] resp);
    bit ar_now;
    bit r_now;
    read_accept_cycles = 0;
    read_busy          = 1'b1;
    resp               = 2'bxx;
    @(negedge clk_i);
    araddr_o  = addr;
    arvalid_o = 1'b1;
    do begin
      #(SETTLE);
      ar_now = arready_i;
      @(negedge clk_i);
      read_accept_cycles++;
      if (abort && !ar_now) begin
        arvalid_o = 1'b0;
        read_busy = 1'b0;
        return;
      end
    end while (!ar_now);
    arvalid_o = 1'b0;
    for (int waited = 0; waited < r_delay && !abort; waited++) begin
      @(negedge clk_i);
    end
    rready_o  = 1'b1;
    do begin
      #(SETTLE);
      r_now = rvalid_i;
      data  = rdata_i;
      resp  = rresp_i;
      @(negedge clk_i);
      if (abort && !r_now) begin
        resp = 2'bxx;
        break;
      end
    end while (!r_now);
    rready_o  = 1'b0;
    read_busy = 1'b0;
  endtask

endmodule
