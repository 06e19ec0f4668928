// =============================================================================
// sgb_output_fifo_props.sv : order and occupancy of the output FIFO
// =============================================================================

module sgb_output_fifo_props
  import sgb_pkg::*;
#(
  localparam int unsigned RECORDS = OUT_FIFO_RECORDS,
  localparam int unsigned PTR_W = $clog2(RECORDS),
  localparam int unsigned COUNT_W = $clog2(RECORDS + 1),
  localparam int unsigned BEAT_CODE_W = DATA_W + secded_check_w(DATA_W),
  localparam int unsigned CODE_W = RECORD_BEATS * BEAT_CODE_W,
  localparam type record_t = logic [RECORD_BEATS-1:0][DATA_W-1:0]
) (
  input logic clk_i,
  input logic rst_ni,

  input logic [RECORD_BEATS-1:0][DATA_W-1:0] record_i,
  input logic                                record_valid_i,
  input logic [     COUNT_W-1:0]             occupancy_o,

  input logic [DATA_W-1:0] m_axis_tdata_o,
  input logic              m_axis_tvalid_o,
  input logic              m_axis_tlast_o,
  input logic              m_axis_tready_i,

  input ecc_inject_t ecc_inject_i,

  // Stage registers
  input logic    [  PTR_W-1:0] write_ptr_q,
  input logic    [  PTR_W-1:0] read_ptr_q,
  input logic    [COUNT_W-1:0] ram_count_q,
  input logic    [COUNT_W-1:0] occupancy_q,
  input logic                  land_q,
  input logic                  staged_valid_q,
  input logic                  out_valid_q,
  input logic                  out_beat_q,
  input logic                  write_valid_q,
  input logic    [  PTR_W-1:0] write_entry_q,
  input record_t               write_record_q,
  input record_t               out_record_q,
  input record_t               staged_record_q,
  input record_t               land_record,

  // Free choice, left open in the proof
  input logic watch_i,

  // Tied to the RAM abstraction by the proof script
  input logic              ram_held_i,
  input logic [ PTR_W-1:0] ram_held_addr_i,
  input logic [CODE_W-1:0] ram_held_word_i
);

  `include "sgb_formal.svh"

`SGB_FORMAL_START

  localparam logic [COUNT_W-1:0] FULL = COUNT_W'(RECORDS);

  // ===========================================================================
  // Environment
  // ===========================================================================

  // The decision unit queues a record only into a free entry. A single-bit
  // injection is corrected on the read, a double one corrupts the record on
  // purpose.
  `SGB_ENV(env_room, !record_valid_i || (occupancy_o < FULL))
  `SGB_ENV(env_single_flip, !ecc_inject_i.double_bit)

  // ===========================================================================
  // Watched record choice
  // ===========================================================================

  logic watch;

`ifdef FORMAL
  assign watch = watch_i;
`else
  always_ff @(posedge clk_i) watch <= 1'($urandom_range(0, 3) == 0);
