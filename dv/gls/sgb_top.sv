// =============================================================================
// sgb_top.sv : synthesized netlist behind the RTL ports
// =============================================================================

module sgb_top
  import sgb_pkg::*;
#(
  parameter int unsigned LANES       = 4,
  parameter int unsigned INSTRUMENTS = 256
) (
  input logic clk_i,
  input logic rst_ni,

  input  logic [DATA_W-1:0] s_axis_tdata_i,
  input  logic [KEEP_W-1:0] s_axis_tkeep_i,
  input  logic              s_axis_tvalid_i,
  input  logic              s_axis_tlast_i,
  input  logic              s_axis_tuser_i,
  output logic              s_axis_tready_o,

  output logic [DATA_W-1:0] m_axis_tdata_o,
  output logic [KEEP_W-1:0] m_axis_tkeep_o,
  output logic              m_axis_tvalid_o,
  output logic              m_axis_tlast_o,
  input  logic              m_axis_tready_i,

  input  logic [REG_ADDR_W-1:0] s_axil_awaddr_i,
  input  logic [           2:0] s_axil_awprot_i,
  input  logic                  s_axil_awvalid_i,
  output logic                  s_axil_awready_o,
  input  logic [REG_DATA_W-1:0] s_axil_wdata_i,
  input  logic [           3:0] s_axil_wstrb_i,
  input  logic                  s_axil_wvalid_i,
  output logic                  s_axil_wready_o,
  output logic [           1:0] s_axil_bresp_o,
  output logic                  s_axil_bvalid_o,
  input  logic                  s_axil_bready_i,
  input  logic [REG_ADDR_W-1:0] s_axil_araddr_i,
  input  logic [           2:0] s_axil_arprot_i,
  input  logic                  s_axil_arvalid_i,
  output logic                  s_axil_arready_o,
  output logic [REG_DATA_W-1:0] s_axil_rdata_o,
  output logic [           1:0] s_axil_rresp_o,
  output logic                  s_axil_rvalid_o,
  input  logic                  s_axil_rready_i,

  output logic irq_o
);

  // The netlist is synthesized at the reduced size only
  localparam int unsigned NETLIST_LANES = 4;
  localparam int unsigned NETLIST_INSTRUMENTS = 256;

  if (LANES != NETLIST_LANES || INSTRUMENTS != NETLIST_INSTRUMENTS) begin : g_size_mismatch
    $fatal(1, "netlist has %0d lanes and %0d instruments", NETLIST_LANES, NETLIST_INSTRUMENTS);
  end

  sgb_top_netlist u_netlist (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .s_axis_tdata_i  (s_axis_tdata_i),
    .s_axis_tkeep_i  (s_axis_tkeep_i),
    .s_axis_tvalid_i (s_axis_tvalid_i),
    .s_axis_tlast_i  (s_axis_tlast_i),
    .s_axis_tuser_i  (s_axis_tuser_i),
    .s_axis_tready_o (s_axis_tready_o),
    .m_axis_tdata_o  (m_axis_tdata_o),
    .m_axis_tkeep_o  (m_axis_tkeep_o),
    .m_axis_tvalid_o (m_axis_tvalid_o),
    .m_axis_tlast_o  (m_axis_tlast_o),
    .m_axis_tready_i (m_axis_tready_i),
    .s_axil_awaddr_i (s_axil_awaddr_i),
    .s_axil_awprot_i (s_axil_awprot_i),
    .s_axil_awvalid_i(s_axil_awvalid_i),
    .s_axil_awready_o(s_axil_awready_o),
    .s_axil_wdata_i  (s_axil_wdata_i),
    .s_axil_wstrb_i  (s_axil_wstrb_i),
    .s_axil_wvalid_i (s_axil_wvalid_i),
    .s_axil_wready_o (s_axil_wready_o),
    .s_axil_bresp_o  (s_axil_bresp_o),
    .s_axil_bvalid_o (s_axil_bvalid_o),
    .s_axil_bready_i (s_axil_bready_i),
    .s_axil_araddr_i (s_axil_araddr_i),
    .s_axil_arprot_i (s_axil_arprot_i),
    .s_axil_arvalid_i(s_axil_arvalid_i),
    .s_axil_arready_o(s_axil_arready_o),
    .s_axil_rdata_o  (s_axil_rdata_o),
    .s_axil_rresp_o  (s_axil_rresp_o),
    .s_axil_rvalid_o (s_axil_rvalid_o),
    .s_axil_rready_i (s_axil_rready_i),
    .irq_o           (irq_o)
  );

endmodule
