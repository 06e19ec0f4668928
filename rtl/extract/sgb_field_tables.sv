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
  input  logic                                     lookup_i,
  input  logic [     TYPE_W-1:0]                   lookup_type_i,
  output logic [TYPE_DATA_W-1:0]                   type_o,
  output logic [     FIELDS-1:0][FIELD_DATA_W-1:0] fields_o,

  // Any word uncorrectable and not yet rewritten
  output logic table_bad_o,

  input  reg_req_t                 reg_req_i,
  output reg_rsp_t                 reg_rsp_o,
  output fault_t                   fault_o,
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
  localparam int unsigned EVENTS = TYPES + FIELD_WORDS;
  localparam int unsigned EVENT_W = $clog2(EVENTS);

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
  // Faults
  // ===========================================================================

  // Events wait in one pending bit per word, and one is reported per cycle.
  // An uncorrectable word is reported once, when it first turns bad.
  logic [ EVENTS-1:0] ce_pending_q;
  logic [ EVENTS-1:0] ue_pending_q;
  logic [ EVENTS-1:0] ce_new;
  logic [ EVENTS-1:0] ue_new;
  logic               report_ue;
  logic               report_ce;
  logic [EVENT_W-1:0] ue_index;
  logic [EVENT_W-1:0] ce_index;
  logic [EVENT_W-1:0] report_index;
  logic [ EVENTS-1:0] report_clear;

  assign ce_new = {field_ce, type_ce};
  assign ue_new = {field_ue & ~field_bad_q, type_ue & ~type_bad_q};

  always_comb begin
    report_ue = 1'b0;
    report_ce = 1'b0;
    ue_index  = '0;
    ce_index  = '0;
    for (int i = EVENTS - 1; i >= 0; i--) begin
      if (ue_pending_q[i]) begin
        report_ue = 1'b1;
        ue_index  = EVENT_W'(i);
      end
      if (ce_pending_q[i]) begin
        report_ce = 1'b1;
        ce_index  = EVENT_W'(i);
      end
    end
  end

  assign report_index = report_ue ? ue_index : ce_index;

  always_comb begin
    report_clear = '0;
    if (report_ue || report_ce) begin
      report_clear[report_index] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ue_pending_q <= '0;
      ce_pending_q <= '0;
    end else begin
      ue_pending_q <= (ue_pending_q & ~(report_ue ? report_clear : '0)) | ue_new;
      ce_pending_q <= (ce_pending_q & ~((!report_ue && report_ce) ? report_clear : '0)) | ce_new;
    end
  end

  fault_t fault_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_q <= '0;
    end else begin
      fault_q <= '0;
      if (report_ue || report_ce) begin
        fault_q.valid <= 1'b1;
        fault_q.code  <= report_ue ? FAULT_TABLE_CORRUPT : FAULT_ECC_CORRECTED;
        if (report_index < EVENT_W'(TYPES)) begin
          fault_q.array <= 8'(ARR_TYPE);
          fault_q.index <= 16'(report_index);
        end else begin
          fault_q.array <= 8'(ARR_FIELD);
          fault_q.index <= 16'(report_index - EVENT_W'(TYPES));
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

  `SGB_ASSERT_KNOWN(a_lookup_known, lookup_i)
  `SGB_ASSERT_KNOWN(a_req_known, reg_req_i.valid)
  `SGB_ASSERT(a_rsp_one_cycle, reg_rsp_o.ready |=> !reg_rsp_o.ready)
  `SGB_ASSERT(a_no_write_in_lookup, !(lookup_i && (host_write_type || host_write_field)))

endmodule
