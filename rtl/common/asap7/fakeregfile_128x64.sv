// =============================================================================
// fakeregfile_128x64.sv : simulation model of the ASAP7 register file
// =============================================================================

module fakeregfile_128x64 (
  input  logic        wclk,
  input  logic        wen_in,
  input  logic [ 6:0] waddr_in,
  input  logic [63:0] wdata_in,
  input  logic [63:0] wmask_in,
  input  logic        rclk,
  input  logic        ren_in,
  input  logic [ 6:0] raddr_in,
  output logic [63:0] rdata_out
);

  logic [63:0] mem_q[128];

  always @(posedge wclk) begin
    if (wen_in) begin
      mem_q[waddr_in] <= (wdata_in & wmask_in) | (mem_q[waddr_in] & ~wmask_in);
    end
  end

  // A read of the word being written returns the old content
  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem_q[raddr_in];
    end
  end

`ifndef SYNTHESIS
  initial begin
    for (int unsigned i = 0; i < 128; i++) begin
      for (int unsigned b = 0; b < 64; b++) begin
        mem_q[i][b] = 1'($urandom);
      end
    end
  end
`endif

endmodule
