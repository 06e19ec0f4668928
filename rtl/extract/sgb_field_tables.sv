// =============================================================================
// sgb_field_tables.sv : type and field tables with SECDED and scrub
// =============================================================================

module sgb_field_tables
  import sgb_pkg::*;
#(
  localparam int unsigned TYPE_DATA_W  = 11,
  localparam int unsigned FIELD_DATA_W = 17
) (
  input logic clk_i,
  // The assertion macros sample rst_ni in disable iff
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_ni,
  /* verilator lint_on SYNCASYNCNET */

  // Lookup of one type and its fields, at the first beat of a message
  input  logic                                        lookup_i,
  input  logic    [     TYPE_W-1:0]                   lookup_type_i,
  input  pkt_id_t                                     lookup_pkt_id_i,
  output logic    [TYPE_DATA_W-1:0]                   type_o,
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
  localparam int unsigned FIELD_IDX_W = TYPE_W + FIELD_W;

  typedef logic [TYPE_CODE_W-1:0] type_code_t;
  typedef logic [FIELD_CODE_W-1:0] field_code_t;

  type_code_t  [      TYPES-1:0] type_q;
  field_code_t [FIELD_WORDS-1:0] field_q;
  logic        [      TYPES-1:0] type_bad_q;
  logic        [FIELD_WORDS-1:0] field_bad_q;

  // ===========================================================================
  // Lookup port
  // ===========================================================================

  logic        [TYPE_DATA_W-1:0] lookup_type_data;
  logic                          lookup_type_ce;
  logic                          lookup_type_ue;
  type_code_t                    lookup_type_fix;
  logic        [     FIELDS-1:0] lookup_field_ce;
  logic        [     FIELDS-1:0] lookup_field_ue;
  field_code_t [     FIELDS-1:0] lookup_field_fix;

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

  for (genvar f = 0; f < FIELDS; f++) begin : g_lookup_field
    sgb_secded_dec #(
      .DATA_W(FIELD_DATA_W)
    ) u_dec (
      .code_i(field_q[{lookup_type_i, FIELD_W'(f)}]),
      .data_o(fields_o[f]),
      .ce_o  (lookup_field_ce[f]),
      .ue_o  (lookup_field_ue[f])
    );

    sgb_secded_enc #(
      .DATA_W(FIELD_DATA_W)
    ) u_enc (
      .data_i(fields_o[f]),
      .code_o(lookup_field_fix[f])
    );
  end

  // ===========================================================================
  // Host access
  // ===========================================================================

  logic                       host_type;
  logic                       host_field;
  logic                       host_valid;
  logic                       host_write_type;
  logic                       host_write_field;
  logic                       host_read_type;
  logic                       host_read_field;
  logic     [     TYPE_W-1:0] host_type_idx;
  logic     [FIELD_IDX_W-1:0] host_field_idx;
  reg_rsp_t                   rsp_q;

  // The response pulse is one cycle after the request, so a request still
  // shown during its own response is not performed twice.
  assign host_valid = reg_req_i.valid && !rsp_q.ready;
  assign host_type  = (reg_req_i.addr[15:8] == REG_BASE_TYPE[15:8])
                   && (reg_req_i.addr[7:6] == 2'b00) && (reg_req_i.addr[1:0] == 2'b00);
  assign host_field = (reg_req_i.addr[15:10] == REG_BASE_FIELD[15:10])
                   && (reg_req_i.addr[1:0] == 2'b00);

  assign host_type_idx = reg_req_i.addr[5:2];
  assign host_field_idx = reg_req_i.addr[9:2];
  assign host_write_type = host_valid && reg_req_i.write && host_type;
  assign host_write_field = host_valid && reg_req_i.write && host_field;
  assign host_read_type = host_valid && !reg_req_i.write && host_type;
  assign host_read_field = host_valid && !reg_req_i.write && host_field;

  // Register layouts
  logic        [ TYPE_DATA_W-1:0] host_type_data;
  logic        [FIELD_DATA_W-1:0] host_field_data;
  type_code_t                     host_type_code;
  field_code_t                    host_field_code;
  type_code_t                     host_type_stored;
  field_code_t                    host_field_stored;
  logic                           inject_done_type;
  logic                           inject_done_field;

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

  sgb_ecc_inject #(
    .CODE_W(TYPE_CODE_W),
    .ARRAY (ARR_TYPE)
  ) u_inject_type (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .inject_i(ecc_inject_i),
    .write_i (host_write_type),
    .code_i  (host_type_code),
    .code_o  (host_type_stored),
    .done_o  (inject_done_type)
  );

  sgb_ecc_inject #(
    .CODE_W(FIELD_CODE_W),
    .ARRAY (ARR_FIELD)
  ) u_inject_field (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .inject_i(ecc_inject_i),
    .write_i (host_write_field),
    .code_i  (host_field_code),
    .code_o  (host_field_stored),
    .done_o  (inject_done_field)
  );

  assign inject_done_o = inject_done_type | inject_done_field;

  // ===========================================================================
  // Side port: host reads, then scrub reads
  // ===========================================================================

  logic                   scrub_type_req;
  logic [     TYPE_W-1:0] scrub_type_addr;
  logic                   scrub_type_wrap;
  logic                   scrub_field_req;
  logic [FIELD_IDX_W-1:0] scrub_field_addr;
  logic                   scrub_field_wrap;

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

  sgb_scrub_walker #(
    .DEPTH(FIELD_WORDS)
  ) u_scrub_field (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .cfg_i (scrub_cfg_i),
    .idle_i(!(host_valid && host_field)),
    .req_o (scrub_field_req),
    .addr_o(scrub_field_addr),
    .wrap_o(scrub_field_wrap)
  );

  always_comb begin
    for (int unsigned a = 0; a < ARRAYS; a++) begin
      if (a == 32'(ARR_TYPE)) begin
        scrub_wrap_o[a] = scrub_type_wrap;
      end else if (a == 32'(ARR_FIELD)) begin
        scrub_wrap_o[a] = scrub_field_wrap;
      end else begin
        scrub_wrap_o[a] = 1'b0;
      end
    end
  end

  logic                           side_type_read;
  logic        [      TYPE_W-1:0] side_type_idx;
  logic        [ TYPE_DATA_W-1:0] side_type_data;
  logic                           side_type_ce;
  logic                           side_type_ue;
  type_code_t                     side_type_fix;
  logic                           side_field_read;
  logic        [ FIELD_IDX_W-1:0] side_field_idx;
  logic        [FIELD_DATA_W-1:0] side_field_data;
  logic                           side_field_ce;
  logic                           side_field_ue;
  field_code_t                    side_field_fix;

  assign side_type_read  = host_read_type | scrub_type_req;
  assign side_type_idx   = host_read_type ? host_type_idx : scrub_type_addr;
  assign side_field_read = host_read_field | scrub_field_req;
  assign side_field_idx  = host_read_field ? host_field_idx : scrub_field_addr;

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

  sgb_secded_dec #(
    .DATA_W(FIELD_DATA_W)
  ) u_side_field_dec (
    .code_i(field_q[side_field_idx]),
    .data_o(side_field_data),
    .ce_o  (side_field_ce),
    .ue_o  (side_field_ue)
  );

  sgb_secded_enc #(
    .DATA_W(FIELD_DATA_W)
  ) u_side_field_enc (
    .data_i(side_field_data),
    .code_o(side_field_fix)
  );

  // ===========================================================================
  // Register response
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q <= '0;
    end else begin
      rsp_q <= '0;
      if (host_valid) begin
        rsp_q.ready <= 1'b1;
        if (reg_req_i.write) begin
          rsp_q.error <= !(host_type || host_field);
        end else if (host_type) begin
          rsp_q.rdata <= {20'd0, side_type_data[10:3], 1'b0, side_type_data[2:0]};
        end else if (host_field) begin
          rsp_q.rdata <= {15'd0, side_field_data};
        end
      end
    end
  end

  assign reg_rsp_o = rsp_q;

  // ===========================================================================
  // Words, write-back and bad marks
  // ===========================================================================

  // A host write wins over a write-back of the same word in the same cycle,
  // which cancels the write-back.
  logic [      TYPES-1:0] type_ce;
  logic [      TYPES-1:0] type_ue;
  logic [FIELD_WORDS-1:0] field_ce;
  logic [FIELD_WORDS-1:0] field_ue;

  always_comb begin
    type_ce  = '0;
    type_ue  = '0;
    field_ce = '0;
    field_ue = '0;
    if (lookup_i) begin
      type_ce[lookup_type_i] = lookup_type_ce;
      type_ue[lookup_type_i] = lookup_type_ue;
      for (int unsigned f = 0; f < FIELDS; f++) begin
        field_ce[{lookup_type_i, FIELD_W'(f)}] = lookup_field_ce[f];
        field_ue[{lookup_type_i, FIELD_W'(f)}] = lookup_field_ue[f];
      end
    end
    if (side_type_read) begin
      type_ce[side_type_idx] = type_ce[side_type_idx] | side_type_ce;
      type_ue[side_type_idx] = type_ue[side_type_idx] | side_type_ue;
    end
    if (side_field_read) begin
      field_ce[side_field_idx] = field_ce[side_field_idx] | side_field_ce;
      field_ue[side_field_idx] = field_ue[side_field_idx] | side_field_ue;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      type_q     <= '0;
      type_bad_q <= '0;
    end else begin
      for (int unsigned t = 0; t < TYPES; t++) begin
        if (host_write_type && (host_type_idx == TYPE_W'(t))) begin
          type_q[t]     <= host_type_stored;
          type_bad_q[t] <= 1'b0;
        end else begin
          if (lookup_i && lookup_type_ce && (lookup_type_i == TYPE_W'(t))) begin
            type_q[t] <= lookup_type_fix;
          end else if (side_type_read && side_type_ce && (side_type_idx == TYPE_W'(t))) begin
            type_q[t] <= side_type_fix;
          end
          if (type_ue[t]) begin
            type_bad_q[t] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      field_q     <= '0;
      field_bad_q <= '0;
    end else begin
      for (int unsigned w = 0; w < FIELD_WORDS; w++) begin
        if (host_write_field && (host_field_idx == FIELD_IDX_W'(w))) begin
          field_q[w]     <= host_field_stored;
          field_bad_q[w] <= 1'b0;
        end else begin
          if (lookup_i && (lookup_type_i == TYPE_W'(w / FIELDS)) && lookup_field_ce[w%FIELDS]) begin
            field_q[w] <= lookup_field_fix[w%FIELDS];
          end else if (side_field_read && side_field_ce && (side_field_idx == FIELD_IDX_W'(w))) begin
            field_q[w] <= side_field_fix;
          end
          if (field_ue[w]) begin
            field_bad_q[w] <= 1'b1;
          end
        end
      end
    end
  end

  assign table_bad_o = (|type_bad_q) | (|field_bad_q);

  // ===========================================================================
  // ECC events of the cycle
  // ===========================================================================

  // Every read that finds an error counts, a word already known to be bad
  // included. A word that turns bad gives TABLE_CORRUPT once.
  logic                   lookup_type_new_ue;
  logic                   side_type_new_ue;
  logic                   side_field_new_ue;
  logic [     FIELDS-1:0] lookup_field_new_ue;
  logic [ECC_COUNT_W-1:0] type_ce_count;
  logic [ECC_COUNT_W-1:0] type_ue_count;
  logic [ECC_COUNT_W-1:0] field_ce_count;
  logic [ECC_COUNT_W-1:0] field_ue_count;

  assign lookup_type_new_ue = lookup_i && lookup_type_ue && !type_bad_q[lookup_type_i];
  assign side_type_new_ue   = side_type_read && side_type_ue && !type_bad_q[side_type_idx];
  assign side_field_new_ue  = side_field_read && side_field_ue && !field_bad_q[side_field_idx];

  always_comb begin
    type_ce_count  = ECC_COUNT_W'(lookup_i && lookup_type_ce)
                   + ECC_COUNT_W'(side_type_read && side_type_ce);
    type_ue_count  = ECC_COUNT_W'(lookup_i && lookup_type_ue)
                   + ECC_COUNT_W'(side_type_read && side_type_ue);
    field_ce_count = ECC_COUNT_W'(side_field_read && side_field_ce)
                   + count_ones(COUNT_ONES_N'(lookup_field_ce & {FIELDS{lookup_i}}));
    field_ue_count = ECC_COUNT_W'(side_field_read && side_field_ue)
                   + count_ones(COUNT_ONES_N'(lookup_field_ue & {FIELDS{lookup_i}}));
    for (int unsigned f = 0; f < FIELDS; f++) begin
      lookup_field_new_ue[f] = lookup_i && lookup_field_ue[f]
                            && !field_bad_q[{lookup_type_i, FIELD_W'(f)}];
    end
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
  logic                   lookup_field_ue_any;
  logic                   lookup_field_ce_any;
  logic [    FIELD_W-1:0] lookup_field_ue_first;
  logic [    FIELD_W-1:0] lookup_field_ce_first;
  logic                   pick_valid;
  logic                   pick_ue;
  logic                   pick_field;
  logic                   pick_lookup;
  logic [FIELD_IDX_W-1:0] pick_index;

  always_comb begin
    lookup_field_ue_any   = 1'b0;
    lookup_field_ce_any   = 1'b0;
    lookup_field_ue_first = '0;
    lookup_field_ce_first = '0;
    for (int f = FIELDS - 1; f >= 0; f--) begin
      if (lookup_field_new_ue[f]) begin
        lookup_field_ue_any   = 1'b1;
        lookup_field_ue_first = FIELD_W'(f);
      end
      if (lookup_i && lookup_field_ce[f]) begin
        lookup_field_ce_any   = 1'b1;
        lookup_field_ce_first = FIELD_W'(f);
      end
    end
  end

  logic [FIELD_IDX_W-1:0] lookup_type_word;
  logic [FIELD_IDX_W-1:0] side_type_word;
  logic [FIELD_IDX_W-1:0] lookup_field_ue_word;
  logic [FIELD_IDX_W-1:0] lookup_field_ce_word;

  assign lookup_type_word     = FIELD_IDX_W'(lookup_type_i);
  assign side_type_word       = FIELD_IDX_W'(side_type_idx);
  assign lookup_field_ue_word = {lookup_type_i, lookup_field_ue_first};
  assign lookup_field_ce_word = {lookup_type_i, lookup_field_ce_first};

  // Lower of a lookup word and a side word, flagged when the lookup's
  typedef struct packed {
    logic                   valid;
    logic                   lookup;
    logic [FIELD_IDX_W-1:0] index;
  } pick_t;

  function automatic pick_t lower(input logic a_valid, input logic [FIELD_IDX_W-1:0] a_index,
                                  input logic b_valid, input logic [FIELD_IDX_W-1:0] b_index);
    if (a_valid && (!b_valid || (a_index <= b_index))) begin
      return '{valid: 1'b1, lookup: 1'b1, index: a_index};
    end
    return '{valid: b_valid, lookup: 1'b0, index: b_index};
  endfunction

  always_comb begin
    pick_t type_ue_pick;
    pick_t field_ue_pick;
    pick_t type_ce_pick;
    pick_t field_ce_pick;
    pick_t pick;

    type_ue_pick = lower(lookup_type_new_ue, lookup_type_word, side_type_new_ue, side_type_word);
    field_ue_pick =
      lower(lookup_field_ue_any, lookup_field_ue_word, side_field_new_ue, side_field_idx);
    type_ce_pick = lower(lookup_i && lookup_type_ce, lookup_type_word,
                         side_type_read && side_type_ce, side_type_word);
    field_ce_pick = lower(lookup_field_ce_any, lookup_field_ce_word,
                          side_field_read && side_field_ce, side_field_idx);

    pick_ue = 1'b0;
    pick_field = 1'b0;
    if (type_ue_pick.valid) begin
      pick    = type_ue_pick;
      pick_ue = 1'b1;
    end else if (field_ue_pick.valid) begin
      pick       = field_ue_pick;
      pick_ue    = 1'b1;
      pick_field = 1'b1;
    end else if (type_ce_pick.valid) begin
      pick = type_ce_pick;
    end else begin
      pick       = field_ce_pick;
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
        fault_q.array <= pick_field ? 8'(ARR_FIELD) : 8'(ARR_TYPE);
        fault_q.index <= 16'(pick_index);
        // Scrub and host reads carry no packet
        if (pick_lookup) begin
          fault_q.pkt_id <= lookup_pkt_id_i;
        end
      end
    end
  end

  assign fault_o = fault_q;

  // ===========================================================================
  // Initialization
  // ===========================================================================

  // The all-zero codeword is valid, so the reset value is the empty table
  logic init_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= 1'b1;
    end
  end

  assign init_done_o = init_done_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic pick_known_bad;

  assign pick_known_bad = pick_field ? field_bad_q[pick_index] : type_bad_q[TYPE_W'(pick_index)];

  `SGB_ASSERT_KNOWN(a_lookup_known, lookup_i)
  `SGB_ASSERT_KNOWN(a_req_known, reg_req_i.valid)
  `SGB_ASSERT(a_rsp_one_cycle, reg_rsp_o.ready |=> !reg_rsp_o.ready)
  `SGB_ASSERT(a_no_write_in_lookup, !(lookup_i && (host_write_type || host_write_field)))
  `SGB_ASSERT(a_one_side_read_type, !(host_read_type && scrub_type_req))
  `SGB_ASSERT(a_one_side_read_field, !(host_read_field && scrub_field_req))
  `SGB_ASSERT(a_fault_entry_counted, fault_q.valid |-> ecc_count_q != '0)
  `SGB_ASSERT(a_bad_word_reported_once, pick_valid && pick_ue |-> !pick_known_bad)

endmodule
