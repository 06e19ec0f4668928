// =============================================================================
// fakeram7_256x34.sv : simulation model of the ASAP7 macro
// =============================================================================

module fakeram7_256x34 (
  input  logic        clk,
  input  logic        ce_in,
  input  logic        we_in,
  input  logic [ 7:0] addr_in,
  input  logic [33:0] wd_in,
  output logic [33:0] rd_out
);

  logic [33:0] mem_q[256];

  // Output changes only on a read
  always @(posedge clk) begin
    if (ce_in && we_in) begin
      mem_q[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= mem_q[addr_in];
    end
  end

`ifndef SYNTHESIS
  initial begin
    for (int unsigned i = 0; i < 256; i++) begin
      for (int unsigned b = 0; b < 34; b++) begin
        mem_q[i][b] = 1'($urandom);
      end
    end
  end
`endif

endmodule
