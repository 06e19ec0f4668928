// =============================================================================
// sgb_context_drain.sv : committed SCB entries to the state RAM
// =============================================================================

module sgb_context_drain
  import sgb_pkg::*;
  import sgb_context_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Head entry of the committed part of the ring
  input  logic pending_i,
  input  logic modified_i,
  output logic skip_o,

  // SCB read port, taken when the lookup leaves it free
  input  logic             port_busy_i,
  output logic             read_o,
  input  logic [ROW_W-1:0] scb_row_i,

  // State RAM write
  output logic                       write_o,
  output context_t                   write_ctx_o,
  output logic                       write_poison_o,
  input  logic                       write_grant_i,
  output logic                       done_o,
  output logic                       ce_o,
  output logic                       ue_o,
  output logic     [ECC_COUNT_W-1:0] ce_count_o,
  output logic     [ECC_COUNT_W-1:0] ue_count_o
);

  `include "sgb_assert.svh"

  drain_phase_e                     phase_q;
  logic         [        ROW_W-1:0] row_q;
  context_t                         row_ctx;
  logic                             row_poison;
  logic         [ROW_CODEWORDS-1:0] word_ce;
  logic         [ROW_CODEWORDS-1:0] word_ue;

  // Entries that no write-back modified are passed over without a write
  assign skip_o = (phase_q == DRAIN_IDLE) && pending_i && !modified_i;
  assign read_o = (phase_q == DRAIN_IDLE) && pending_i && modified_i && !port_busy_i;

  sgb_context_row_dec u_dec (
    .row_i    (row_q),
    .ctx_o    (row_ctx),
    .poison_o (row_poison),
    .ce_o     (ce_o),
    .ue_o     (ue_o),
    .word_ce_o(word_ce),
    .word_ue_o(word_ue)
  );

  // Counted once, when the write is granted
  assign ce_count_o     = done_o ? codeword_count(word_ce) : '0;
  assign ue_count_o     = done_o ? codeword_count(word_ue) : '0;

  // An uncorrectable entry is written as a poisoned empty row
  assign write_o        = phase_q == DRAIN_WRITE;
  assign write_ctx_o    = ue_o ? '0 : row_ctx;
  assign write_poison_o = ue_o || row_poison;
  assign done_o         = write_o && write_grant_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= DRAIN_IDLE;
    end else begin
      unique case (phase_q)
        DRAIN_IDLE: begin
          if (read_o) begin
            phase_q <= DRAIN_CAPTURE;
          end
        end
        DRAIN_CAPTURE: begin
          phase_q <= DRAIN_WRITE;
        end
        DRAIN_WRITE: begin
          if (done_o) begin
            phase_q <= DRAIN_IDLE;
          end
        end
        default: begin
          phase_q <= DRAIN_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (phase_q == DRAIN_CAPTURE) begin
      row_q <= scb_row_i;
    end
  end

  `SGB_ASSERT(read_only_when_free, read_o |-> !port_busy_i)
  `SGB_ASSERT_KNOWN(pending_known, pending_i)

endmodule
