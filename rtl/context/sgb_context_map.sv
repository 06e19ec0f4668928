// =============================================================================
// sgb_context_map.sv : instrument to SCB map with SECDED and scrub
// =============================================================================

module sgb_context_map
  import sgb_pkg::*;
  import sgb_context_pkg::*;
#(
  parameter  int unsigned INSTRUMENTS = 1024,
  localparam int unsigned ROW_ADDR_W  = (INSTRUMENTS > 1) ? $clog2(INSTRUMENTS) : 1
) (
  input logic clk_i,
  input logic rst_ni,

  // Lookup read, always granted, with the word in the next cycle. Only the
  // first read of a lookup is checked, so a retry reports nothing again.
  input  logic                        read_i,
  input  logic                        read_check_i,
  input  logic       [ROW_ADDR_W-1:0] read_index_i,
  input  pkt_id_t                     read_pkt_id_i,
  output map_entry_t                  entry_o,
  output logic                        entry_bad_o,

  // Allocation write, always granted once initialized
  input logic                        write_i,
  input logic       [ROW_ADDR_W-1:0] write_index_i,
  input map_entry_t                  write_entry_i,

  input  scrub_cfg_t  scrub_cfg_i,
  input  ecc_inject_t ecc_inject_i,
  output logic        inject_done_o,
  output logic        init_done_o,
  output logic        scrub_wrap_o,
  output logic        ce_o,
  output logic        ue_o,
  output fault_t      fault_o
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
  // Ports
  // ===========================================================================

  logic                        fix_valid_q;
  logic       [ROW_ADDR_W-1:0] fix_index_q;
  map_entry_t                  fix_entry_q;
  logic                        fix_go;

  logic                        scrub_idle;
  logic                        scrub_req;
  logic       [ROW_ADDR_W-1:0] scrub_index;

  logic                        ram_we;
  logic       [ROW_ADDR_W-1:0] ram_waddr;
  map_entry_t                  ram_wentry;
  logic       [MAP_CODE_W-1:0] ram_wcode;
  logic       [MAP_CODE_W-1:0] ram_wcode_injected;
  logic                        ram_re;
  logic       [ROW_ADDR_W-1:0] ram_raddr;
  logic       [MAP_CODE_W-1:0] ram_rcode;

  assign fix_go     = init_done && !write_i && fix_valid_q;
  assign scrub_idle = init_done && !read_i && !fix_valid_q;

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
    ram_we     = 1'b0;
    ram_waddr  = write_index_i;
    ram_wentry = write_entry_i;
    if (!init_done) begin
      ram_we     = 1'b1;
      ram_waddr  = init_index;
      ram_wentry = '0;
    end else if (write_i) begin
      ram_we = 1'b1;
    end else if (fix_go) begin
      ram_we     = 1'b1;
      ram_waddr  = fix_index_q;
      ram_wentry = fix_entry_q;
    end
  end

  assign ram_re    = read_i || scrub_req;
  assign ram_raddr = read_i ? read_index_i : scrub_index;

  sgb_secded_enc #(
    .DATA_W(MAP_ENTRY_W)
  ) u_enc (
    .data_i(ram_wentry),
    .code_o(ram_wcode)
  );

  // Initialization writes take an armed injection too
  sgb_ecc_inject #(
    .CODE_W(MAP_CODE_W),
    .ARRAY (ARR_MAP)
  ) u_inject (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .inject_i(ecc_inject_i),
    .write_i (ram_we),
    .code_i  (ram_wcode),
    .code_o  (ram_wcode_injected),
    .done_o  (inject_done_o)
  );

  sgb_ram_1r1w #(
    .WIDTH(MAP_CODE_W),
    .DEPTH(INSTRUMENTS)
  ) u_ram (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .we_i   (ram_we),
    .waddr_i(ram_waddr),
    .wdata_i(ram_wcode_injected),
    .re_i   (ram_re),
    .raddr_i(ram_raddr),
    .rdata_o(ram_rcode)
  );

  // ===========================================================================
  // Read check
  // ===========================================================================

  read_source_e                  read_source_q;
  logic         [ROW_ADDR_W-1:0] read_index_q;
  pkt_id_t                       read_pkt_id_q;
  logic                          read_written_q;
  map_entry_t                    read_entry;
  logic                          read_ce;
  logic                          read_ue;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_source_q  <= READ_NONE;
      read_index_q   <= '0;
      read_pkt_id_q  <= '0;
      read_written_q <= 1'b0;
    end else begin
      read_source_q  <= READ_NONE;
      read_written_q <= ram_we && (ram_waddr == ram_raddr);
      if (ram_re) begin
        read_index_q  <= ram_raddr;
        read_pkt_id_q <= read_i ? read_pkt_id_i : '0;
        if (!read_i) begin
          read_source_q <= READ_SCRUB;
        end else if (read_check_i) begin
          read_source_q <= READ_LOOKUP;
        end
      end
    end
  end

  sgb_secded_dec #(
    .DATA_W(MAP_ENTRY_W)
  ) u_dec (
    .code_i(ram_rcode),
    .data_o(read_entry),
    .ce_o  (read_ce),
    .ue_o  (read_ue)
  );

  // An uncorrectable or damaged word resolves to nothing
  always_comb begin
    entry_o = read_entry;
    if (read_ue || read_entry.damaged) begin
      entry_o = '0;
    end
  end

  assign entry_bad_o = read_ue || read_entry.damaged;

  // ===========================================================================
  // Corrected write-back and rewrite
  // ===========================================================================

  // A lookup rewrites a bad word empty once it has acted on it. The scrub
  // rewrites it damaged, so that the next lookup still acts on it. A write to
  // the word in or after its read cycle cancels the rewrite, and a lookup's
  // rewrite replaces a pending one of the same word, so no lookup acts twice.
  logic       checked;
  logic       fix_capture;
  logic       fix_cancel;
  map_entry_t fix_entry;

  assign checked = read_source_q != READ_NONE;
  assign fix_cancel = write_i && fix_valid_q && (write_index_i == fix_index_q);
  assign fix_capture = checked && (read_ce || read_ue || (read_source_q == READ_LOOKUP
                                                          && read_entry.damaged))
                    && (!fix_valid_q || fix_go || fix_index_q == read_index_q)
                    && !read_written_q && !(write_i && write_index_i == read_index_q);

  always_comb begin
    fix_entry = read_entry;
    if (read_source_q == READ_LOOKUP && entry_bad_o) begin
      fix_entry = '0;
    end else if (read_ue) begin
      fix_entry         = '0;
      fix_entry.damaged = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fix_valid_q <= 1'b0;
      fix_index_q <= '0;
      fix_entry_q <= '0;
    end else if (fix_capture) begin
      fix_valid_q <= 1'b1;
      fix_index_q <= read_index_q;
      fix_entry_q <= fix_entry;
    end else if (fix_go || fix_cancel) begin
      fix_valid_q <= 1'b0;
    end
  end

  // ===========================================================================
  // Events
  // ===========================================================================

  assign ce_o = checked && read_ce;
  assign ue_o = checked && read_ue;

  always_comb begin
    fault_o = '0;
    if (checked && (read_ce || read_ue)) begin
      fault_o.valid  = 1'b1;
      fault_o.code   = read_ue ? FAULT_ECC_UNCORRECTED : FAULT_ECC_CORRECTED;
      fault_o.array  = FAULT_ARRAY_W'(ARR_MAP);
      fault_o.index  = FAULT_INDEX_W'(read_index_q);
      fault_o.pkt_id = read_pkt_id_q;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SGB_ASSERT(read_after_init, read_i |-> init_done)
  `SGB_ASSERT(write_after_init, write_i |-> init_done)
  `SGB_ASSERT(scrub_only_when_free, scrub_req |-> !read_i)
  `SGB_ASSERT(ce_and_ue_exclusive, !(ce_o && ue_o))
  `SGB_ASSERT_KNOWN(read_known, read_i)
  `SGB_ASSERT_KNOWN(write_known, write_i)

endmodule
