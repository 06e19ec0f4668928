// =============================================================================
// sgb_feature_update_ram.sv : update program rows in RAM
// =============================================================================

module sgb_feature_update_ram
  import sgb_pkg::*;
  import sgb_feature_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input  logic                     row_request_i,
  input  logic        [TYPE_W-1:0] row_type_i,
  output logic                     row_ready_o,
  output logic        [TYPE_W-1:0] row_type_o,
  output update_row_t              row_o,
  input  logic                     take_i,

  input logic                         wb_pending_i,
  input logic       [     TYPE_W-1:0] wb_type_i,
  input pick_e                        wb_pick_i,
  input logic       [    FIELD_W-1:0] wb_word_i,
  input logic       [STATE_WORDS-1:0] wb_ctrl_ce_i,
  input logic       [STATE_WORDS-1:0] wb_coef_ce_i,
  input ctrl_code_t [STATE_WORDS-1:0] wb_ctrl_code_i,
  input coef_code_t [STATE_WORDS-1:0] wb_coef_code_i,

  input  logic                           host_request_i,
  input  reg_req_t                       reg_req_i,
  input  scrub_cfg_t                     scrub_cfg_i,
  output logic                           scrub_wrap_o,
  output logic                           check_o,
  output logic                           check_host_o,
  output logic                           check_write_o,
  output logic                           check_coef_o,
  output logic         [ENTRY_IDX_W-1:0] check_entry_o,
  output update_ctrl_t                   ctrl_data_o,
  output logic                           ctrl_ce_o,
  output logic                           ctrl_ue_o,
  output update_coef_t                   coef_data_o,
  output logic                           coef_ce_o,
  output logic                           coef_ue_o,

  input  ecc_inject_t ecc_inject_i,
  output logic        inject_done_o,
  output logic        init_done_o
);

  `include "sgb_assert.svh"

  // ===========================================================================
  // RAM
  // ===========================================================================

  // The RAM wrapper keeps arrays shallower than its smallest macro in flops, so
  // the update RAM is declared with 32 rows and rows TYPES and up are never used.
  localparam int unsigned RAM_ROWS = 32;
  localparam int unsigned RAM_ADDR_W = $clog2(RAM_ROWS);
  localparam int unsigned UPD_ADDR_W = $clog2(UPDATE_WORDS);

  logic                         ram_req;
  logic                         ram_we;
  logic        [RAM_ADDR_W-1:0] ram_addr;
  update_row_t                  ram_wdata;
  update_row_t                  ram_rdata;

  sgb_ram_1rw #(
    .WIDTH($bits(update_row_t)),
    .DEPTH(RAM_ROWS)
  ) u_ram (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .req_i  (ram_req),
    .we_i   (ram_we),
    .addr_i (ram_addr),
    .wdata_i(ram_wdata),
    .rdata_o(ram_rdata)
  );

  // ===========================================================================
  // Initialization
  // ===========================================================================

  logic              init_done_q;
  logic [TYPE_W-1:0] init_row_q;
  logic              init_write;

  assign init_write  = !init_done_q;
  assign init_done_o = init_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
      init_row_q  <= '0;
    end else if (init_write) begin
      init_row_q <= init_row_q + 1'b1;
      if (init_row_q == TYPE_W'(TYPES - 1)) begin
        init_done_q <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Port schedule
  // ===========================================================================

  // The row of the response waiting at the feature unit is read ahead of its
  // item and held until the item is taken. A host access or scrub reads a row
  // and writes it back in the next cycle, and runs only while no row is held,
  // so a held row always matches the RAM. After a take it goes ahead of the
  // next row read, which the item spacing hides.
  logic                   wb_update;
  logic                   check_q;
  logic                   row_loaded_q;
  logic                   row_capture_q;
  logic [     TYPE_W-1:0] row_type_q;
  logic                   after_take_q;
  logic                   port_free;
  logic                   rmw_first;
  logic                   host_start;
  logic                   scrub_req;
  logic [ UPD_ADDR_W-1:0] scrub_addr;
  logic                   rmw_start;
  logic                   row_read;
  logic [ENTRY_IDX_W-1:0] rmw_entry;
  logic                   rmw_coef;

  assign wb_update  = wb_pending_i && (wb_pick_i != PICK_NONE);
  assign port_free  = init_done_q && !row_loaded_q && !wb_pending_i && !check_q;
  assign rmw_first  = after_take_q || !row_request_i;
  assign host_start = host_request_i && port_free && rmw_first;
  assign rmw_start  = host_start || scrub_req;
  assign row_read   = row_request_i && port_free && !rmw_start;

  assign rmw_entry  = host_start ? reg_req_i.addr[UPD_ADDR_W+1:3] : scrub_addr[UPD_ADDR_W-1:1];
  assign rmw_coef   = host_start ? reg_req_i.addr[2] : scrub_addr[0];

  sgb_scrub_walker #(
    .DEPTH(UPDATE_WORDS)
  ) u_scrub (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .cfg_i (scrub_cfg_i),
    .idle_i(port_free && rmw_first && !host_request_i),
    .req_o (scrub_req),
    .addr_o(scrub_addr),
    .wrap_o(scrub_wrap_o)
  );

  // ===========================================================================
  // Row of the next message
  // ===========================================================================

  update_row_t row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_loaded_q  <= 1'b0;
      row_capture_q <= 1'b0;
      row_type_q    <= '0;
      after_take_q  <= 1'b0;
    end else begin
      row_capture_q <= row_read;
      if (row_read) begin
        row_loaded_q <= 1'b1;
        row_type_q   <= row_type_i;
      end else if (take_i) begin
        row_loaded_q <= 1'b0;
      end
      if (take_i) begin
        after_take_q <= 1'b1;
      end else if (row_read || rmw_start) begin
        after_take_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (row_capture_q) begin
      row_q <= ram_rdata;
    end
  end

  // The row can be used straight from the RAM in the cycle after its read
  assign row_o       = row_capture_q ? ram_rdata : row_q;
  assign row_ready_o = row_loaded_q;
  assign row_type_o  = row_type_q;

  // ===========================================================================
  // Read-modify-write
  // ===========================================================================

  logic                   check_host_q;
  logic                   check_write_q;
  logic                   check_coef_q;
  logic [ENTRY_IDX_W-1:0] check_entry_q;
  logic [ REG_DATA_W-1:0] host_wdata_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_q       <= 1'b0;
      check_host_q  <= 1'b0;
      check_write_q <= 1'b0;
      check_coef_q  <= 1'b0;
      check_entry_q <= '0;
    end else begin
      check_q <= rmw_start;
      if (rmw_start) begin
        check_host_q  <= host_start;
        check_write_q <= host_start && reg_req_i.write;
        check_coef_q  <= rmw_coef;
        check_entry_q <= rmw_entry;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rmw_start) begin
      host_wdata_q <= reg_req_i.wdata;
    end
  end

  assign check_o       = check_q;
  assign check_host_o  = check_host_q;
  assign check_write_o = check_write_q;
  assign check_coef_o  = check_coef_q;
  assign check_entry_o = check_entry_q;

  entry_code_t  port_code;
  update_ctrl_t ctrl_port_data;
  update_coef_t coef_port_data;
  logic         ctrl_port_ce;
  logic         coef_port_ce;

  assign port_code = ram_rdata[check_entry_q[WORD_IDX_W-1:0]];

  sgb_secded_dec #(
    .DATA_W(UPDATE_CTRL_W)
  ) u_ctrl_dec (
    .code_i(port_code.ctrl),
    .data_o(ctrl_port_data),
    .ce_o  (ctrl_port_ce),
    .ue_o  (ctrl_ue_o)
  );

  sgb_secded_dec #(
    .DATA_W(UPDATE_COEF_W)
  ) u_coef_dec (
    .code_i(port_code.coef),
    .data_o(coef_port_data),
    .ce_o  (coef_port_ce),
    .ue_o  (coef_ue_o)
  );

  assign ctrl_data_o = ctrl_port_data;
  assign coef_data_o = coef_port_data;
  assign ctrl_ce_o   = ctrl_port_ce;
  assign coef_ce_o   = coef_port_ce;

  // A host read or the scrub writes back a corrected word, a host write its data
  logic         ctrl_checked;
  logic         coef_checked;
  logic         ctrl_fix;
  logic         coef_fix;
  logic         ctrl_host_write;
  logic         coef_host_write;
  logic         ctrl_write;
  logic         coef_write;
  update_ctrl_t ctrl_port_wdata;
  update_coef_t coef_port_wdata;
  ctrl_code_t   ctrl_port_code;
  coef_code_t   coef_port_code;

  assign ctrl_checked    = check_q && !check_write_q && !check_coef_q;
  assign coef_checked    = check_q && !check_write_q && check_coef_q;
  assign ctrl_fix        = ctrl_checked && ctrl_port_ce;
  assign coef_fix        = coef_checked && coef_port_ce;
  assign ctrl_host_write = check_q && check_write_q && !check_coef_q;
  assign coef_host_write = check_q && check_write_q && check_coef_q;
  assign ctrl_write      = ctrl_host_write || ctrl_fix;
  assign coef_write      = coef_host_write || coef_fix;

  always_comb begin
    ctrl_port_wdata = ctrl_port_data;
    coef_port_wdata = coef_port_data;
    if (check_write_q) begin
      ctrl_port_wdata.src = host_wdata_q[7:4];
      ctrl_port_wdata.op  = update_op_e'(host_wdata_q[2:0]);
      coef_port_wdata     = host_wdata_q;
    end
  end

  sgb_secded_enc #(
    .DATA_W(UPDATE_CTRL_W)
  ) u_ctrl_enc (
    .data_i(ctrl_port_wdata),
    .code_o(ctrl_port_code)
  );

  sgb_secded_enc #(
    .DATA_W(UPDATE_COEF_W)
  ) u_coef_enc (
    .data_i(coef_port_wdata),
    .code_o(coef_port_code)
  );

  // ===========================================================================
  // Error injection
  // ===========================================================================

  // One codeword of every row write passes the injection: the word written by
  // the host or fixed by the scrub, the lowest corrected word of a write-back,
  // or the first control word of an initialization row. The two formats share
  // one arming, so the first flip masks the other.
  logic                         ctrl_insert;
  logic                         coef_insert;
  logic        [WORD_IDX_W-1:0] insert_word;
  ctrl_code_t                   ctrl_insert_code;
  coef_code_t                   coef_insert_code;
  ctrl_code_t                   ctrl_inject_code;
  coef_code_t                   coef_inject_code;
  logic                         ctrl_inject_done;
  logic                         coef_inject_done;
  logic                         inject_used_q;
  ecc_inject_t                  inject;

  assign ctrl_insert = init_write || (wb_update && (wb_pick_i == PICK_CTRL)) || ctrl_write;
  assign coef_insert = (wb_update && (wb_pick_i == PICK_COEF)) || coef_write;

  always_comb begin
    if (init_write) begin
      insert_word      = '0;
      ctrl_insert_code = '0;
      coef_insert_code = '0;
    end else if (wb_pending_i) begin
      insert_word      = wb_word_i;
      ctrl_insert_code = wb_ctrl_code_i[wb_word_i];
      coef_insert_code = wb_coef_code_i[wb_word_i];
    end else begin
      insert_word      = check_entry_q[WORD_IDX_W-1:0];
      ctrl_insert_code = ctrl_port_code;
      coef_insert_code = coef_port_code;
    end
  end

  always_comb begin
    inject     = ecc_inject_i;
    inject.arm = ecc_inject_i.arm && !inject_used_q && !ctrl_inject_done && !coef_inject_done;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inject_used_q <= 1'b0;
    end else if (!ecc_inject_i.arm) begin
      inject_used_q <= 1'b0;
    end else if (ctrl_inject_done || coef_inject_done) begin
      inject_used_q <= 1'b1;
    end
  end

  sgb_ecc_inject #(
    .CODE_W(CTRL_CODE_W),
    .ARRAY (ARR_UPDATE)
  ) u_ctrl_inject (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .inject_i(inject),
    .write_i (ctrl_insert),
    .code_i  (ctrl_insert_code),
    .code_o  (ctrl_inject_code),
    .done_o  (ctrl_inject_done)
  );

  sgb_ecc_inject #(
    .CODE_W(COEF_CODE_W),
    .ARRAY (ARR_UPDATE)
  ) u_coef_inject (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .inject_i(inject),
    .write_i (coef_insert),
    .code_i  (coef_insert_code),
    .code_o  (coef_inject_code),
    .done_o  (coef_inject_done)
  );

  assign inject_done_o = ctrl_inject_done || coef_inject_done;

  // ===========================================================================
  // Port
  // ===========================================================================

  // A write-back writes its corrected words into the row as it was used. The
  // row register still holds that row, because no row is read before the
  // write-back.
  update_row_t wb_row;
  update_row_t row_base;

  always_comb begin
    for (int unsigned w = 0; w < STATE_WORDS; w++) begin
      wb_row[w].ctrl = wb_ctrl_ce_i[w] ? wb_ctrl_code_i[w] : row_q[w].ctrl;
      wb_row[w].coef = wb_coef_ce_i[w] ? wb_coef_code_i[w] : row_q[w].coef;
    end
  end

  always_comb begin
    ram_req  = 1'b0;
    ram_we   = 1'b0;
    ram_addr = '0;
    row_base = ram_rdata;
    if (init_write) begin
      ram_req  = 1'b1;
      ram_we   = 1'b1;
      ram_addr = RAM_ADDR_W'(init_row_q);
      row_base = '0;
    end else if (wb_update) begin
      ram_req  = 1'b1;
      ram_we   = 1'b1;
      ram_addr = RAM_ADDR_W'(wb_type_i);
      row_base = wb_row;
    end else if (check_q) begin
      ram_req  = ctrl_write || coef_write;
      ram_we   = 1'b1;
      ram_addr = RAM_ADDR_W'(check_entry_q[ENTRY_IDX_W-1:WORD_IDX_W]);
    end else if (rmw_start) begin
      ram_req  = 1'b1;
      ram_addr = RAM_ADDR_W'(rmw_entry[ENTRY_IDX_W-1:WORD_IDX_W]);
    end else if (row_read) begin
      ram_req  = 1'b1;
      ram_addr = RAM_ADDR_W'(row_type_i);
    end
  end

  always_comb begin
    ram_wdata = row_base;
    if (ctrl_insert) begin
      ram_wdata[insert_word].ctrl = ctrl_inject_code;
    end
    if (coef_insert) begin
      ram_wdata[insert_word].coef = coef_inject_code;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SGB_ASSERT(one_port_user, $onehot0({init_write, wb_update, check_q, rmw_start, row_read}))
  `SGB_ASSERT(take_needs_row, take_i |-> row_loaded_q && (row_type_q == row_type_i))
  `SGB_ASSERT(no_write_under_row, ram_req && ram_we |-> !row_loaded_q)
  `SGB_ASSERT(row_read_when_free, row_read |-> !row_loaded_q && !take_i)
  `SGB_ASSERT(scrub_when_free, scrub_req |-> port_free && !take_i)
  `SGB_ASSERT(no_take_at_check, check_q |-> !take_i)
  `SGB_ASSERT(no_take_at_write_back, wb_pending_i |-> !take_i)
  `SGB_ASSERT(one_port_write, $onehot0({ctrl_write, coef_write}))
  `SGB_ASSERT(one_insert, !(ctrl_insert && coef_insert))
  `SGB_ASSERT(write_back_row_held, wb_update |-> !row_capture_q)
  `SGB_ASSERT(host_request_valid, host_request_i |-> reg_req_i.valid)
  `SGB_ASSERT_KNOWN(take_known, take_i)
  `SGB_ASSERT_KNOWN(row_request_known, row_request_i)
  `SGB_ASSERT_KNOWN(host_request_known, host_request_i)

endmodule
