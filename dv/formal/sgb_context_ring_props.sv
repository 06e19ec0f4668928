// =============================================================================
// sgb_context_ring_props.sv : SCB entry ownership and commit drain
// =============================================================================

module sgb_context_ring_props
  import sgb_pkg::*;
  import sgb_context_pkg::*;
#(
  parameter  int unsigned INSTRUMENTS = 1024,
  localparam int unsigned ROW_ADDR_W  = (INSTRUMENTS > 1) ? $clog2(INSTRUMENTS) : 1
) (
  input logic clk_i,
  input logic rst_ni,
  input logic init_done_i,

  input logic   alloc_i,
  input instr_t alloc_slot_i,
  input logic   alloc_clear_i,
  input logic   alloc_lost_i,
  input logic   full_o,

  input ctx_wb_t wb_i,
  input logic    wb_valid_i,

  input ctx_token_t token_i,
  input logic       token_valid_i,

  input logic                  state_write_o,
  input logic [ROW_ADDR_W-1:0] state_write_index_o,

  // Pointers and entry owners
  input ring_ptr_t                   head_q,
  input ring_ptr_t                   commit_q,
  input ring_ptr_t                   tail_q,
  input ring_ptr_t                   committed_len,
  input ring_ptr_t                   ring_len,
  input logic      [  SCB_IDX_W-1:0] head_index,
  input instr_t    [SCB_ENTRIES-1:0] meta_slot_q,
  input logic      [SCB_ENTRIES-1:0] meta_host_q,
  input logic                        clear_pending_q,
  input logic                        group_open_q,
  input logic                        drain_skip,
  input logic                        drain_done,

  // Free choice, left open in the proof
  input logic watch_i
);

  `include "sgb_formal.svh"

`SGB_FORMAL_START

  localparam ring_ptr_t ENTRIES = ring_ptr_t'(SCB_ENTRIES);

  logic drain_step;

  assign drain_step = drain_skip || drain_done;

  // ===========================================================================
  // Environment
  // ===========================================================================

  // The lookup allocates only into a ring with room, never beside a token,
  // before initialization or while a host clear is pending. A host clear
  // opens its own group.
  logic wb_speculative;

  assign wb_speculative = ({1'b0, SCB_IDX_W'(wb_i.ctx_id - head_index)} >= committed_len)
                          && ({1'b0, SCB_IDX_W'(wb_i.ctx_id - head_index)} < ring_len);

  `SGB_ENV(env_alloc_room, !alloc_i || (!full_o && init_done_i))
  `SGB_ENV(env_alloc_apart_from_token, !(alloc_i && token_valid_i))
  `SGB_ENV(env_alloc_after_clear, !alloc_i || !clear_pending_q)
  `SGB_ENV(env_clear_own_group, !(alloc_i && alloc_clear_i) || !group_open_q)
  `SGB_ENV(env_token_after_init, !token_valid_i || init_done_i)
  `SGB_ENV(env_token_after_clear, !token_valid_i || !clear_pending_q)
  `SGB_ENV(env_lost_on_abort, !(token_valid_i && token_i.lost) || !token_i.commit)

  // A write-back goes to a speculative entry of its own instrument
  `SGB_ENV(env_writeback_owner,
           !wb_valid_i || (wb_speculative && (meta_slot_q[wb_i.ctx_id] == wb_i.instrument)))

  // ===========================================================================
  // Watched entry choice
  // ===========================================================================

  logic watch;

`ifdef FORMAL
  assign watch = watch_i;
`else
  always_ff @(posedge clk_i) watch <= 1'($urandom_range(0, 3) == 0);
`endif

  // ===========================================================================
  // Watched entry
  // ===========================================================================

  // An entry is watched from its allocation until it is drained or released
  // by an abort. A released entry is then followed until it is allocated
  // again.
  logic                      watching_q;
  logic                      released_q;
  ring_ptr_t                 position_q;
  instr_t                    owner_q;
  logic                      was_committed_q;
  ring_ptr_t                 offset;
  logic      [SCB_IDX_W-1:0] index;
  logic                      committed;
  logic                      at_head;
  logic                      drained;
  logic                      released;

  assign offset    = position_q - head_q;
  assign index     = position_q[SCB_IDX_W-1:0];
  assign committed = offset < committed_len;
  assign at_head   = head_q == position_q;
  assign drained   = watching_q && at_head && drain_step;
  assign released  = watching_q && token_valid_i && !token_i.commit && !committed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watching_q      <= 1'b0;
      released_q      <= 1'b0;
      position_q      <= '0;
      owner_q         <= '0;
      was_committed_q <= 1'b0;
    end else if (watching_q) begin
      if (drained) begin
        watching_q <= 1'b0;
      end else if (released) begin
        watching_q <= 1'b0;
        released_q <= 1'b1;
      end
      was_committed_q <= committed;
    end else if (released_q) begin
      if (alloc_i && (tail_q[SCB_IDX_W-1:0] == index)) begin
        released_q <= 1'b0;
      end
    end else if (alloc_i && watch) begin
      watching_q      <= 1'b1;
      position_q      <= tail_q;
      owner_q         <= alloc_slot_i;
      was_committed_q <= 1'b0;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  // A host clear entry that is still speculative holds the clear open, so no
  // token can meet its commit
  logic open_clear_entry;

  always_comb begin
    open_clear_entry = 1'b0;
    for (int unsigned e = 0; e < SCB_ENTRIES; e++) begin
      if (meta_host_q[e] && ({1'b0, SCB_IDX_W'(SCB_IDX_W'(e) - head_index)} >= committed_len)
          && ({1'b0, SCB_IDX_W'(SCB_IDX_W'(e) - head_index)} < ring_len)) begin
        open_clear_entry = 1'b1;
      end
    end
  end

  // Ring pointers
  `SGB_PROVE(ring_bound, (ring_len <= ENTRIES) && (committed_len <= ring_len))
  `SGB_PROVE(clear_entry_pending, !open_clear_entry || clear_pending_q)
  `SGB_PROVE(drain_only_committed, !(drain_step || state_write_o) || (committed_len != '0))

  // Ownership of the watched entry
  `SGB_PROVE(watched_live, !watching_q || (offset < ring_len))
  `SGB_PROVE(watched_owner_kept, !watching_q || (meta_slot_q[index] == owner_q))
  `SGB_PROVE(watched_commit_kept, !(watching_q && was_committed_q) || committed)
  `SGB_PROVE(
    watched_drain_to_owner,
    !(watching_q && at_head && state_write_o) || (state_write_index_o == owner_q[ROW_ADDR_W-1:0]))

  // A released entry is neither drained nor written back until allocated again
  `SGB_PROVE(released_alone, !(released_q && watching_q))
  `SGB_PROVE(released_beyond_tail, !released_q || ((offset >= ring_len) && (offset < ENTRIES)))
  `SGB_PROVE(released_not_drained, !(released_q && at_head && (drain_step || state_write_o)))
  `SGB_PROVE(released_not_written, !(released_q && wb_valid_i && (wb_i.ctx_id == index)))

endmodule

bind sgb_context_ring sgb_context_ring_props #(
  .INSTRUMENTS(INSTRUMENTS)
) u_props (
  .watch_i(),
  .*
);