`endif

  // ===========================================================================
  // Occupancy and beat model
  // ===========================================================================

  logic               beat_out;
  logic               record_out;
  logic               second_beat_q;
  logic [COUNT_W-1:0] held_q;

  assign beat_out   = m_axis_tvalid_o && m_axis_tready_i;
  assign record_out = beat_out && second_beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      second_beat_q <= 1'b0;
      held_q        <= '0;
    end else begin
      if (beat_out) begin
        second_beat_q <= !second_beat_q;
      end
      held_q <= held_q + COUNT_W'(record_valid_i) - COUNT_W'(record_out);
    end
  end

  // ===========================================================================
  // Watched record
  // ===========================================================================

  logic                  watch_start;
  logic                  watching_q;
  record_t               watched_q;
  logic    [COUNT_W-1:0] ahead_q;
  logic                  watched_at_head;

  assign watch_start     = watch && record_valid_i && !watching_q;
  assign watched_at_head = watching_q && (ahead_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watching_q <= 1'b0;
      watched_q  <= '0;
      ahead_q    <= '0;
    end else if (watching_q) begin
      if (watched_at_head && record_out) begin
        watching_q <= 1'b0;
      end else if (record_out) begin
        ahead_q <= ahead_q - 1'b1;
      end
    end else if (watch_start) begin
      watching_q <= 1'b1;
      watched_q  <= record_i;
      ahead_q    <= held_q - COUNT_W'(record_out);
    end
  end

  // ===========================================================================
  // Hold model
  // ===========================================================================

  logic              stalled_q;
  logic [DATA_W-1:0] stalled_data_q;
  logic              stalled_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stalled_q      <= 1'b0;
      stalled_data_q <= '0;
      stalled_last_q <= 1'b0;
    end else begin
      stalled_q      <= m_axis_tvalid_o && !m_axis_tready_i;
      stalled_data_q <= m_axis_tdata_o;
      stalled_last_q <= m_axis_tlast_o;
    end
  end

  logic output_unchanged;

  assign output_unchanged = m_axis_tvalid_o && (m_axis_tdata_o == stalled_data_q)
                            && (m_axis_tlast_o == stalled_last_q);

  // ===========================================================================
  // Properties
  // ===========================================================================

  `SGB_PROVE(occupancy_exact, occupancy_o == held_q)
  `SGB_PROVE(occupancy_bounded, held_q <= FULL)
  `SGB_PROVE(last_on_second_beat, !m_axis_tvalid_o || (m_axis_tlast_o == second_beat_q))
  `SGB_PROVE(watched_inside, !watching_q || (ahead_q < held_q))
  `SGB_PROVE(watched_first_beat,
             !(watched_at_head && beat_out && !second_beat_q) || (m_axis_tdata_o == watched_q[0]))
  `SGB_PROVE(watched_second_beat,
             !(watched_at_head && beat_out && second_beat_q) || (m_axis_tdata_o == watched_q[1]))
  `SGB_PROVE(output_held, !stalled_q || output_unchanged)

  // Stage invariants of the FIFO itself
  `SGB_PROVE(
    stages_sum,
    32'(occupancy_q) == 32'(write_valid_q) + 32'(ram_count_q) + 32'(land_q)
    + 32'(staged_valid_q) + 32'(out_valid_q))
  `SGB_PROVE(pointers_follow_count,
             PTR_W'(write_ptr_q - read_ptr_q) == PTR_W'(ram_count_q) + PTR_W'(write_valid_q))
  `SGB_PROVE(ram_bounded, ram_count_q <= FULL)
  `SGB_PROVE(write_entry_follows,
             !write_valid_q || (write_entry_q == read_ptr_q + PTR_W'(ram_count_q)))
  `SGB_PROVE(beat_exact, out_beat_q == second_beat_q)
  `SGB_PROVE(landing_into_empty_stage, !land_q || !staged_valid_q)
  `SGB_PROVE(no_beat_without_record, out_valid_q || !out_beat_q)

  // ===========================================================================
  // Watched record position
  // ===========================================================================

  // Where the watched record sits, from the oldest stage on: out, staged,
  // landing, RAM, write stage. The proof needs these to close the induction.
  logic [COUNT_W-1:0] before_ram;
  logic [COUNT_W-1:0] ram_rank;
  logic               in_out;
  logic               in_staged;
  logic               in_landing;
  logic               in_ram;
  logic               in_write;

  assign before_ram = COUNT_W'(out_valid_q) + COUNT_W'(staged_valid_q) + COUNT_W'(land_q);
  assign ram_rank = ahead_q - before_ram;
  assign in_out = watching_q && out_valid_q && (ahead_q == '0);
  assign in_staged = watching_q && staged_valid_q && (ahead_q == COUNT_W'(out_valid_q));
  assign in_landing = watching_q && land_q
                      && (ahead_q == COUNT_W'(out_valid_q) + COUNT_W'(staged_valid_q));
  assign in_ram = watching_q && (ahead_q >= before_ram) && (ram_rank < ram_count_q);
  assign in_write = watching_q && write_valid_q && (ahead_q == before_ram + ram_count_q);

  // The proof script hands watch_write to the RAM abstraction, which then
  // keeps the watched record as it is written
  logic watch_write;

  assign watch_write = in_write;

  `SGB_PROVE(watched_somewhere,
             !watching_q || in_out || in_staged || in_landing || in_ram || in_write)
  `SGB_PROVE(watched_out_stage, !in_out || (out_record_q == watched_q))
  `SGB_PROVE(watched_staged, !in_staged || (staged_record_q == watched_q))
  `SGB_PROVE(watched_landing, !in_landing || (land_record == watched_q))
  `SGB_PROVE(watched_write_stage, !in_write || (write_record_q == watched_q))

`ifdef FORMAL
  record_t                    held_record;
  logic    [RECORD_BEATS-1:0] held_ce;
  logic    [RECORD_BEATS-1:0] held_ue;

  for (genvar b = 0; b < RECORD_BEATS; b++) begin : g_held
    sgb_secded_dec #(
      .DATA_W(DATA_W)
    ) u_dec (
      .code_i(ram_held_word_i[b*BEAT_CODE_W+:BEAT_CODE_W]),
      .data_o(held_record[b]),
      .ce_o  (held_ce[b]),
      .ue_o  (held_ue[b])
    );
  end

  logic ram_word_kept;

  assign ram_word_kept = ram_held_i && (ram_held_addr_i == read_ptr_q + PTR_W'(ram_rank))
                         && (held_record == watched_q) && (held_ue == '0);

  `SGB_PROVE(watched_ram_word, !in_ram || ram_word_kept)
`endif

endmodule

bind sgb_output_fifo sgb_output_fifo_props u_props (
  .watch_i        (),
  .ram_held_i     (),
  .ram_held_addr_i(),
  .ram_held_word_i(),
  .*
);
