// =============================================================================
// sgb_output_fifo.sv : record FIFO and m_axis beat output
// =============================================================================

module sgb_output_fifo
  import sgb_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input  logic [              RECORD_BEATS-1:0][DATA_W-1:0] record_i,
  input  logic                                              record_valid_i,
  output logic [$clog2(OUT_FIFO_RECORDS+1)-1:0]             occupancy_o,

  output logic [DATA_W-1:0] m_axis_tdata_o,
  output logic [KEEP_W-1:0] m_axis_tkeep_o,
  output logic              m_axis_tvalid_o,
  output logic              m_axis_tlast_o,
  input  logic              m_axis_tready_i,

  input  ecc_inject_t                                ecc_inject_i,
  output logic                                       inject_done_o,
  output logic        [            RECORD_BEATS-1:0] ecc_ce_o,
  output logic        [            RECORD_BEATS-1:0] ecc_ue_o,
  output logic        [$clog2(OUT_FIFO_RECORDS)-1:0] ecc_entry_o,
  output pkt_id_t                                    ecc_pkt_id_o
);

  `include "sgb_assert.svh"

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned RECORDS = OUT_FIFO_RECORDS;
  localparam int unsigned PTR_W = $clog2(RECORDS);
  localparam int unsigned COUNT_W = $clog2(RECORDS + 1);
  localparam int unsigned BEAT_CODE_W = DATA_W + secded_check_w(DATA_W);
  localparam int unsigned CODE_W = RECORD_BEATS * BEAT_CODE_W;

  typedef logic [RECORD_BEATS-1:0][DATA_W-1:0] record_t;

  // ===========================================================================
  // Output stage and staging register
  // ===========================================================================

  // A record passes the write stage, the RAM and the staging register on its
  // way out. With the RAM path empty it skips ahead, so an idle FIFO adds no
  // cycle.
  logic                  out_valid_q;
  logic                  out_beat_q;
  record_t               out_record_q;
  logic                  staged_valid_q;
  record_t               staged_record_q;

  logic    [  PTR_W-1:0] write_ptr_q;
  logic    [  PTR_W-1:0] read_ptr_q;
  logic    [COUNT_W-1:0] ram_count_q;
  logic                  land_q;
  logic    [COUNT_W-1:0] occupancy_q;
  logic                  write_valid_q;
  logic    [  PTR_W-1:0] write_entry_q;
  record_t               write_record_q;

  logic                  out_free;
  logic                  last_beat_done;
  logic                  staged_to_out;
  logic                  in_to_out;
  logic                  in_to_staged;
  logic                  in_to_ram;
  logic                  inject_armed;
  logic                  read_issue;
  record_t               land_record;

  assign last_beat_done = out_valid_q && out_beat_q && m_axis_tready_i;
  assign out_free = !out_valid_q || last_beat_done;
  assign staged_to_out = out_free && staged_valid_q;

  // While an injection is armed for this array every record is stored, so
  // that one takes the flip.
  assign inject_armed = ecc_inject_i.arm && (ecc_inject_i.array == ARR_OUT_FIFO);
  assign in_to_out      = record_valid_i && out_free && !staged_valid_q && !land_q
                          && (ram_count_q == '0) && !write_valid_q && !inject_armed;
  assign in_to_staged   = record_valid_i && !in_to_out && !land_q && (ram_count_q == '0)
                          && !write_valid_q && (!staged_valid_q || staged_to_out)
                          && !inject_armed;
  assign in_to_ram = record_valid_i && !in_to_out && !in_to_staged;
  assign read_issue = (ram_count_q != '0) && !land_q && (!staged_valid_q || staged_to_out);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q    <= 1'b0;
      out_beat_q     <= 1'b0;
      staged_valid_q <= 1'b0;
      write_ptr_q    <= '0;
      read_ptr_q     <= '0;
      ram_count_q    <= '0;
      land_q         <= 1'b0;
      occupancy_q    <= '0;
      write_valid_q  <= 1'b0;
    end else begin
      if (out_valid_q && m_axis_tready_i && !out_beat_q) begin
        out_beat_q <= 1'b1;
      end else if (out_free) begin
        out_beat_q <= 1'b0;
      end
      if (out_free) begin
        out_valid_q <= staged_valid_q || in_to_out;
      end

      if (land_q || in_to_staged) begin
        staged_valid_q <= 1'b1;
      end else if (staged_to_out) begin
        staged_valid_q <= 1'b0;
      end

      // A record that passes by the RAM still takes its entry number, so a
      // record's entry is its position in the order of records modulo 32.
      if (record_valid_i) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (read_issue || in_to_out || in_to_staged) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      if (write_valid_q && !read_issue) begin
        ram_count_q <= ram_count_q + 1'b1;
      end else if (read_issue && !write_valid_q) begin
        ram_count_q <= ram_count_q - 1'b1;
      end
      land_q        <= read_issue;
      write_valid_q <= in_to_ram;

      if (record_valid_i && !last_beat_done) begin
        occupancy_q <= occupancy_q + 1'b1;
      end else if (last_beat_done && !record_valid_i) begin
        occupancy_q <= occupancy_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_free) begin
      out_record_q <= staged_valid_q ? staged_record_q : record_i;
    end
    if (land_q) begin
      staged_record_q <= land_record;
    end else if (in_to_staged) begin
      staged_record_q <= record_i;
    end
    if (in_to_ram) begin
      write_entry_q  <= write_ptr_q;
      write_record_q <= record_i;
    end
  end

  assign occupancy_o     = occupancy_q;
  assign m_axis_tdata_o  = out_record_q[out_beat_q];
  assign m_axis_tkeep_o  = '1;
  assign m_axis_tvalid_o = out_valid_q;
  assign m_axis_tlast_o  = out_beat_q;

  // ===========================================================================
  // Record RAM
  // ===========================================================================

  // A record bound for the RAM is encoded from the write stage. Encoding the
  // incoming record missed 320 MHz, because score_i reaches it through the
  // threshold compare and the admission.

  logic [      CODE_W-1:0] write_code;
  logic [      CODE_W-1:0] write_code_injected;
  logic [       PTR_W-1:0] land_entry_q;
  logic [      CODE_W-1:0] read_code;
  logic [RECORD_BEATS-1:0] beat_ce;
  logic [RECORD_BEATS-1:0] beat_ue;

  for (genvar b = 0; b < RECORD_BEATS; b++) begin : g_beat
    sgb_secded_enc #(
      .DATA_W(DATA_W)
    ) u_enc (
      .data_i(write_record_q[b]),
      .code_o(write_code[b*BEAT_CODE_W+:BEAT_CODE_W])
    );

    sgb_secded_dec #(
      .DATA_W(DATA_W)
    ) u_dec (
      .code_i(read_code[b*BEAT_CODE_W+:BEAT_CODE_W]),
      .data_o(land_record[b]),
      .ce_o  (beat_ce[b]),
      .ue_o  (beat_ue[b])
    );
  end

  // Injected positions count within the codeword of beat 0
  sgb_ecc_inject #(
    .CODE_W(BEAT_CODE_W),
    .ARRAY (ARR_OUT_FIFO)
  ) u_inject (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .inject_i(ecc_inject_i),
    .write_i (write_valid_q),
    .code_i  (write_code[BEAT_CODE_W-1:0]),
    .code_o  (write_code_injected[BEAT_CODE_W-1:0]),
    .done_o  (inject_done_o)
  );

  assign write_code_injected[CODE_W-1:BEAT_CODE_W] = write_code[CODE_W-1:BEAT_CODE_W];

  always_ff @(posedge clk_i) begin
    if (read_issue) begin
      land_entry_q <= read_ptr_q;
    end
  end

  sgb_ram_1r1w #(
    .WIDTH(CODE_W),
    .DEPTH(RECORDS)
  ) u_ram (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .we_i   (write_valid_q),
    .waddr_i(write_entry_q),
    .wdata_i(write_code_injected),
    .re_i   (read_issue),
    .raddr_i(read_ptr_q),
    .rdata_o(read_code)
  );

  // A record is read once, so a corrected word is not written back. An
  // uncorrectable one still leaves, to keep the record framing whole.
  assign ecc_ce_o     = land_q ? beat_ce : '0;
  assign ecc_ue_o     = land_q ? beat_ue : '0;
  assign ecc_entry_o  = land_entry_q;

  // The packet ID is taken from beat 0 of the record as read
  assign ecc_pkt_id_o = land_record[0][DATA_W-1-:PKT_ID_W];

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic [31:0] stage_records;

  assign stage_records = 32'(write_valid_q) + 32'(ram_count_q) + 32'(land_q) + 32'(staged_valid_q)
                         + 32'(out_valid_q);

  `SGB_ASSERT(no_overfill, record_valid_i |-> occupancy_q < COUNT_W'(RECORDS))
  `SGB_ASSERT(ram_bounded, ram_count_q <= COUNT_W'(RECORDS))
  `SGB_ASSERT(pointers_follow_count,
              PTR_W'(write_ptr_q - read_ptr_q) == PTR_W'(ram_count_q) + PTR_W'(write_valid_q))
  `SGB_ASSERT(ram_not_full_on_write, write_valid_q |-> ram_count_q < COUNT_W'(RECORDS))
  `SGB_ASSERT(write_entry_follows,
              write_valid_q |-> write_entry_q == PTR_W'(read_ptr_q + PTR_W'(ram_count_q)))
  `SGB_ASSERT(landing_has_room, land_q |-> !staged_valid_q || staged_to_out)
  `SGB_ASSERT(occupancy_covers_stages, 32'(occupancy_q) == stage_records)
  `SGB_ASSERT(axis_held, m_axis_tvalid_o && !m_axis_tready_i |=> m_axis_tvalid_o && $stable
                         (m_axis_tdata_o) && $stable(m_axis_tlast_o))
  `SGB_ASSERT_KNOWN(record_valid_known, record_valid_i)
  `SGB_ASSERT_KNOWN(tready_known, m_axis_tready_i)

endmodule
