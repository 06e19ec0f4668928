// =============================================================================
// sgb_ingress_filter.sv : destination filter table with SECDED
// =============================================================================

module sgb_ingress_filter
  import sgb_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input  logic           lookup_i,
  input  logic    [31:0] lookup_addr_i,
  input  logic    [15:0] lookup_port_i,
  input  pkt_id_t        lookup_pkt_id_i,
  output logic           hit_o,

  input  reg_req_t    reg_req_i,
  output reg_rsp_t    reg_rsp_o,
  output fault_t      fault_o,
  output ecc_counts_t ecc_count_o,
  input  scrub_cfg_t  scrub_cfg_i,
  input  ecc_inject_t ecc_inject_i,
  output logic        inject_done_o,
  output logic        init_done_o,
  output logic        scrub_wrap_o
);

  `include "sgb_assert.svh"

  // ===========================================================================
  // Geometry
  // ===========================================================================

  localparam int unsigned ENTRIES = 16;
  localparam int unsigned WORDS = 2 * ENTRIES;
  localparam int unsigned WORD_W = 32;
  localparam int unsigned CODE_W = WORD_W + secded_check_w(WORD_W);
  localparam int unsigned WORD_IDX_W = $clog2(WORDS);
  localparam int unsigned PORT_VALID_BIT = 16;
  localparam int unsigned REG_VALID_BIT = 31;
  localparam logic [7:0] WINDOW_USED = 8'h80;

  // Word 2i holds FILTER_ADDR[i], word 2i+1 holds {VALID, port} of FILTER_PORT[i]
  logic [WORDS-1:0][CODE_W-1:0] code_q;
  logic [WORDS-1:0][WORD_W-1:0] word;
  logic [WORDS-1:0]             word_ce;
  logic [WORDS-1:0]             word_ue;
  logic [WORDS-1:0]             bad_q;

  for (genvar w = 0; w < WORDS; w++) begin : g_decode
    sgb_secded_dec #(
      .DATA_W(WORD_W)
    ) u_dec (
      .code_i(code_q[w]),
      .data_o(word[w]),
      .ce_o  (word_ce[w]),
      .ue_o  (word_ue[w])
    );
  end

  // ===========================================================================
  // Match
  // ===========================================================================

  logic [ENTRIES-1:0] entry_hit;

  always_comb begin
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      entry_hit[i] = !word_ue[2*i] && !word_ue[2*i+1]
                  && word[2*i+1][PORT_VALID_BIT]
                  && (word[2*i] == lookup_addr_i)
                  && (word[2*i+1][15:0] == lookup_port_i);
    end
  end

  assign hit_o = |entry_hit;

  // ===========================================================================
  // Initialization
  // ===========================================================================

  logic                  init_done_q;
  logic [WORD_IDX_W-1:0] init_word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
      init_word_q <= '0;
    end else if (!init_done_q) begin
      init_word_q <= init_word_q + 1'b1;
      init_done_q <= (init_word_q == WORD_IDX_W'(WORDS - 1));
    end
  end

  assign init_done_o = init_done_q;

  // ===========================================================================
  // Host access
  // ===========================================================================

  logic                      reg_hit;
  logic                      reg_offset_used;
  logic                      reg_aligned;
  logic     [WORD_IDX_W-1:0] reg_word;
  logic                      host_write;
  logic                      host_read;
  logic     [    WORD_W-1:0] host_wdata;
  reg_rsp_t                  rsp_q;

  assign reg_hit         = reg_req_i.valid && !rsp_q.ready && init_done_q;
  assign reg_offset_used = reg_req_i.addr[7:0] < WINDOW_USED;
  assign reg_aligned     = reg_req_i.addr[1:0] == 2'b00;
  assign reg_word        = reg_req_i.addr[WORD_IDX_W+1:2];
  assign host_write      = reg_hit && reg_req_i.write && reg_offset_used && reg_aligned;
  assign host_read       = reg_hit && !reg_req_i.write && reg_offset_used && reg_aligned;

  always_comb begin
    host_wdata = reg_req_i.wdata;
    if (reg_word[0]) begin
      host_wdata                 = '0;
      host_wdata[15:0]           = reg_req_i.wdata[15:0];
      host_wdata[PORT_VALID_BIT] = reg_req_i.wdata[REG_VALID_BIT];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q <= '0;
    end else begin
      rsp_q <= '0;
      if (reg_hit) begin
        rsp_q.ready <= 1'b1;
        if (!reg_aligned) begin
          rsp_q.error <= 1'b1;
        end else if (reg_req_i.write) begin
          rsp_q.error <= !reg_offset_used;
        end else if (reg_offset_used) begin
          rsp_q.error <= word_ue[reg_word];
          if (reg_word[0]) begin
            rsp_q.rdata[15:0]          <= word[reg_word][15:0];
            rsp_q.rdata[REG_VALID_BIT] <= word[reg_word][PORT_VALID_BIT];
          end else begin
            rsp_q.rdata <= word[reg_word];
          end
        end
      end
    end
  end

  assign reg_rsp_o = rsp_q;

  // ===========================================================================
  // Checks at use and by the scrub walker
  // ===========================================================================

  logic                  scrub_idle;
  logic                  scrub_req;
  logic [WORD_IDX_W-1:0] scrub_word;
  logic                  scrub_wrap;

  assign scrub_idle = init_done_q && !lookup_i && !host_write;

  sgb_scrub_walker #(
    .DEPTH(WORDS)
  ) u_scrub (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .cfg_i (scrub_cfg_i),
    .idle_i(scrub_idle),
    .req_o (scrub_req),
    .addr_o(scrub_word),
    .wrap_o(scrub_wrap)
  );

  // Registered, so that a unit's port arbitration does not reach the error manager
  logic scrub_wrap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_wrap_q <= 1'b0;
    end else begin
      scrub_wrap_q <= scrub_wrap;
    end
  end

  assign scrub_wrap_o = scrub_wrap_q;

  // A lookup reads every word, a host read and a scrub read one each. Every
  // read that finds an error counts, a word already known to be bad included.
  logic                   lookup_read;
  logic [      WORDS-1:0] word_read;
  logic [      WORDS-1:0] ce_event;
  logic [      WORDS-1:0] ue_new_event;
  logic [ECC_COUNT_W-1:0] ce_count;
  logic [ECC_COUNT_W-1:0] ue_count;

  assign lookup_read = lookup_i && init_done_q;

  always_comb begin
    ce_count = ECC_COUNT_W'(host_read && word_ce[reg_word])
             + ECC_COUNT_W'(scrub_req && word_ce[scrub_word])
             + count_ones(COUNT_ONES_N'(word_ce & {WORDS{lookup_read}}));
    ue_count = ECC_COUNT_W'(host_read && word_ue[reg_word])
             + ECC_COUNT_W'(scrub_req && word_ue[scrub_word])
             + count_ones(COUNT_ONES_N'(word_ue & {WORDS{lookup_read}}));
    for (int unsigned w = 0; w < WORDS; w++) begin
      word_read[w] = lookup_read || (host_read && (reg_word == WORD_IDX_W'(w)))
                  || (scrub_req && (scrub_word == WORD_IDX_W'(w)));
      ce_event[w] = word_read[w] && word_ce[w];
      ue_new_event[w] = word_read[w] && word_ue[w] && !bad_q[w];
    end
  end

  // One fault entry per cycle: a newly bad word before a correctable one,
  // then the lowest word.
  logic                  check_ce;
  logic                  check_ue;
  logic [WORD_IDX_W-1:0] ce_word;
  logic [WORD_IDX_W-1:0] ue_word;
  logic [WORD_IDX_W-1:0] check_word;

  always_comb begin
    check_ce = 1'b0;
    check_ue = 1'b0;
    ce_word  = '0;
    ue_word  = '0;
    for (int w = WORDS - 1; w >= 0; w--) begin
      if (ce_event[w]) begin
        check_ce = 1'b1;
        ce_word  = WORD_IDX_W'(w);
      end
      if (ue_new_event[w]) begin
        check_ue = 1'b1;
        ue_word  = WORD_IDX_W'(w);
      end
    end
  end

  assign check_word = check_ue ? ue_word : ce_word;

  // Write-backs wait for the port, lowest word first, because one lookup can
  // find several correctable words. A host write of the word cancels its own.
  logic [     WORDS-1:0] wb_pending_q;
  logic [     WORDS-1:0] wb_want;
  logic                  wb_valid;
  logic [WORD_IDX_W-1:0] wb_word;

  assign wb_want = wb_pending_q | ce_event;

  always_comb begin
    wb_valid = 1'b0;
    wb_word  = '0;
    for (int w = WORDS - 1; w >= 0; w--) begin
      if (wb_want[w]) begin
        wb_valid = 1'b1;
        wb_word  = WORD_IDX_W'(w);
      end
    end
  end

  // ===========================================================================
  // Write port
  // ===========================================================================

  logic                  write_en;
  logic [WORD_IDX_W-1:0] write_word;
  logic [    WORD_W-1:0] write_data;
  logic [    CODE_W-1:0] write_code;
  logic [    CODE_W-1:0] write_code_injected;

  // Initialization, then host writes, then corrected write-backs
  always_comb begin
    write_en   = 1'b0;
    write_word = '0;
    write_data = '0;
    if (!init_done_q) begin
      write_en   = 1'b1;
      write_word = init_word_q;
    end else if (host_write) begin
      write_en   = 1'b1;
      write_word = reg_word;
      write_data = host_wdata;
    end else if (wb_valid) begin
      write_en   = 1'b1;
      write_word = wb_word;
      write_data = word[wb_word];
    end
  end

  sgb_secded_enc #(
    .DATA_W(WORD_W)
  ) u_enc (
    .data_i(write_data),
    .code_o(write_code)
  );

  sgb_ecc_inject #(
    .CODE_W(CODE_W),
    .ARRAY (ARR_FILTER)
  ) u_inject (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .inject_i(ecc_inject_i),
    .write_i (write_en),
    .code_i  (write_code),
    .code_o  (write_code_injected),
    .done_o  (inject_done_o)
  );

  always_ff @(posedge clk_i) begin
    if (write_en) begin
      code_q[write_word] <= write_code_injected;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_pending_q <= '0;
    end else begin
      wb_pending_q <= wb_want;
      if (write_en) begin
        wb_pending_q[write_word] <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Reported uncorrectable words
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bad_q <= '0;
    end else begin
      bad_q <= bad_q | ue_new_event;
      if (!init_done_q || host_write) begin
        bad_q[write_word] <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Faults
  // ===========================================================================

  fault_t      fault_q;
  ecc_counts_t ecc_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_q     <= '0;
      ecc_count_q <= '0;
    end else begin
      fault_q                             <= '0;
      fault_q.valid                       <= check_ce || check_ue;
      fault_q.code                        <= check_ue ? FAULT_TABLE_CORRUPT : FAULT_ECC_CORRECTED;
      fault_q.array                       <= FAULT_ARRAY_W'(ARR_FILTER);
      fault_q.index                       <= FAULT_INDEX_W'(check_word >> 1);
      // A lookup reads every word, so an entry of its cycle names its packet
      fault_q.pkt_id                      <= lookup_read ? lookup_pkt_id_i : '0;

      ecc_count_q                         <= '0;
      ecc_count_q[ARR_FILTER].corrected   <= ce_count;
      ecc_count_q[ARR_FILTER].uncorrected <= ue_count;
    end
  end

  assign fault_o     = fault_q;
  assign ecc_count_o = ecc_count_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SGB_ASSERT(response_one_cycle, rsp_q.ready |=> !rsp_q.ready)
  `SGB_ASSERT(no_access_during_init, !init_done_q |-> !rsp_q.ready)
  `SGB_ASSERT(ce_and_ue_exclusive, (word_ce & word_ue) == '0)
  `SGB_ASSERT(entry_is_counted, check_ce || check_ue |-> (ce_count != '0) || (ue_count != '0))
  `SGB_ASSERT(init_then_ready, init_done_q |=> init_done_q)
  `SGB_COVER(host_read_corrects, host_read && word_ce[reg_word])
  `SGB_COVER(events_meet, (ce_count + ue_count) > ECC_COUNT_W'(1))
  `SGB_COVER(write_back_waits, wb_valid && write_en && (write_word != wb_word))
  `SGB_ASSERT(write_back_only_when_free, |wb_pending_q |-> init_done_q)
  `SGB_ASSERT_KNOWN(hit_known, lookup_i && init_done_q ? hit_o : 1'b0)
  `SGB_ASSERT_KNOWN(fault_known, fault_q.valid)

endmodule
