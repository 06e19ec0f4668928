// =============================================================================
// sgb_regfile.sv : AXI4-Lite slave, global registers and counters
// =============================================================================

module sgb_regfile
  import sgb_pkg::*;
  import sgb_host_pkg::*;
#(
  parameter int unsigned INSTRUMENTS = 1024
) (
  input logic clk_i,
  input logic rst_ni,
  input logic active_i,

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

  output reg_req_t    [REG_CLIENTS-1:0] reg_req_o,
  input  reg_rsp_t    [REG_CLIENTS-1:0] reg_rsp_i,
  input  model_open_t                   model_cmd_open_i,

  input  count_inc_t count_inc_i,
  input  logic       init_done_i,
  input  logic       pipeline_busy_i,
  output logic       enable_o,

  output host_state_op_t host_op_o,
  output logic           host_op_valid_o,
  input  logic           host_op_ready_i,
  input  logic           host_op_done_i,

  input  logic fault_pending_i,
  input  logic fault_overflow_i,
  input  logic gap_event_i,
  input  logic retired_event_i,
  input  logic verify_done_i,
  output logic irq_o
);

  `include "sgb_assert.svh"

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam logic [1:0] RESP_OKAY = 2'd0;
  localparam logic [1:0] RESP_SLVERR = 2'd2;
  localparam logic [1:0] RESP_DECERR = 2'd3;

  localparam logic [REG_DATA_W-1:0] ID_VALUE = 32'h5347_4244;
  localparam logic [REG_DATA_W-1:0] VERSION_VALUE = 32'h0001_0000;

  localparam logic [7:0] OFF_ID = 8'h00;
  localparam logic [7:0] OFF_VERSION = 8'h04;
  localparam logic [7:0] OFF_CTRL = 8'h08;
  localparam logic [7:0] OFF_STATUS = 8'h0C;
  localparam logic [7:0] OFF_IRQ_STATUS = 8'h10;
  localparam logic [7:0] OFF_IRQ_ENABLE = 8'h14;
  localparam logic [7:0] OFF_COMMAND = 8'h18;
  localparam logic [7:0] OFF_COMMAND_ARG = 8'h1C;
  localparam logic [7:0] OFF_COMMAND_STATUS = 8'h20;

  localparam logic [7:0] OFF_SYMBOL_ENTRY = 8'h04;
  localparam logic [7:0] OFF_MODEL_CMD = 8'h0C;
  localparam logic [7:0] OFF_THR_INSTR = 8'h08;

  // Window pages. The field and update windows span four and eight pages.
  localparam logic [7:0] PAGE_GLOBAL = REG_BASE_GLOBAL[15:8];
  localparam logic [7:0] PAGE_COUNTERS = REG_BASE_COUNTERS[15:8];
  localparam logic [7:0] PAGE_FILTER = REG_BASE_FILTER[15:8];
  localparam logic [7:0] PAGE_SEQUENCE = REG_BASE_SEQUENCE[15:8];
  localparam logic [7:0] PAGE_TYPE = REG_BASE_TYPE[15:8];
  localparam logic [5:0] PAGES_FIELD = REG_BASE_FIELD[15:10];
  localparam logic [7:0] PAGE_CONTEXT = REG_BASE_CONTEXT[15:8];
  localparam logic [4:0] PAGES_UPDATE = REG_BASE_UPDATE[15:11];
  localparam logic [7:0] PAGE_FEATURE = REG_BASE_FEATURE[15:8];
  localparam logic [7:0] PAGE_MODEL = REG_BASE_MODEL[15:8];
  localparam logic [7:0] PAGE_DECISION = REG_BASE_DECISION[15:8];
  localparam logic [7:0] PAGE_ERROR = REG_BASE_ERROR[15:8];

  // Used part of the filter and type windows
  localparam logic [7:0] FILTER_USED = 8'h80;
  localparam logic [7:0] TYPE_USED = 8'h40;

  localparam int unsigned SYMBOL_VALID_BIT = 31;

  localparam logic [7:0] CMD_STATS_SNAPSHOT = 8'd1;
  localparam logic [7:0] CMD_HOST_CLEAR = 8'd2;
  localparam logic [7:0] CMD_HOST_READ = 8'd3;

  localparam logic [7:0] MODEL_CMD_WRITE = 8'd1;
  localparam logic [7:0] MODEL_CMD_READ = 8'd2;
  localparam logic [7:0] MODEL_CMD_VERIFY = 8'd3;

  localparam int unsigned IRQ_BITS = 6;
  localparam int unsigned IRQ_FAULT = 0;
  localparam int unsigned IRQ_OVERFLOW = 1;
  localparam int unsigned IRQ_GAP = 2;
  localparam int unsigned IRQ_RETIRED = 3;
  localparam int unsigned IRQ_VERIFY_DONE = 4;
  localparam int unsigned IRQ_INIT_DONE = 5;

  localparam int unsigned COUNTER_IDX_W = $clog2(COUNTERS);

  // ===========================================================================
  // Address decode
  // ===========================================================================

  function automatic decode_t decode(logic [7:0] page);
    decode_t result;
    result.target = TARGET_CLIENT;
    result.client = '0;
    unique casez (page)
      PAGE_GLOBAL:   result.target = TARGET_GLOBAL;
      PAGE_COUNTERS: result.target = TARGET_COUNTER;
      PAGE_FILTER:   result.client = CLIENT_W'(REG_CLIENT_PARSER);
      PAGE_SEQUENCE: result.client = CLIENT_W'(REG_CLIENT_FRAMER);
      PAGE_TYPE:     result.client = CLIENT_W'(REG_CLIENT_EXTRACTOR);
      8'b0000_10??:  result.client = CLIENT_W'(REG_CLIENT_EXTRACTOR);
      PAGE_CONTEXT:  result.client = CLIENT_W'(REG_CLIENT_CONTEXT);
      8'b0001_0???:  result.client = CLIENT_W'(REG_CLIENT_FEATURE);
      PAGE_FEATURE:  result.client = CLIENT_W'(REG_CLIENT_FEATURE);
      PAGE_MODEL:    result.client = CLIENT_W'(REG_CLIENT_MODEL);
      PAGE_DECISION: result.client = CLIENT_W'(REG_CLIENT_DECISION);
      PAGE_ERROR:    result.client = CLIENT_W'(REG_CLIENT_ERROR);
      default:       result.target = TARGET_NONE;
    endcase
    return result;
  endfunction

  // Unused addresses of the filter and type windows are answered here, so
  // that they never wait for the table's initialization.
  function automatic logic unused_address(logic [7:0] page, logic [7:0] offset);
    return ((page == PAGE_FILTER) && (offset >= FILTER_USED))
        || ((page == PAGE_TYPE) && (offset >= TYPE_USED));
  endfunction

  // Array registers of each window. The sequence state and error windows hold
  // none, and the context, model and decision windows keep plain registers
  // beside one array register each.
  function automatic logic read_reaches_array(logic [CLIENT_W-1:0] client, logic [7:0] offset);
    logic result;
    unique case (client)
      CLIENT_W'(REG_CLIENT_FRAMER), CLIENT_W'(REG_CLIENT_ERROR), CLIENT_W'(REG_CLIENT_MODEL):
      result = 1'b0;
      CLIENT_W'(REG_CLIENT_CONTEXT): result = (offset == OFF_SYMBOL_ENTRY);
      CLIENT_W'(REG_CLIENT_DECISION): result = (offset == OFF_THR_INSTR);
      default: result = 1'b1;
    endcase
    return result;
  endfunction

  // A write that its client refuses from the written value alone reaches no
  // array. The model store tells which of its commands it would perform.
  function automatic logic write_reaches_array(logic [CLIENT_W-1:0] client, logic [7:0] offset,
                                               logic [REG_DATA_W-1:0] data,
                                               model_open_t model_open);
    logic instr_refused;
    logic result;
    instr_refused = 32'(data[INSTR_W-1:0]) >= INSTRUMENTS;
    unique case (client)
      CLIENT_W'(REG_CLIENT_FRAMER), CLIENT_W'(REG_CLIENT_ERROR): result = 1'b0;
      CLIENT_W'(REG_CLIENT_CONTEXT):
      result = (offset == OFF_SYMBOL_ENTRY) && !(data[SYMBOL_VALID_BIT] && instr_refused);
      CLIENT_W'(REG_CLIENT_MODEL):
      result = (offset == OFF_MODEL_CMD) && (((data[7:0] == MODEL_CMD_WRITE) && model_open.write)
          || ((data[7:0] == MODEL_CMD_READ) && model_open.read)
          || ((data[7:0] == MODEL_CMD_VERIFY) && model_open.verify));
      CLIENT_W'(REG_CLIENT_DECISION): result = (offset == OFF_THR_INSTR) && !instr_refused;
      default: result = 1'b1;
    endcase
    return result;
  endfunction

  // Type, field, update program and feature program windows
  function automatic logic is_table(logic [7:0] page);
    return (page == PAGE_TYPE) || (page[7:2] == PAGES_FIELD) || (page[7:3] == PAGES_UPDATE)
        || (page == PAGE_FEATURE);
  endfunction

  // ===========================================================================
  // Channel holding registers
  // ===========================================================================

  logic                  aw_valid_q;
  logic [REG_ADDR_W-1:0] aw_addr_q;
  logic                  w_valid_q;
  logic [REG_DATA_W-1:0] w_data_q;
  logic [           3:0] w_strb_q;
  logic                  b_valid_q;
  logic [           1:0] b_resp_q;

  logic                  ar_valid_q;
  logic [REG_ADDR_W-1:0] ar_addr_q;
  logic                  r_valid_q;
  logic [           1:0] r_resp_q;
  logic [REG_DATA_W-1:0] r_data_q;

  logic                  aw_take;
  logic                  w_take;
  logic                  ar_take;
  logic                  b_done;
  logic                  r_done;

  // The synchronized reset gates the readies, so they are low in reset and
  // can be high in the first cycle after it.
  assign s_axil_awready_o = active_i && !aw_valid_q;
  assign s_axil_wready_o  = active_i && !w_valid_q;
  assign s_axil_arready_o = active_i && !ar_valid_q;
  assign s_axil_bvalid_o  = b_valid_q;
  assign s_axil_bresp_o   = b_resp_q;
  assign s_axil_rvalid_o  = r_valid_q;
  assign s_axil_rresp_o   = r_resp_q;
  assign s_axil_rdata_o   = r_data_q;

  assign aw_take          = s_axil_awvalid_i && s_axil_awready_o;
  assign w_take           = s_axil_wvalid_i && s_axil_wready_o;
  assign ar_take          = s_axil_arvalid_i && s_axil_arready_o;
  assign b_done           = b_valid_q && s_axil_bready_i;
  assign r_done           = r_valid_q && s_axil_rready_i;

  // ===========================================================================
  // Global state
  // ===========================================================================

  logic                            ctrl_enable_q;
  logic     [  IRQ_BITS-1:0]       irq_sticky_q;
  logic     [  IRQ_BITS-1:0]       irq_enable_q;
  logic     [REG_DATA_W-1:0]       command_arg_q;
  logic     [REG_DATA_W-1:0]       command_symbol_q;
  logic                            command_busy_q;
  logic                            host_op_valid_q;
  host_op_e                        host_op_kind_q;
  logic                            init_done_seen_q;
  logic                            irq_q;

  logic     [  COUNTERS-1:0][31:0] live_q;
  logic     [  COUNTERS-1:0][31:0] shadow_q;

  logic                            idle;
  logic     [  IRQ_BITS-1:0]       irq_status;
  logic     [  IRQ_BITS-1:0]       irq_set;

  assign idle                     = !ctrl_enable_q && !pipeline_busy_i;

  assign irq_set[IRQ_FAULT]       = 1'b0;
  assign irq_set[IRQ_OVERFLOW]    = fault_overflow_i;
  assign irq_set[IRQ_GAP]         = gap_event_i;
  assign irq_set[IRQ_RETIRED]     = retired_event_i;
  assign irq_set[IRQ_VERIFY_DONE] = verify_done_i;
  assign irq_set[IRQ_INIT_DONE]   = init_done_i && !init_done_seen_q;

  always_comb begin
    irq_status            = irq_sticky_q;
    irq_status[IRQ_FAULT] = fault_pending_i;
  end

  assign enable_o         = ctrl_enable_q;
  assign host_op_valid_o  = host_op_valid_q;
  assign host_op_o.op     = host_op_kind_q;
  assign host_op_o.symbol = command_symbol_q;
  assign irq_o            = irq_q;

  // ===========================================================================
  // Access engine
  // ===========================================================================

  // Reads and writes share one engine, so at most one client request is open.
  // The two directions alternate when both are waiting.
  engine_e                   engine_q;
  logic                      engine_write_q;
  logic     [  CLIENT_W-1:0] engine_client_q;
  logic                      prefer_read_q;
  reg_req_t                  request_q;

  logic                      write_pending;
  logic                      read_pending;
  logic                      write_waits;
  logic                      read_waits;
  logic                      start_write;
  logic                      start_read;
  logic                      client_done;
  reg_rsp_t                  client_rsp;

  decode_t                   write_decode;
  decode_t                   read_decode;
  logic     [           7:0] write_offset;
  logic     [           7:0] read_offset;
  logic                      write_refused;
  logic                      write_unused;
  logic                      read_unused;
  logic                      write_local_error;
  logic     [REG_DATA_W-1:0] read_local_data;
  logic                      write_global;
  logic                      snapshot;
  logic                      command_start;
  logic     [  IRQ_BITS-1:0] irq_clear;

  assign write_pending = aw_valid_q && w_valid_q && !b_valid_q && !write_waits;
  assign read_pending  = ar_valid_q && !r_valid_q && !read_waits;

  always_comb begin
    start_write = 1'b0;
    start_read  = 1'b0;
    if (engine_q == ENG_IDLE) begin
      if (write_pending && read_pending) begin
        start_read  = prefer_read_q;
        start_write = !prefer_read_q;
      end else begin
        start_read  = read_pending;
        start_write = write_pending;
      end
    end
  end

  assign write_decode = decode(aw_addr_q[15:8]);
  assign read_decode = decode(ar_addr_q[15:8]);
  assign write_offset = aw_addr_q[7:0];
  assign read_offset = ar_addr_q[7:0];

  assign client_rsp = reg_rsp_i[engine_client_q];
  assign client_done = (engine_q == ENG_CLIENT) && client_rsp.ready;

  // Write refusals checked before any client sees the request
  assign write_refused = (w_strb_q != 4'hF) || (aw_addr_q[1:0] != 2'b00) || (is_table(
    aw_addr_q[15:8]
  ) && !idle);

  assign write_unused = (write_decode.target == TARGET_CLIENT) && unused_address(
    aw_addr_q[15:8], write_offset
  );
  assign read_unused = (read_decode.target == TARGET_CLIENT) && unused_address(
    ar_addr_q[15:8], read_offset
  );

  // Accesses that reach an array, and the host state commands, wait for the
  // arrays to be initialized. Refused accesses are answered at once.
  assign write_waits = !init_done_i && (write_decode.target != TARGET_NONE) && !write_refused
                    && (((write_decode.target == TARGET_CLIENT) && !write_unused
                         && write_reaches_array(
    write_decode.client, write_offset, w_data_q, model_cmd_open_i
  )) || ((write_decode.target == TARGET_GLOBAL) && (write_offset == OFF_COMMAND) &&
         ((w_data_q[7:0] == CMD_HOST_CLEAR) || (w_data_q[7:0] == CMD_HOST_READ))));
  assign read_waits  = !init_done_i && (read_decode.target == TARGET_CLIENT) && !read_unused
                    && (ar_addr_q[1:0] == 2'b00) && read_reaches_array(
    read_decode.client, read_offset
  );

  // ===========================================================================
  // Local writes
  // ===========================================================================

  assign write_global = start_write && !write_refused && (write_decode.target == TARGET_GLOBAL);

  always_comb begin
    write_local_error = 1'b0;
    snapshot          = 1'b0;
    command_start     = 1'b0;
    irq_clear         = '0;
    unique case (write_offset)
      OFF_CTRL:        ;
      OFF_IRQ_STATUS:  irq_clear = w_data_q[IRQ_BITS-1:0];
      OFF_IRQ_ENABLE:  ;
      OFF_COMMAND_ARG: ;
      OFF_COMMAND: begin
        unique case (w_data_q[7:0])
          CMD_STATS_SNAPSHOT: snapshot = 1'b1;
          CMD_HOST_CLEAR, CMD_HOST_READ: begin
            write_local_error = command_busy_q;
            command_start     = !command_busy_q;
          end
          default:            write_local_error = 1'b1;
        endcase
      end
      default:         write_local_error = 1'b1;
    endcase
    irq_clear[IRQ_FAULT] = 1'b0;
    if (!write_global) begin
      snapshot      = 1'b0;
      command_start = 1'b0;
      irq_clear     = '0;
    end
  end

  // ===========================================================================
  // Local reads
  // ===========================================================================

  always_comb begin
    read_local_data = '0;
    if (read_decode.target == TARGET_COUNTER) begin
      if (32'(read_offset[7:2]) < COUNTERS) begin
        read_local_data = shadow_q[COUNTER_IDX_W'(read_offset[7:2])];
      end
    end else if (read_decode.target == TARGET_GLOBAL) begin
      unique case (read_offset)
        OFF_ID: read_local_data = ID_VALUE;
        OFF_VERSION: read_local_data = VERSION_VALUE;
        OFF_CTRL: read_local_data = {31'd0, ctrl_enable_q};
        OFF_STATUS: read_local_data = {29'd0, ctrl_enable_q && init_done_i, idle, init_done_i};
        OFF_IRQ_STATUS: read_local_data = 32'(irq_status);
        OFF_IRQ_ENABLE: read_local_data = 32'(irq_enable_q);
        OFF_COMMAND_ARG: read_local_data = command_arg_q;
        OFF_COMMAND_STATUS: read_local_data = {31'd0, command_busy_q};
        default: read_local_data = '0;
      endcase
    end
  end

  // ===========================================================================
  // Channel and engine registers
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q      <= 1'b0;
      aw_addr_q       <= '0;
      w_valid_q       <= 1'b0;
      w_data_q        <= '0;
      w_strb_q        <= '0;
      b_valid_q       <= 1'b0;
      b_resp_q        <= RESP_OKAY;
      ar_valid_q      <= 1'b0;
      ar_addr_q       <= '0;
      r_valid_q       <= 1'b0;
      r_resp_q        <= RESP_OKAY;
      r_data_q        <= '0;
      engine_q        <= ENG_IDLE;
      engine_write_q  <= 1'b0;
      engine_client_q <= '0;
      prefer_read_q   <= 1'b0;
      request_q       <= '0;
    end else begin
      // Address and data capture
      if (aw_take) begin
        aw_valid_q <= 1'b1;
        aw_addr_q  <= s_axil_awaddr_i;
      end
      if (w_take) begin
        w_valid_q <= 1'b1;
        w_data_q  <= s_axil_wdata_i;
        w_strb_q  <= s_axil_wstrb_i;
      end
      if (ar_take) begin
        ar_valid_q <= 1'b1;
        ar_addr_q  <= s_axil_araddr_i;
      end

      // Responses retire the outstanding access
      if (b_done) begin
        aw_valid_q <= 1'b0;
        w_valid_q  <= 1'b0;
        b_valid_q  <= 1'b0;
      end
      if (r_done) begin
        ar_valid_q <= 1'b0;
        r_valid_q  <= 1'b0;
      end

      // Write start
      if (start_write) begin
        prefer_read_q <= 1'b1;
        if (write_decode.target == TARGET_NONE) begin
          b_valid_q <= 1'b1;
          b_resp_q  <= RESP_DECERR;
        end else if (write_refused || write_unused || (write_decode.target == TARGET_COUNTER)) begin
          b_valid_q <= 1'b1;
          b_resp_q  <= RESP_SLVERR;
        end else if (write_decode.target == TARGET_GLOBAL) begin
          b_valid_q <= 1'b1;
          b_resp_q  <= write_local_error ? RESP_SLVERR : RESP_OKAY;
        end else begin
          engine_q        <= ENG_CLIENT;
          engine_write_q  <= 1'b1;
          engine_client_q <= write_decode.client;
          request_q.valid <= 1'b1;
          request_q.write <= 1'b1;
          request_q.addr  <= aw_addr_q;
          request_q.wdata <= w_data_q;
        end
      end

      // Read start
      if (start_read) begin
        prefer_read_q <= 1'b0;
        if (read_decode.target == TARGET_NONE) begin
          r_valid_q <= 1'b1;
          r_resp_q  <= RESP_DECERR;
          r_data_q  <= '0;
        end else if (ar_addr_q[1:0] != 2'b00) begin
          r_valid_q <= 1'b1;
          r_resp_q  <= RESP_SLVERR;
          r_data_q  <= '0;
        end else if ((read_decode.target != TARGET_CLIENT) || read_unused) begin
          r_valid_q <= 1'b1;
          r_resp_q  <= RESP_OKAY;
          r_data_q  <= read_local_data;
        end else begin
          engine_q        <= ENG_CLIENT;
          engine_write_q  <= 1'b0;
          engine_client_q <= read_decode.client;
          request_q.valid <= 1'b1;
          request_q.write <= 1'b0;
          request_q.addr  <= ar_addr_q;
          request_q.wdata <= '0;
        end
      end

      // Client answer
      if (client_done) begin
        engine_q        <= ENG_IDLE;
        request_q.valid <= 1'b0;
        if (engine_write_q) begin
          b_valid_q <= 1'b1;
          b_resp_q  <= client_rsp.error ? RESP_SLVERR : RESP_OKAY;
        end else begin
          r_valid_q <= 1'b1;
          r_resp_q  <= client_rsp.error ? RESP_SLVERR : RESP_OKAY;
          r_data_q  <= client_rsp.rdata;
        end
      end
    end
  end

  logic [REG_CLIENTS-1:0] request_valid;

  always_comb begin
    reg_req_o = '0;
    for (int unsigned c = 0; c < REG_CLIENTS; c++) begin
      if ((engine_q == ENG_CLIENT) && (32'(engine_client_q) == c)) begin
        reg_req_o[c] = request_q;
      end
      request_valid[c] = reg_req_o[c].valid;
    end
  end

  // ===========================================================================
  // Global registers
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_enable_q    <= 1'b0;
      irq_sticky_q     <= '0;
      irq_enable_q     <= '0;
      command_arg_q    <= '0;
      command_symbol_q <= '0;
      command_busy_q   <= 1'b0;
      host_op_valid_q  <= 1'b0;
      host_op_kind_q   <= HOST_OP_NONE;
      init_done_seen_q <= 1'b0;
      irq_q            <= 1'b0;
    end else begin
      init_done_seen_q <= init_done_i;
      irq_q            <= |(irq_status & irq_enable_q);

      // Event bits win over a clear in the same cycle
      irq_sticky_q     <= (irq_sticky_q & ~irq_clear) | irq_set;

      if (write_global && (write_offset == OFF_CTRL)) begin
        ctrl_enable_q <= w_data_q[0];
      end
      if (write_global && (write_offset == OFF_IRQ_ENABLE)) begin
        irq_enable_q <= w_data_q[IRQ_BITS-1:0];
      end
      if (write_global && (write_offset == OFF_COMMAND_ARG)) begin
        command_arg_q <= w_data_q;
      end

      // Host state operation
      if (host_op_valid_q && host_op_ready_i) begin
        host_op_valid_q <= 1'b0;
      end
      if (host_op_done_i) begin
        command_busy_q <= 1'b0;
      end

      // The symbol is copied at the command, because COMMAND_ARG may change
      // while the operation waits behind a packet
      if (command_start) begin
        command_busy_q   <= 1'b1;
        host_op_valid_q  <= 1'b1;
        host_op_kind_q   <= (w_data_q[7:0] == CMD_HOST_CLEAR) ? HOST_OP_CLEAR : HOST_OP_READ;
        command_symbol_q <= command_arg_q;
      end
    end
  end

  // ===========================================================================
  // Counters
  // ===========================================================================

  // The shadow copy takes the live values before this cycle's increments.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q   <= '0;
      shadow_q <= '0;
    end else begin
      for (int unsigned i = 0; i < COUNTERS; i++) begin
        if (count_inc_i[i] || (i == 32'(CNT_HOST_OPS) && host_op_valid_q && host_op_ready_i)) begin
          live_q[i] <= live_q[i] + 32'd1;
        end
      end
      if (snapshot) begin
        shadow_q <= live_q;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SGB_ASSERT(bvalid_stable, s_axil_bvalid_o && !s_axil_bready_i |=> s_axil_bvalid_o && $stable
                             (s_axil_bresp_o))
  `SGB_ASSERT(rvalid_stable, s_axil_rvalid_o && !s_axil_rready_i |=> s_axil_rvalid_o && $stable
                             (s_axil_rresp_o) && $stable(s_axil_rdata_o))
  `SGB_ASSERT(bvalid_after_aw_w, s_axil_bvalid_o |-> aw_valid_q && w_valid_q)
  `SGB_ASSERT(rvalid_after_ar, s_axil_rvalid_o |-> ar_valid_q)
  `SGB_ASSERT(request_held, reg_req_o[engine_client_q].valid && !client_rsp.ready |=> $stable
                            (request_q) && (engine_q == ENG_CLIENT))
  `SGB_ASSERT(one_request_open, $onehot0(request_valid))
  `SGB_ASSERT(host_op_held, host_op_valid_o && !host_op_ready_i |=> host_op_valid_o && $stable
                            (host_op_o))
  `SGB_ASSERT(host_op_done_when_busy, host_op_done_i |-> command_busy_q)
  `SGB_ASSERT(host_op_valid_implies_busy, host_op_valid_o |-> command_busy_q)
  `SGB_ASSERT(no_unsolicited_ready, (engine_q == ENG_IDLE) |-> !reg_rsp_i[engine_client_q].ready)
  `SGB_ASSERT_KNOWN(awready_known, s_axil_awready_o)
  `SGB_ASSERT_KNOWN(wready_known, s_axil_wready_o)
  `SGB_ASSERT_KNOWN(arready_known, s_axil_arready_o)
  `SGB_ASSERT_KNOWN(bvalid_known, s_axil_bvalid_o)
  `SGB_ASSERT_KNOWN(rvalid_known, s_axil_rvalid_o)
  `SGB_ASSERT_KNOWN(irq_known, irq_o)

  // Protection bits carry no meaning
  logic unused_inputs;
  assign unused_inputs = ^{s_axil_awprot_i, s_axil_arprot_i};

endmodule
