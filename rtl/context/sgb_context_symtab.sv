// =============================================================================
// sgb_context_symtab.sv : symbol table with SECDED, init and scrub
// =============================================================================

module sgb_context_symtab
  import sgb_pkg::*;
  import sgb_context_pkg::*;
#(
  parameter  int unsigned SYMTAB_DEPTH = SYMBOLS,
  localparam int unsigned TABLE_ADDR_W = (SYMTAB_DEPTH > 1) ? $clog2(SYMTAB_DEPTH) : 1
) (
  input logic clk_i,
  input logic rst_ni,

  // Lookup read, always granted once initialized
  input  logic                          lookup_i,
  input  logic       [SYMBOL_IDX_W-1:0] lookup_index_i,
  input  pkt_id_t                       lookup_pkt_id_i,
  output sym_entry_t                    entry_o,
  output logic                          entry_ue_o,

  // Host access, held until done
  input  logic                          host_write_i,
  input  logic                          host_read_i,
  input  logic       [SYMBOL_IDX_W-1:0] host_index_i,
  input  sym_entry_t                    host_wdata_i,
  output logic                          host_done_o,
  output sym_entry_t                    host_rdata_o,

  input  scrub_cfg_t  scrub_cfg_i,
  input  ecc_inject_t ecc_inject_i,
  output logic        inject_done_o,
  output logic        init_done_o,
  output logic        scrub_wrap_o,
  output fault_t      fault_o
);

  `include "sgb_assert.svh"

  // ===========================================================================
  // Initialization
  // ===========================================================================

  logic                    init_done;
  logic [TABLE_ADDR_W-1:0] init_index;

  sgb_context_init #(
    .DEPTH(SYMTAB_DEPTH)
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

  logic                            fix_valid_q;
  logic         [SYMBOL_IDX_W-1:0] fix_index_q;
  sym_entry_t                      fix_data_q;

  logic                            host_pending_q;
  logic                            host_go;
  logic                            fix_go;
  logic                            scrub_idle;
  logic                            scrub_req;
  logic         [TABLE_ADDR_W-1:0] scrub_index;

  logic                            ram_req;
  logic                            ram_we;
  logic         [SYMBOL_IDX_W-1:0] ram_addr;
  sym_entry_t                      ram_wentry;
  logic         [  SYM_CODE_W-1:0] ram_wcode;
  logic         [  SYM_CODE_W-1:0] ram_wcode_injected;
  logic         [  SYM_CODE_W-1:0] ram_rcode;

  read_source_e                    read_source_q;
  logic         [SYMBOL_IDX_W-1:0] read_index_q;
  pkt_id_t                         read_pkt_id_q;

  assign fix_go = init_done && !lookup_i && fix_valid_q;
  assign host_go    = init_done && !lookup_i && !fix_valid_q
                   && (host_write_i || host_read_i) && !host_pending_q;
  assign scrub_idle = init_done && !lookup_i && !fix_valid_q
                   && !((host_write_i || host_read_i) && !host_pending_q);

  sgb_scrub_walker #(
    .DEPTH(SYMTAB_DEPTH)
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
    ram_req    = 1'b0;
    ram_we     = 1'b0;
    ram_addr   = lookup_index_i;
    ram_wentry = '0;
    if (!init_done) begin
      ram_req  = 1'b1;
      ram_we   = 1'b1;
      ram_addr = SYMBOL_IDX_W'(init_index);
    end else if (lookup_i) begin
      ram_req = 1'b1;
    end else if (fix_go) begin
      ram_req    = 1'b1;
      ram_we     = 1'b1;
      ram_addr   = fix_index_q;
      ram_wentry = fix_data_q;
    end else if (host_go) begin
      ram_req    = 1'b1;
      ram_we     = host_write_i;
      ram_addr   = host_index_i;
      ram_wentry = host_wdata_i;
    end else if (scrub_req) begin
      ram_req  = 1'b1;
      ram_addr = SYMBOL_IDX_W'(scrub_index);
    end
  end

  sgb_secded_enc #(
    .DATA_W(SYM_ENTRY_W)
  ) u_enc (
    .data_i(ram_wentry),
    .code_o(ram_wcode)
  );

  // Initialization writes take an armed injection too
  sgb_ecc_inject #(
    .CODE_W(SYM_CODE_W),
    .ARRAY (ARR_SYMBOL)
  ) u_inject (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .inject_i(ecc_inject_i),
    .write_i (ram_req && ram_we),
    .code_i  (ram_wcode),
    .code_o  (ram_wcode_injected),
    .done_o  (inject_done_o)
  );

  sgb_ram_1rw #(
    .WIDTH(SYM_CODE_W),
    .DEPTH(SYMTAB_DEPTH)
  ) u_ram (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .req_i  (ram_req),
    .we_i   (ram_we),
    .addr_i (ram_addr[TABLE_ADDR_W-1:0]),
    .wdata_i(ram_wcode_injected),
    .rdata_o(ram_rcode)
  );

  // ===========================================================================
  // Read check
  // ===========================================================================

  sym_entry_t read_entry;
  logic       read_ce;
  logic       read_ue;
  logic       fix_cancel;
  logic       fix_capture;

  sgb_secded_dec #(
    .DATA_W(SYM_ENTRY_W)
  ) u_dec (
    .code_i(ram_rcode),
    .data_o(read_entry),
    .ce_o  (read_ce),
    .ue_o  (read_ue)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_source_q <= READ_NONE;
      read_index_q  <= '0;
      read_pkt_id_q <= '0;
    end else begin
      read_source_q <= READ_NONE;
      if (init_done && ram_req && !ram_we) begin
        read_index_q  <= ram_addr;
        read_pkt_id_q <= lookup_i ? lookup_pkt_id_i : '0;
        if (lookup_i) begin
          read_source_q <= READ_LOOKUP;
        end else if (host_go) begin
          read_source_q <= READ_HOST;
        end else begin
          read_source_q <= READ_SCRUB;
        end
      end
    end
  end

  // An uncorrectable entry reads as invalid
  always_comb begin
    entry_o = read_entry;
    if (read_ue) begin
      entry_o = '0;
    end
  end

  assign entry_ue_o = read_ue;
  assign host_rdata_o = entry_o;

  // ===========================================================================
  // Corrected write-back and rewrite
  // ===========================================================================

  // A host write to the word after its read cancels the pending write-back
  assign fix_cancel  = host_go && host_write_i
                    && ((fix_valid_q && host_index_i == fix_index_q)
                     || (read_source_q != READ_NONE && host_index_i == read_index_q));
  assign fix_capture = read_source_q != READ_NONE && (read_ce || read_ue) && !fix_valid_q
                    && !(host_go && host_write_i && host_index_i == read_index_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fix_valid_q <= 1'b0;
      fix_index_q <= '0;
      fix_data_q  <= '0;
    end else if (fix_capture) begin
      fix_valid_q <= 1'b1;
      fix_index_q <= read_index_q;
      fix_data_q  <= entry_o;
    end else if (fix_go || fix_cancel) begin
      fix_valid_q <= 1'b0;
    end
  end

  // ===========================================================================
  // Host handshake
  // ===========================================================================

  // A read completes in the cycle its word arrives
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_pending_q <= 1'b0;
    end else if (host_go && host_read_i) begin
      host_pending_q <= 1'b1;
    end else if (host_pending_q) begin
      host_pending_q <= 1'b0;
    end
  end

  assign host_done_o = (host_go && host_write_i) || host_pending_q;

  // ===========================================================================
  // Faults
  // ===========================================================================

  always_comb begin
    fault_o        = '0;
    fault_o.valid  = read_source_q != READ_NONE && (read_ce || read_ue);
    fault_o.code   = read_ue ? FAULT_ECC_UNCORRECTED : FAULT_ECC_CORRECTED;
    fault_o.array  = FAULT_ARRAY_W'(ARR_SYMBOL);
    fault_o.index  = FAULT_INDEX_W'(read_index_q);
    fault_o.pkt_id = read_pkt_id_q;
    if (!fault_o.valid) begin
      fault_o = '0;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SGB_ASSERT(lookup_after_init, lookup_i |-> init_done)
  `SGB_ASSERT(host_not_both, !(host_write_i && host_read_i))
  `SGB_ASSERT_KNOWN(lookup_known, lookup_i)

endmodule
