// =============================================================================
// sgb_axil_props.sv : AXI4-Lite slave properties of sgb_regfile
// =============================================================================

module sgb_axil_props
  import sgb_pkg::*;
#(
  parameter int unsigned CLIENT_BOUND   = 3,
  parameter int unsigned RESPONSE_BOUND = 2 * CLIENT_BOUND + 2
) (
  input logic clk_i,
  input logic rst_ni,
  input logic active_i,

  input logic [REG_ADDR_W-1:0] s_axil_awaddr_i,
  input logic                  s_axil_awvalid_i,
  input logic                  s_axil_awready_o,
  input logic [REG_DATA_W-1:0] s_axil_wdata_i,
  input logic [           3:0] s_axil_wstrb_i,
  input logic                  s_axil_wvalid_i,
  input logic                  s_axil_wready_o,
  input logic [           1:0] s_axil_bresp_o,
  input logic                  s_axil_bvalid_o,
  input logic                  s_axil_bready_i,
  input logic [REG_ADDR_W-1:0] s_axil_araddr_i,
  input logic                  s_axil_arvalid_i,
  input logic                  s_axil_arready_o,
  input logic [REG_DATA_W-1:0] s_axil_rdata_o,
  input logic [           1:0] s_axil_rresp_o,
  input logic                  s_axil_rvalid_o,
  input logic                  s_axil_rready_i,

  input reg_req_t    [REG_CLIENTS-1:0] reg_req_o,
  input reg_rsp_t    [REG_CLIENTS-1:0] reg_rsp_i,
  input model_open_t                   model_cmd_open_i,

  input logic init_done_i
);

  `include "sgb_formal.svh"

`SGB_FORMAL_START

  localparam int unsigned WAIT_W = $clog2(RESPONSE_BOUND + 2);
  localparam logic [1:0] RESP_DECERR = 2'd3;

  // Pages of the register windows
  function automatic logic mapped(logic [REG_ADDR_W-1:0] addr);
    logic [7:0] page;
    page = addr[15:8];
    return (page <= 8'h04) || (page[7:2] == 6'b0000_10) || (page == 8'h0C)
        || (page[7:3] == 5'b0001_0) || (page == 8'h18) || (page == 8'h20) || (page == 8'h21)
        || (page == 8'h22);
  endfunction

  // Accesses that reach no array and are answered at once, also before
  // initialization. The refusals of SYMBOL_ENTRY and THR_INSTR and of table
  // writes while not idle are left out, because this instance has 1,024
  // instruments and no view of STATUS.IDLE.
  function automatic logic unused_address(logic [REG_ADDR_W-1:0] addr);
    return ((addr[15:8] == 8'h02) && (addr[7:0] >= 8'h80))
        || ((addr[15:8] == 8'h04) && (addr[7:0] >= 8'h40));
  endfunction

  function automatic logic read_at_once(logic [REG_ADDR_W-1:0] addr);
    logic [7:0] page;
    page = addr[15:8];
    return !mapped(addr) || (addr[1:0] != 2'b00) || unused_address(addr) || (page == 8'h00)
        || (page == 8'h01) || (page == 8'h03) || (page == 8'h22) || (page == 8'h20)
        || ((page == 8'h0C) && (addr[7:0] != 8'h04)) || ((page == 8'h21) && (addr[7:0] != 8'h08));
  endfunction

  function automatic logic write_at_once(logic [REG_ADDR_W-1:0] addr, logic [REG_DATA_W-1:0] data,
                                         logic [3:0] strb, model_open_t open);
    logic [7:0] page;
    logic [7:0] code;
    page = addr[15:8];
    code = data[7:0];
    return !mapped(addr) || (addr[1:0] != 2'b00) || (strb != 4'hF) || unused_address(addr)
        || (page == 8'h01) || (page == 8'h03) || (page == 8'h22)
        || ((page == 8'h00) && !((addr[7:0] == 8'h18) && ((code == 8'd2) || (code == 8'd3))))
        || ((page == 8'h0C) && (addr[7:0] != 8'h04)) || ((page == 8'h21) && (addr[7:0] != 8'h08))
        || ((page == 8'h20) && !((addr[7:0] == 8'h0C) && (((code == 8'd1) && open.write)
        || ((code == 8'd2) && open.read) || ((code == 8'd3) && open.verify))));
  endfunction

  // ===========================================================================
  // Previous cycle
  // ===========================================================================

  logic                       aw_stalled_q;
  logic                       w_stalled_q;
  logic                       ar_stalled_q;
  logic                       b_stalled_q;
  logic                       r_stalled_q;
  logic                       in_reset_q;
  logic     [ REG_ADDR_W-1:0] awaddr_q;
  logic     [ REG_DATA_W-1:0] wdata_q;
  logic     [            3:0] wstrb_q;
  logic     [ REG_ADDR_W-1:0] araddr_q;
  logic     [            1:0] bresp_q;
  logic     [            1:0] rresp_q;
  logic     [ REG_DATA_W-1:0] rdata_q;
  logic     [REG_CLIENTS-1:0] request_stalled_q;
  reg_req_t [REG_CLIENTS-1:0] request_q;
  logic     [REG_CLIENTS-1:0] request_valid;
  logic     [REG_CLIENTS-1:0] request_ready;
  logic     [REG_CLIENTS-1:0] request_kept;

  always_comb begin
    for (int unsigned c = 0; c < REG_CLIENTS; c++) begin
      request_valid[c] = reg_req_o[c].valid;
      request_ready[c] = reg_rsp_i[c].ready;
      request_kept[c]  = reg_req_o[c].valid && (reg_req_o[c] == request_q[c]);
    end
  end

  always_ff @(posedge clk_i) begin
    in_reset_q        <= !rst_ni;
    aw_stalled_q      <= s_axil_awvalid_i && !s_axil_awready_o;
    w_stalled_q       <= s_axil_wvalid_i && !s_axil_wready_o;
    ar_stalled_q      <= s_axil_arvalid_i && !s_axil_arready_o;
    b_stalled_q       <= s_axil_bvalid_o && !s_axil_bready_i;
    r_stalled_q       <= s_axil_rvalid_o && !s_axil_rready_i;
    request_stalled_q <= request_valid & ~request_ready;
    awaddr_q          <= s_axil_awaddr_i;
    wdata_q           <= s_axil_wdata_i;
    wstrb_q           <= s_axil_wstrb_i;
    araddr_q          <= s_axil_araddr_i;
    bresp_q           <= s_axil_bresp_o;
    rresp_q           <= s_axil_rresp_o;
    rdata_q           <= s_axil_rdata_o;
    request_q         <= reg_req_o;
  end

  // ===========================================================================
  // Environment
  // ===========================================================================

  // The ready copy of the reset synchronizer equals the released reset, also
  // in reset
  env_active_is_release :
  assume property (@(posedge clk_i) active_i == rst_ni)
  else $error("%m: environment rule env_active_is_release broken");

  // The host keeps a valid and its payload until the handshake
  `SGB_ENV(env_aw_held, !aw_stalled_q || (s_axil_awvalid_i && (s_axil_awaddr_i == awaddr_q)))
  `SGB_ENV(
    env_w_held,
    !w_stalled_q || (s_axil_wvalid_i && (s_axil_wdata_i == wdata_q) && (s_axil_wstrb_i == wstrb_q)))
  `SGB_ENV(env_ar_held, !ar_stalled_q || (s_axil_arvalid_i && (s_axil_araddr_i == araddr_q)))

  // A client answers only its own open request, within CLIENT_BOUND cycles
  logic [WAIT_W-1:0] client_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      client_wait_q <= '0;
    end else if (|request_valid && !(|request_ready)) begin
      client_wait_q <= client_wait_q + 1'b1;
    end else begin
      client_wait_q <= '0;
    end
  end

  `SGB_ENV(env_ready_for_request, (request_ready & ~request_valid) == '0)
  `SGB_ENV(env_client_bound,
           (32'(client_wait_q) < CLIENT_BOUND - 1) || !(|request_valid) || (|request_ready))

  // Array initialization finishes once per reset
  logic init_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= init_done_i;
    end
  end

  `SGB_ENV(env_init_done_held, !init_done_q || init_done_i)

  // ===========================================================================
  // Open transactions
  // ===========================================================================

  logic                  aw_open_q;
  logic                  w_open_q;
  logic [REG_DATA_W-1:0] w_open_data_q;
  logic [           3:0] w_open_strb_q;
  logic                  ar_open_q;
  logic [REG_ADDR_W-1:0] aw_open_addr_q;
  logic [REG_ADDR_W-1:0] ar_open_addr_q;
  logic [    WAIT_W-1:0] write_wait_q;
  logic [    WAIT_W-1:0] read_wait_q;
  logic                  b_done;
  logic                  r_done;

  assign b_done = s_axil_bvalid_o && s_axil_bready_i;
  assign r_done = s_axil_rvalid_o && s_axil_rready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_open_q      <= 1'b0;
      w_open_q       <= 1'b0;
      ar_open_q      <= 1'b0;
      aw_open_addr_q <= '0;
      ar_open_addr_q <= '0;
      w_open_data_q  <= '0;
      w_open_strb_q  <= '0;
      write_wait_q   <= '0;
      read_wait_q    <= '0;
    end else begin
      if (s_axil_awvalid_i && s_axil_awready_o) begin
        aw_open_q      <= 1'b1;
        aw_open_addr_q <= s_axil_awaddr_i;
      end else if (b_done) begin
        aw_open_q <= 1'b0;
      end
      if (s_axil_wvalid_i && s_axil_wready_o) begin
        w_open_q      <= 1'b1;
        w_open_data_q <= s_axil_wdata_i;
        w_open_strb_q <= s_axil_wstrb_i;
      end else if (b_done) begin
        w_open_q <= 1'b0;
      end
      if (s_axil_arvalid_i && s_axil_arready_o) begin
        ar_open_q      <= 1'b1;
        ar_open_addr_q <= s_axil_araddr_i;
      end else if (r_done) begin
        ar_open_q <= 1'b0;
      end

      // Waits count from initialization done, because array accesses are held
      // until then
      if (aw_open_q && w_open_q && !s_axil_bvalid_o && init_done_i) begin
        write_wait_q <= write_wait_q + 1'b1;
      end else begin
        write_wait_q <= '0;
      end
      if (ar_open_q && !s_axil_rvalid_o && init_done_i) begin
        read_wait_q <= read_wait_q + 1'b1;
      end else begin
        read_wait_q <= '0;
      end
    end
  end

  // Waits of the accesses answered at once, counted also before
  // initialization
  logic [WAIT_W-1:0] write_once_wait_q;
  logic [WAIT_W-1:0] read_once_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_once_wait_q <= '0;
      read_once_wait_q  <= '0;
    end else begin
      if (aw_open_q && w_open_q && !s_axil_bvalid_o && write_at_once(
              aw_open_addr_q, w_open_data_q, w_open_strb_q, model_cmd_open_i
          )) begin
        write_once_wait_q <= write_once_wait_q + 1'b1;
      end else begin
        write_once_wait_q <= '0;
      end
      if (ar_open_q && !s_axil_rvalid_o && read_at_once(ar_open_addr_q)) begin
        read_once_wait_q <= read_once_wait_q + 1'b1;
      end else begin
        read_once_wait_q <= '0;
      end
    end
  end

  // The model store's state stays put while a write waits before
  // initialization, because no frame is accepted and the host issues nothing
  // else in the meantime
  model_open_t model_open_q;

  always_ff @(posedge clk_i) begin
    model_open_q <= model_cmd_open_i;
  end

  `SGB_ENV(env_model_open_held, init_done_i || in_reset_q || !(aw_open_q && w_open_q)
           || (model_cmd_open_i == model_open_q))

  // ===========================================================================
  // Properties
  // ===========================================================================

  // Handshakes
  `SGB_PROVE(b_held, !b_stalled_q || (s_axil_bvalid_o && (s_axil_bresp_o == bresp_q)))
  `SGB_PROVE(
    r_held,
    !r_stalled_q || (s_axil_rvalid_o && (s_axil_rresp_o == rresp_q) && (s_axil_rdata_o == rdata_q)))

  // One write and one read held at a time, each answered once
  `SGB_PROVE(aw_single, !aw_open_q || !s_axil_awready_o)
  `SGB_PROVE(w_single, !w_open_q || !s_axil_wready_o)
  `SGB_PROVE(ar_single, !ar_open_q || !s_axil_arready_o)
  `SGB_PROVE(b_after_aw_w, !s_axil_bvalid_o || (aw_open_q && w_open_q))
  `SGB_PROVE(r_after_ar, !s_axil_rvalid_o || ar_open_q)

  // Response within a bound. A request can wait for one client access of the
  // other direction before its own, and the proof finds the bound tight.
  `SGB_PROVE(write_bound, 32'(write_wait_q) <= RESPONSE_BOUND)
  `SGB_PROVE(read_bound, 32'(read_wait_q) <= RESPONSE_BOUND)

  // The same bound before initialization for accesses that reach no array
  `SGB_PROVE(write_once_bound, 32'(write_once_wait_q) <= RESPONSE_BOUND)
  `SGB_PROVE(read_once_bound, 32'(read_once_wait_q) <= RESPONSE_BOUND)

  // Unmapped addresses
  `SGB_PROVE(write_decerr, !s_axil_bvalid_o || ((s_axil_bresp_o == RESP_DECERR) == !mapped(
             aw_open_addr_q)))
  `SGB_PROVE(read_decerr, !s_axil_rvalid_o || ((s_axil_rresp_o == RESP_DECERR) == !mapped(
             ar_open_addr_q)))

  // Client port
  `SGB_PROVE(one_request, (request_valid & (request_valid - 1'b1)) == '0)
  `SGB_PROVE(request_held, (request_stalled_q & ~request_kept) == '0)

  // Nothing is accepted or answered in reset. The first cycle of reset is left
  // out, because a reset asserted from the start of a simulation reaches the
  // flops only at the first edge.
  logic port_active;

  assign port_active = s_axil_awready_o || s_axil_wready_o || s_axil_arready_o || s_axil_bvalid_o
                    || s_axil_rvalid_o;

  `SGB_PROVE_IN_RESET(quiet_in_reset, !in_reset_q || rst_ni || !port_active)

endmodule

bind sgb_regfile sgb_axil_props u_axil_props (.*);
