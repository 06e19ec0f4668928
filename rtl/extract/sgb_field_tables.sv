// =============================================================================
// sgb_field_tables.sv : type and field tables with SECDED and scrub
// =============================================================================

module sgb_field_tables
  import sgb_pkg::*;
  import sgb_extract_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Lookup of one type at the first beat of a message. The type entry comes
  // back at once and the field entries of the type in the next cycle.
  input  logic                                        lookup_i,
  input  logic    [     TYPE_W-1:0]                   lookup_type_i,
  input  pkt_id_t                                     lookup_pkt_id_i,
  output logic    [TYPE_DATA_W-1:0]                   type_o,
  output logic                                        fields_valid_o,
  output logic    [     FIELDS-1:0][FIELD_DATA_W-1:0] fields_o,

  // Any word uncorrectable and not yet rewritten
  output logic table_bad_o,

  input  reg_req_t                 reg_req_i,
  output reg_rsp_t                 reg_rsp_o,
  output fault_t                   fault_o,
  output ecc_counts_t              ecc_count_o,
  input  scrub_cfg_t               scrub_cfg_i,
  input  ecc_inject_t              ecc_inject_i,
  output logic                     inject_done_o,
  output logic                     init_done_o,
  output logic        [ARRAYS-1:0] scrub_wrap_o
);

  `include "sgb_assert.svh"

  localparam int unsigned TYPE_CODE_W = TYPE_DATA_W + secded_check_w(TYPE_DATA_W);
  localparam int unsigned FIELD_CODE_W = FIELD_DATA_W + secded_check_w(FIELD_DATA_W);
  localparam int unsigned FIELD_WORDS = TYPES * FIELDS;
  localparam int unsigned ROW_BITS = FIELDS * FIELD_CODE_W;

  // The wrapper keeps arrays shallower than the smallest register file macro
  // (32 words) in flops, so the row RAM is declared 32 deep and its upper half
  // is never addressed.
  localparam int unsigned ROW_DEPTH = 2 * TYPES;
  localparam int unsigned ROW_ADDR_W = $clog2(ROW_DEPTH);

  typedef logic [TYPE_CODE_W-1:0] type_code_t;
  typedef logic [FIELD_CODE_W-1:0] field_code_t;
  typedef field_code_t [FIELDS-1:0] row_code_t;

  type_code_t [      TYPES-1:0] type_q;
  logic       [      TYPES-1:0] type_bad_q;
  logic       [FIELD_WORDS-1:0] field_bad_q;
  logic                         init_done_q;

  // ===========================================================================
  // Type lookup
  // ===========================================================================

  logic       [TYPE_DATA_W-1:0] lookup_type_data;
  logic                         lookup_type_ce;
  logic                         lookup_type_ue;
  type_code_t                   lookup_type_fix;

  sgb_secded_dec #(
    .DATA_W(TYPE_DATA_W)
  ) u_lookup_type_dec (
    .code_i(type_q[lookup_type_i]),
    .data_o(lookup_type_data),
    .ce_o  (lookup_type_ce),
    .ue_o  (lookup_type_ue)
  );

  sgb_secded_enc #(
    .DATA_W(TYPE_DATA_W)
  ) u_lookup_type_enc (
    .data_i(lookup_type_data),
    .code_o(lookup_type_fix)
  );

  assign type_o = lookup_type_data;

  // ===========================================================================
  // Host access
  // ===========================================================================

  logic                       host_type;
  logic                       host_field;
  logic                       host_valid;
  logic                       host_write_type;
  logic                       host_read_type;
  logic     [     TYPE_W-1:0] host_type_idx;
  logic     [FIELD_IDX_W-1:0] host_field_idx;
  reg_rsp_t                   rsp_q;

  // The response pulse follows the request, so a request still shown during
  // its own response is not performed twice.
  assign host_valid = reg_req_i.valid && !rsp_q.ready;
  assign host_type  = (reg_req_i.addr[15:8] == REG_BASE_TYPE[15:8])
                   && (reg_req_i.addr[7:6] == 2'b00) && (reg_req_i.addr[1:0] == 2'b00);
  assign host_field = (reg_req_i.addr[15:10] == REG_BASE_FIELD[15:10])
                   && (reg_req_i.addr[1:0] == 2'b00);

  assign host_type_idx = reg_req_i.addr[5:2];
  assign host_field_idx = reg_req_i.addr[9:2];
  assign host_write_type = host_valid && reg_req_i.write && host_type;
  assign host_read_type = host_valid && !reg_req_i.write && host_type;

  // Register layouts
  logic        [ TYPE_DATA_W-1:0] host_type_data;
  logic        [FIELD_DATA_W-1:0] host_field_data;
  type_code_t                     host_type_code;
  field_code_t                    host_field_code;

  assign host_type_data  = {reg_req_i.wdata[11:4], reg_req_i.wdata[2:0]};
  assign host_field_data = reg_req_i.wdata[FIELD_DATA_W-1:0];

  sgb_secded_enc #(
    .DATA_W(TYPE_DATA_W)
  ) u_host_type_enc (
    .data_i(host_type_data),
    .code_o(host_type_code)
  );

  sgb_secded_enc #(
    .DATA_W(FIELD_DATA_W)
  ) u_host_field_enc (
    .data_i(host_field_data),
    .code_o(host_field_code)
  );

  // ===========================================================================
  // Type side reads: host reads, then scrub reads
  // ===========================================================================

  logic              scrub_type_req;
  logic [TYPE_W-1:0] scrub_type_addr;
  logic              scrub_type_wrap;

  sgb_scrub_walker #(
    .DEPTH(TYPES)
  ) u_scrub_type (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .cfg_i (scrub_cfg_i),
    .idle_i(!(host_valid && host_type)),
    .req_o (scrub_type_req),
    .addr_o(scrub_type_addr),
    .wrap_o(scrub_type_wrap)
  );

  logic                         side_type_read;
  logic       [     TYPE_W-1:0] side_type_idx;
  logic       [TYPE_DATA_W-1:0] side_type_data;
  logic                         side_type_ce;
  logic                         side_type_ue;
  type_code_t                   side_type_fix;

  assign side_type_read = host_read_type | scrub_type_req;
  assign side_type_idx  = host_read_type ? host_type_idx : scrub_type_addr;

  sgb_secded_dec #(
    .DATA_W(TYPE_DATA_W)
  ) u_side_type_dec (
    .code_i(type_q[side_type_idx]),
    .data_o(side_type_data),
    .ce_o  (side_type_ce),
    .ue_o  (side_type_ue)
  );

  sgb_secded_enc #(
    .DATA_W(TYPE_DATA_W)
  ) u_side_type_enc (
    .data_i(side_type_data),
    .code_o(side_type_fix)
  );

  // ===========================================================================
  // Type words, write-back and bad marks
  // ===========================================================================

  // A host write, or the write-backs of a lookup and a side read, which can
  // meet in one cycle. The two write-backs of one word carry the same code.
  logic       [TYPES-1:0] type_write;
  logic       [TYPES-1:0] type_write_first;
  type_code_t [TYPES-1:0] type_write_code;
  type_code_t             type_flip;
  logic                   inject_done_type;

  always_comb begin
    for (int unsigned t = 0; t < TYPES; t++) begin
      type_write[t]      = 1'b0;
      type_write_code[t] = side_type_fix;
      if (host_write_type && (host_type_idx == TYPE_W'(t))) begin
        type_write[t]      = 1'b1;
        type_write_code[t] = host_type_code;
      end else if (lookup_i && lookup_type_ce && (lookup_type_i == TYPE_W'(t))) begin
        type_write[t]      = 1'b1;
        type_write_code[t] = lookup_type_fix;
      end else if (side_type_read && side_type_ce && (side_type_idx == TYPE_W'(t))) begin
        type_write[t] = 1'b1;
      end
    end
  end

  // An armed flip lands in the lowest word written
  assign type_write_first = type_write & ~(type_write - TYPES'(1));

  sgb_ecc_inject #(
    .CODE_W(TYPE_CODE_W),
    .ARRAY (ARR_TYPE)
  ) u_inject_type (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .inject_i(ecc_inject_i),
    .write_i (|type_write),
    .code_i  ('0),
    .code_o  (type_flip),
    .done_o  (inject_done_type)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      type_q     <= '0;
      type_bad_q <= '0;
    end else begin
      for (int unsigned t = 0; t < TYPES; t++) begin
        if (type_write[t]) begin
          type_q[t] <= type_write_code[t] ^ (type_write_first[t] ? type_flip : '0);
        end
        if (host_write_type && (host_type_idx == TYPE_W'(t))) begin
          type_bad_q[t] <= 1'b0;
        end else begin
          if ((lookup_i && lookup_type_ue && (lookup_type_i == TYPE_W'(t)))
              || (side_type_read && side_type_ue && (side_type_idx == TYPE_W'(t)))) begin
            type_bad_q[t] <= 1'b1;
          end
        end
      end
    end
  end

  // Type events wait a cycle for the field events of the same lookup
  type_events_t type_events_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      type_events_q <= '0;
    end else begin
      type_events_q.lookup_ce     <= lookup_i && lookup_type_ce;
      type_events_q.lookup_ue     <= lookup_i && lookup_type_ue;
      type_events_q.lookup_new_ue <= lookup_i && lookup_type_ue && !type_bad_q[lookup_type_i];
      type_events_q.lookup_idx    <= lookup_type_i;
      type_events_q.side_ce       <= side_type_read && side_type_ce;
      type_events_q.side_ue       <= side_type_read && side_type_ue;
      type_events_q.side_new_ue   <= side_type_read && side_type_ue && !type_bad_q[side_type_idx];
      type_events_q.side_idx      <= side_type_idx;
    end
  end

  // ===========================================================================
  // Field row port
  // ===========================================================================

  // One row per type, the 16 field words side by side. A lookup reads the
  // port first, then a host access, then the scrub. Every read is checked in
  // the next cycle, which also writes the row back when it changed.
  logic                   port_free;
  logic                   host_field_start;
  logic                   scrub_field_req;
  logic [FIELD_IDX_W-1:0] scrub_field_addr;
  logic                   scrub_field_wrap;
  logic                   row_host_q;

  assign port_free        = init_done_q && !lookup_i;
  assign host_field_start = port_free && host_valid && host_field && !row_host_q;

  sgb_scrub_walker #(
    .DEPTH(FIELD_WORDS)
  ) u_scrub_field (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .cfg_i (scrub_cfg_i),
    .idle_i(port_free && !(host_valid && host_field)),
    .req_o (scrub_field_req),
    .addr_o(scrub_field_addr),
    .wrap_o(scrub_field_wrap)
  );

  // Registered, so that a unit's port arbitration does not reach the error manager
  logic [ARRAYS-1:0] scrub_wrap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_wrap_q <= '0;
    end else begin
      scrub_wrap_q <= (ARRAYS'(scrub_type_wrap) << ARR_TYPE)
                      | (ARRAYS'(scrub_field_wrap) << ARR_FIELD);
    end
  end

  assign scrub_wrap_o = scrub_wrap_q;

  logic                   row_read;
  logic [     TYPE_W-1:0] row_read_type;
  logic [FIELD_IDX_W-1:0] side_field_idx;

  assign side_field_idx = host_field_start ? host_field_idx : scrub_field_addr;
  assign row_read       = lookup_i || host_field_start || scrub_field_req;
  assign row_read_type  = lookup_i ? lookup_type_i : side_field_idx[FIELD_IDX_W-1-:TYPE_W];

  // Read stage
  logic                      row_lookup_q;
  logic                      row_side_q;
  logic                      row_write_q;
  logic        [ TYPE_W-1:0] row_type_q;
  logic        [FIELD_W-1:0] row_field_q;
  pkt_id_t                   row_pkt_id_q;
  field_code_t               host_code_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_lookup_q <= 1'b0;
      row_side_q   <= 1'b0;
      row_write_q  <= 1'b0;
      row_host_q   <= 1'b0;
      row_type_q   <= '0;
      row_field_q  <= '0;
      row_pkt_id_q <= '0;
    end else begin
      row_lookup_q <= lookup_i;
      // A host write reads the row only to merge its word, so it checks nothing
      row_side_q   <= scrub_field_req || (host_field_start && !reg_req_i.write);
      row_write_q  <= host_field_start && reg_req_i.write;
      row_host_q   <= host_field_start;
      if (row_read) begin
        row_type_q  <= row_read_type;
        row_field_q <= side_field_idx[FIELD_W-1:0];
      end
      if (lookup_i) begin
        row_pkt_id_q <= lookup_pkt_id_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (host_field_start) begin
      host_code_q <= host_field_code;
    end
  end

  // Initialization writes every row empty, one per cycle. The all-zero
  // codeword is valid, so the empty table is all zeros.
  logic              init_write;
  logic [TYPE_W-1:0] init_row_q;

  assign init_write = !init_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_row_q  <= '0;
      init_done_q <= 1'b0;
    end else if (init_write) begin
      init_row_q <= init_row_q + 1'b1;
      if (init_row_q == TYPE_W'(TYPES - 1)) begin
        init_done_q <= 1'b1;
      end
    end
  end

  assign init_done_o = init_done_q;

  // Row RAM and write forwarding
  logic                       row_we;
  logic      [ROW_ADDR_W-1:0] row_waddr;
  row_code_t                  row_wdata;
  row_code_t                  row_rdata;
  row_code_t                  row_code;
  logic                       forward_q;
  row_code_t                  forward_row_q;

  sgb_ram_1r1w #(
    .WIDTH(ROW_BITS),
    .DEPTH(ROW_DEPTH)
  ) u_rows (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .we_i   (row_we),
    .waddr_i(row_waddr),
    .wdata_i(row_wdata),
    .re_i   (row_read),
    .raddr_i(ROW_ADDR_W'(row_read_type)),
    .rdata_o(row_rdata)
  );

  // A read of the row being written returns the old row, so the written row is
  // kept and taken instead.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      forward_q <= 1'b0;
    end else begin
      forward_q <= row_read && row_we && (row_waddr == ROW_ADDR_W'(row_read_type));
    end
  end

  always_ff @(posedge clk_i) begin
    if (row_read && row_we) begin
      forward_row_q <= row_wdata;
    end
  end

  assign row_code = forward_q ? forward_row_q : row_rdata;

  // ===========================================================================
  // Field check and write-back
  // ===========================================================================

  logic        [FIELDS-1:0][FIELD_DATA_W-1:0] row_data;
  logic        [FIELDS-1:0]                   row_ce;
  logic        [FIELDS-1:0]                   row_ue;
  row_code_t                                  row_fix;
  logic        [FIELDS-1:0]                   field_checked;
  logic        [FIELDS-1:0]                   field_ce;
  logic        [FIELDS-1:0]                   field_ue;
  logic        [FIELDS-1:0]                   field_new_ue;
  logic        [FIELDS-1:0]                   field_host;
  logic        [FIELDS-1:0]                   field_write;
  logic        [FIELDS-1:0]                   field_write_first;
  field_code_t                                field_flip;
  logic                                       inject_done_field;

  for (genvar f = 0; f < FIELDS; f++) begin : g_row_word
    sgb_secded_dec #(
      .DATA_W(FIELD_DATA_W)
    ) u_dec (
      .code_i(row_code[f]),
      .data_o(row_data[f]),
      .ce_o  (row_ce[f]),
      .ue_o  (row_ue[f])
    );

    sgb_secded_enc #(
      .DATA_W(FIELD_DATA_W)
    ) u_enc (
      .data_i(row_data[f]),
      .code_o(row_fix[f])
    );

    // A lookup checks every word of the row, a scrub or host read only its own
    assign field_checked[f] = row_lookup_q || (row_side_q && (row_field_q == FIELD_W'(f)));
    assign field_ce[f]      = field_checked[f] && row_ce[f];
    assign field_ue[f]      = field_checked[f] && row_ue[f];
    assign field_new_ue[f]  = field_ue[f] && !field_bad_q[{row_type_q, FIELD_W'(f)}];
    assign field_host[f]    = row_write_q && (row_field_q == FIELD_W'(f));
    assign field_write[f]   = init_write || field_host[f] || field_ce[f];
  end

  // An initialization row, a host word or the corrected words of a read. An
  // armed flip lands in the lowest word written, so field 0 of an
  // initialization row.
  assign field_write_first = field_write & ~(field_write - FIELDS'(1));

  sgb_ecc_inject #(
    .CODE_W(FIELD_CODE_W),
    .ARRAY (ARR_FIELD)
  ) u_inject_field (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .inject_i(ecc_inject_i),
    .write_i (|field_write),
    .code_i  ('0),
    .code_o  (field_flip),
    .done_o  (inject_done_field)
  );

  assign inject_done_o  = inject_done_type | inject_done_field;
  assign fields_valid_o = row_lookup_q;
  assign fields_o       = row_data;

  // Words not checked or not in error go back as they were read, so the
  // errors of other words stay for their own reads to find.
  always_comb begin
    row_we    = |field_write;
    row_waddr = ROW_ADDR_W'(init_write ? init_row_q : row_type_q);
    for (int unsigned f = 0; f < FIELDS; f++) begin
      if (init_write) begin
        row_wdata[f] = '0;
      end else if (field_host[f]) begin
        row_wdata[f] = host_code_q;
      end else if (field_ce[f]) begin
        row_wdata[f] = row_fix[f];
      end else begin
        row_wdata[f] = row_code[f];
      end
      if (field_write_first[f]) begin
        row_wdata[f] = row_wdata[f] ^ field_flip;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      field_bad_q <= '0;
    end else begin
      for (int unsigned f = 0; f < FIELDS; f++) begin
        if (field_host[f]) begin
          field_bad_q[{row_type_q, FIELD_W'(f)}] <= 1'b0;
        end else if (field_ue[f]) begin
          field_bad_q[{row_type_q, FIELD_W'(f)}] <= 1'b1;
        end
      end
    end
  end

  assign table_bad_o = (|type_bad_q) | (|field_bad_q) | (|field_ue);

  // ===========================================================================
  // Register response
  // ===========================================================================

  // Type words and refused accesses answer in the next cycle, and field words
  // when their row has been read.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q <= '0;
    end else begin
      rsp_q <= '0;
      if (host_valid && !host_field) begin
        rsp_q.ready <= 1'b1;
        if (reg_req_i.write) begin
          rsp_q.error <= !host_type;
        end else if (host_type) begin
          rsp_q.rdata <= {20'd0, side_type_data[10:3], 1'b0, side_type_data[2:0]};
        end
      end
      if (row_host_q) begin
        rsp_q.ready <= 1'b1;
        if (!row_write_q) begin
          rsp_q.rdata <= {15'd0, row_data[row_field_q]};
        end
      end
    end
  end

  assign reg_rsp_o = rsp_q;

  // ===========================================================================
  // ECC events of the cycle
  // ===========================================================================

  // Every read that finds an error counts, a word already known to be bad
  // included. A word that turns bad gives TABLE_CORRUPT once.
  logic [ECC_COUNT_W-1:0] type_ce_count;
  logic [ECC_COUNT_W-1:0] type_ue_count;
  logic [ECC_COUNT_W-1:0] field_ce_count;
  logic [ECC_COUNT_W-1:0] field_ue_count;

  always_comb begin
    type_ce_count  = ECC_COUNT_W'(type_events_q.lookup_ce) + ECC_COUNT_W'(type_events_q.side_ce);
    type_ue_count  = ECC_COUNT_W'(type_events_q.lookup_ue) + ECC_COUNT_W'(type_events_q.side_ue);
    field_ce_count = count_ones(COUNT_ONES_N'(field_ce));
    field_ue_count = count_ones(COUNT_ONES_N'(field_ue));
  end

  ecc_counts_t ecc_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_count_q <= '0;
    end else begin
      ecc_count_q                        <= '0;
      ecc_count_q[ARR_TYPE].corrected    <= type_ce_count;
      ecc_count_q[ARR_TYPE].uncorrected  <= type_ue_count;
      ecc_count_q[ARR_FIELD].corrected   <= field_ce_count;
      ecc_count_q[ARR_FIELD].uncorrected <= field_ue_count;
    end
  end

  assign ecc_count_o = ecc_count_q;

  // ===========================================================================
  // Fault entry
  // ===========================================================================

  // One entry per cycle: a newly bad word before a correctable one, the TYPE
  // table before the FIELD table, then the lowest word. Other events of the
  // cycle are counted only.
  first_one_t field_ue_first;
  first_one_t field_ce_first;

  assign field_ue_first = first_one(COUNT_ONES_N'(field_new_ue));
  assign field_ce_first = first_one(COUNT_ONES_N'(field_ce));

  // Lower of a lookup word and a side word, flagged when it is the lookup's
  function automatic table_pick_t lower(input logic a_valid, input logic [FIELD_IDX_W-1:0] a_index,
                                        input logic b_valid, input logic [FIELD_IDX_W-1:0] b_index);
    if (a_valid && (!b_valid || (a_index <= b_index))) begin
      return '{valid: 1'b1, lookup: 1'b1, index: a_index};
    end
    return '{valid: b_valid, lookup: 1'b0, index: b_index};
  endfunction

  logic                   pick_valid;
  logic                   pick_ue;
  logic                   pick_field;
  logic                   pick_lookup;
  logic [FIELD_IDX_W-1:0] pick_index;

  always_comb begin
    table_pick_t type_ue_pick;
    table_pick_t type_ce_pick;
    table_pick_t pick;

    type_ue_pick = lower(
      type_events_q.lookup_new_ue,
      FIELD_IDX_W'(type_events_q.lookup_idx),
      type_events_q.side_new_ue,
      FIELD_IDX_W'(type_events_q.side_idx)
    );
    type_ce_pick = lower(
      type_events_q.lookup_ce,
      FIELD_IDX_W'(type_events_q.lookup_idx),
      type_events_q.side_ce,
      FIELD_IDX_W'(type_events_q.side_idx)
    );

    pick_ue = 1'b0;
    pick_field = 1'b0;
    if (type_ue_pick.valid) begin
      pick    = type_ue_pick;
      pick_ue = 1'b1;
    end else if (field_ue_first.found) begin
      pick = '{
        valid: 1'b1,
        lookup: row_lookup_q,
        index: {row_type_q, FIELD_W'(field_ue_first.index)}
      };
      pick_ue = 1'b1;
      pick_field = 1'b1;
    end else if (type_ce_pick.valid) begin
      pick = type_ce_pick;
    end else begin
      pick = '{
        valid: field_ce_first.found,
        lookup: row_lookup_q,
        index: {row_type_q, FIELD_W'(field_ce_first.index)}
      };
      pick_field = 1'b1;
    end
    pick_valid  = pick.valid;
    pick_lookup = pick.lookup;
    pick_index  = pick.index;
  end

  fault_t fault_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_q <= '0;
    end else begin
      fault_q <= '0;
      if (pick_valid) begin
        fault_q.valid <= 1'b1;
        fault_q.code  <= pick_ue ? FAULT_TABLE_CORRUPT : FAULT_ECC_CORRECTED;
        fault_q.array <= pick_field ? FAULT_ARRAY_W'(ARR_FIELD) : FAULT_ARRAY_W'(ARR_TYPE);
        fault_q.index <= FAULT_INDEX_W'(pick_index);
        // Scrub and host reads carry no packet
        if (pick_lookup) begin
          fault_q.pkt_id <= row_pkt_id_q;
        end
      end
    end
  end

  assign fault_o = fault_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SGB_ASSERT_KNOWN(a_lookup_known, lookup_i)
  `SGB_ASSERT_KNOWN(a_req_known, reg_req_i.valid)
  `SGB_ASSERT(a_rsp_one_cycle, reg_rsp_o.ready |=> !reg_rsp_o.ready)
  `SGB_ASSERT(a_lookup_after_init, lookup_i |-> init_done_q)
  `SGB_ASSERT(a_no_type_write_in_lookup, !(lookup_i && host_write_type))
  `SGB_ASSERT(a_one_side_read_type, !(host_read_type && scrub_type_req))
  `SGB_ASSERT(a_one_row_read, $onehot0({lookup_i, host_field_start, scrub_field_req}))
  `SGB_ASSERT(a_one_row_reader, $onehot0({row_lookup_q, row_side_q, row_write_q}))
  `SGB_ASSERT(a_no_read_in_init, init_write |-> !row_read)
  `SGB_ASSERT(a_fault_entry_counted, fault_q.valid |-> ecc_count_q != '0)
  `SGB_ASSERT(a_field_reported_once,
              pick_valid && pick_ue && pick_field |-> !field_bad_q[pick_index])
  `SGB_ASSERT(a_type_marked_bad,
              type_events_q.lookup_ue |-> type_bad_q[type_events_q.lookup_idx] || $past
              (host_write_type))
  `SGB_ASSERT(a_type_flip_in_write, (type_flip != '0) |-> |type_write)
  `SGB_ASSERT(a_field_flip_in_write, (field_flip != '0) |-> row_we)
  `SGB_ASSERT(a_field_init_flip_first, init_write |-> field_write_first == FIELDS'(1))

`ifndef SYNTHESIS
  // Every writer takes an armed flip, and one arming is taken once
  logic type_takes;
  logic field_takes;
  logic flip_taken_q;
  logic flip_fresh;

  assign type_takes  = ecc_inject_i.arm && (ecc_inject_i.array == ARR_TYPE) && (|type_write);
  assign field_takes = ecc_inject_i.arm && (ecc_inject_i.array == ARR_FIELD) && row_we;
  assign flip_fresh  = !flip_taken_q && (type_takes || field_takes);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flip_taken_q <= 1'b0;
    end else if (!ecc_inject_i.arm) begin
      flip_taken_q <= 1'b0;
    end else if (type_takes || field_takes) begin
      flip_taken_q <= 1'b1;
    end
  end

  `SGB_ASSERT(a_type_write_takes_flip, type_takes && !flip_taken_q |=> inject_done_type)
  `SGB_ASSERT(a_field_write_takes_flip, field_takes && !flip_taken_q |=> inject_done_field)
  `SGB_ASSERT(a_flip_taken_once, inject_done_o |-> $past(flip_fresh))

  // A scrub read and a host write of one word never share a cycle. The TYPE
  // scrub waits for the host write and then reads the new word, and a FIELD
  // host write that reads its row during the scrub write-back merges its word
  // into the forwarded corrected row.
  logic type_host_replaces_error;
  logic field_scrub_fixes_host_word;

  assign type_host_replaces_error = host_write_type && side_type_ce
                                    && (host_type_idx == scrub_type_addr);
  assign field_scrub_fixes_host_word = row_side_q && (|field_ce)
                                       && (host_field_idx == {row_type_q, row_field_q});

  `SGB_COVER(c_type_write_before_scrub, scrub_type_req && $past(type_host_replaces_error))
  `SGB_COVER(c_field_write_meets_write_back,
             host_field_start && reg_req_i.write && field_scrub_fixes_host_word)
`endif

endmodule
