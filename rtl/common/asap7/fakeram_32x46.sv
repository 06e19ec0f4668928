// =============================================================================
// fakeram_32x46.sv : simulation model of the ASAP7 macro
// =============================================================================

module fakeram_32x46 (
  input  logic        clk,
  input  logic        ce_in,
  input  logic        we_in,
  input  logic [ 4:0] addr_in,
  input  logic [45:0] wd_in,
  output logic [45:0] rd_out
);

  logic [45:0] mem_q[32];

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
    for (int unsigned i = 0; i < 32; i++) begin
      for (int unsigned b = 0; b < 46; b++) begin
        mem_q[i][b] = 1'($urandom);
      end
    end
  end
`endif

endmodule
