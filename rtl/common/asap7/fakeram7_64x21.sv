// =============================================================================
// fakeram7_64x21.sv : simulation model of the ASAP7 macro
// =============================================================================

module fakeram7_64x21 (
  input  logic        clk,
  input  logic        ce_in,
  input  logic        we_in,
  input  logic [ 5:0] addr_in,
  input  logic [20:0] wd_in,
  output logic [20:0] rd_out
);

  logic [20:0] mem_q[64];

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
    for (int unsigned i = 0; i < 64; i++) begin
      for (int unsigned b = 0; b < 21; b++) begin
        mem_q[i][b] = 1'($urandom);
      end
    end
  end
`endif

endmodule
