// =============================================================================
// sgb_context_state.sv : state RAM with SECDED, init and scrub
// =============================================================================

module sgb_context_state
  import sgb_pkg::*;
  import sgb_context_pkg::*;
#(
  parameter  int unsigned INSTRUMENTS = 1024,
  localparam int unsigned ROW_ADDR_W  = (INSTRUMENTS > 1) ? $clog2(INSTRUMENTS) : 1
) (
  input logic clk_i,
  input logic rst_ni,

  // Lookup read, always granted once initialized, with the row in the next
  // cycle. Only the first read of a lookup is checked, so a retry reports
  // nothing again.
  input  logic                      read_i,
  input  logic                      read_check_i,
  input  logic     [ROW_ADDR_W-1:0] read_index_i,
  input  pkt_id_t                   read_pkt_id_i,
  input  logic                      hold_i,
  output context_t                  row_ctx_o,
  output logic                      row_poison_o,
  output logic                      row_ue_o,

  // Commit drain
  input  logic                      write_i,
  input  logic     [ROW_ADDR_W-1:0] write_index_i,
  input  context_t                  write_ctx_i,
  input  logic                      write_poison_i,
  output logic                      write_grant_o,

  input  scrub_cfg_t                    scrub_cfg_i,
  input  ecc_inject_t                   ecc_inject_i,
  output logic                          inject_done_o,
  output logic                          init_done_o,
  output logic                          scrub_wrap_o,
  output logic        [ECC_COUNT_W-1:0] ce_count_o,
  output logic        [ECC_COUNT_W-1:0] ue_count_o,
  output fault_t                        fault_o
);

  `include "sgb_assert.svh"

  // ===========================================================================
  // Initialization
  // ===========================================================================

  logic                  init_done;
  logic [ROW_ADDR_W-1:0] init_index;

  sgb_context_init #(
    .DEPTH(INSTRUMENTS)
  ) u_init (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .index_o(init_index),
    .done_o (init_done)
  );

  assign init_done_o = init_done;

  // ===========================================================================
  // Port selection
  // ===========================================================================

  logic                       fix_valid_q;
  logic     [ ROW_ADDR_W-1:0] fix_index_q;
  context_t                   fix_ctx_q;
  logic                       fix_poison_q;

  logic                       fix_go;
  logic                       write_go;
  logic                       scrub_idle;
  logic                       scrub_req;
  logic     [ ROW_ADDR_W-1:0] scrub_index;

  logic                       ram_req;
  logic                       ram_we;
  logic     [ ROW_ADDR_W-1:0] ram_addr;
  context_t                   ram_wctx;
  logic                       ram_wpoison;
  logic     [      ROW_W-1:0] ram_wrow;
  logic     [      ROW_W-1:0] ram_wrow_injected;
  logic     [WORD_CODE_W-1:0] ram_word0_injected;
  logic     [      ROW_W-1:0] ram_rrow;

  assign fix_go        = init_done && !read_i && fix_valid_q;
  assign write_go      = init_done && !read_i && !fix_valid_q && write_i;
  assign scrub_idle    = init_done && !read_i && !fix_valid_q && !write_i && !hold_i;

  assign write_grant_o = write_go;

  sgb_scrub_walker #(
    .DEPTH(INSTRUMENTS)
  ) u_scrub (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .cfg_i (scrub_cfg_i),
    .idle_i(scrub_idle),
    .req_o (scrub_req),
    .addr_o(scrub_index),
    .wrap_o(scrub_wrap_o)
  );

  always_comb begin
    ram_req     = 1'b0;
    ram_we      = 1'b0;
    ram_addr    = read_index_i;
    ram_wctx    = '0;
    ram_wpoison = 1'b0;
    if (!init_done) begin
      ram_req  = 1'b1;
      ram_we   = 1'b1;
      ram_addr = init_index;
    end else if (read_i) begin
      ram_req = 1'b1;
    end else if (fix_go) begin
      ram_req     = 1'b1;
      ram_we      = 1'b1;
      ram_addr    = fix_index_q;
      ram_wctx    = fix_ctx_q;
      ram_wpoison = fix_poison_q;
    end else if (write_go) begin
      ram_req     = 1'b1;
      ram_we      = 1'b1;
      ram_addr    = write_index_i;
      ram_wctx    = write_ctx_i;
      ram_wpoison = write_poison_i;
    end else if (scrub_req) begin
      ram_req  = 1'b1;
      ram_addr = scrub_index;
    end
  end

  sgb_context_row_enc u_enc (
    .ctx_i   (ram_wctx),
    .poison_i(ram_wpoison),
    .row_o   (ram_wrow)
  );

  // Injection flips bits of the word 0 codeword only, and initialization
  // writes take it too
  sgb_ecc_inject #(
    .CODE_W(WORD_CODE_W),
    .ARRAY (ARR_STATE)
  ) u_inject (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .inject_i(ecc_inject_i),
    .write_i (ram_req && ram_we),
    .code_i  (ram_wrow[WORD_CODE_W-1:0]),
    .code_o  (ram_word0_injected),
    .done_o  (inject_done_o)
  );

  assign ram_wrow_injected = {ram_wrow[ROW_W-1:WORD_CODE_W], ram_word0_injected};

  sgb_ram_1rw #(
    .WIDTH(ROW_W),
    .DEPTH(INSTRUMENTS)
  ) u_ram (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .req_i  (ram_req),
    .we_i   (ram_we),
    .addr_i (ram_addr),
    .wdata_i(ram_wrow_injected),
    .rdata_o(ram_rrow)
  );

  // ===========================================================================
  // Read check
  // ===========================================================================

  read_source_e                     read_source_q;
  logic         [   ROW_ADDR_W-1:0] read_index_q;
  pkt_id_t                          read_pkt_id_q;
  logic                             read_ce;
  logic                             read_ue;
  logic         [ROW_CODEWORDS-1:0] word_ce;
  logic         [ROW_CODEWORDS-1:0] word_ue;
  logic                             fix_capture;
  logic                             fix_cancel;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_source_q <= READ_NONE;
      read_index_q  <= '0;
      read_pkt_id_q <= '0;
    end else begin
      read_source_q <= READ_NONE;
      if (init_done && ram_req && !ram_we) begin
        read_index_q  <= ram_addr;
        read_pkt_id_q <= read_i ? read_pkt_id_i : '0;
        if (!read_i) begin
          read_source_q <= READ_SCRUB;
        end else if (read_check_i) begin
          read_source_q <= READ_LOOKUP;
        end
      end
    end
  end

  sgb_context_row_dec u_dec (
    .row_i    (ram_rrow),
    .ctx_o    (row_ctx_o),
    .poison_o (row_poison_o),
    .ce_o     (read_ce),
    .ue_o     (read_ue),
    .word_ce_o(word_ce),
    .word_ue_o(word_ue)
  );

  assign row_ue_o = read_ue;

  // ===========================================================================
  // Corrected write-back and poisoned rewrite
  // ===========================================================================

  // A drain write to the row after its read cancels the pending write-back.
  // An uncorrectable row is rewritten empty and poisoned, so it reads stale
  // until a snapshot or host clear replaces it.
  assign fix_cancel  = write_go
                    && ((fix_valid_q && write_index_i == fix_index_q)
                     || (read_source_q != READ_NONE && write_index_i == read_index_q));
  assign fix_capture = read_source_q != READ_NONE && (read_ce || read_ue) && !fix_valid_q
                    && !(write_go && write_index_i == read_index_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fix_valid_q  <= 1'b0;
      fix_index_q  <= '0;
      fix_poison_q <= 1'b0;
    end else if (fix_capture) begin
      fix_valid_q  <= 1'b1;
      fix_index_q  <= read_index_q;
      fix_poison_q <= read_ue || row_poison_o;
    end else if (fix_go || fix_cancel) begin
      fix_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fix_capture) begin
      fix_ctx_q <= read_ue ? '0 : row_ctx_o;
    end
  end

  // ===========================================================================
  // Events
  // ===========================================================================

  assign ce_count_o = (read_source_q != READ_NONE) ? codeword_count(word_ce) : '0;
  assign ue_count_o = (read_source_q != READ_NONE) ? codeword_count(word_ue) : '0;

  always_comb begin
    fault_o = '0;
    if (read_source_q != READ_NONE && (read_ce || read_ue)) begin
      fault_o.valid  = 1'b1;
      fault_o.code   = read_ue ? FAULT_ECC_UNCORRECTED : FAULT_ECC_CORRECTED;
      fault_o.array  = FAULT_ARRAY_W'(ARR_STATE);
      fault_o.index  = FAULT_INDEX_W'(read_index_q);
      fault_o.pkt_id = read_pkt_id_q;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SGB_ASSERT(read_after_init, read_i |-> init_done)
  `SGB_ASSERT(no_read_while_held, hold_i |-> !read_i)
  `SGB_ASSERT_KNOWN(read_known, read_i)
  `SGB_ASSERT_KNOWN(write_known, write_i)

endmodule
