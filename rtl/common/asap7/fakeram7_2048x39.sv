// =============================================================================
// fakeram7_2048x39.sv : simulation model of the ASAP7 macro
// =============================================================================

module fakeram7_2048x39 (
  input  logic        clk,
  input  logic        ce_in,
  input  logic        we_in,
  input  logic [10:0] addr_in,
  input  logic [38:0] wd_in,
  output logic [38:0] rd_out
);

  logic [38:0] mem_q[2048];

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
    for (int unsigned i = 0; i < 2048; i++) begin
      for (int unsigned b = 0; b < 39; b++) begin
        mem_q[i][b] = 1'($urandom);
      end
    end
  end
`endif

endmodule
