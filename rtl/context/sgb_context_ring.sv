// =============================================================================
// sgb_context_ring.sv : SCB ring, packet-end tokens and epochs
// =============================================================================

module sgb_context_ring
  import sgb_pkg::*;
  import sgb_context_pkg::*;
#(
  parameter  int unsigned INSTRUMENTS = 1024,
  parameter  int unsigned ENTRIES     = SCB_ENTRIES,
  localparam int unsigned ROW_ADDR_W  = (INSTRUMENTS > 1) ? $clog2(INSTRUMENTS) : 1,
  localparam int unsigned ENTRY_W     = (ENTRIES > 1) ? $clog2(ENTRIES) : 1
) (
  input logic clk_i,
  input logic rst_ni,
  input logic init_done_i,

  // Versions named by a map word, checked against the ring
  input  map_entry_t probe_i,
  input  instr_t     probe_slot_i,
  output logic       newest_spec_o,
  output logic       newest_com_o,
  output logic       older_com_o,
  output logic       full_o,
  output logic       drained_o,

  // Allocation at the ring tail
  input  logic                    alloc_i,
  input  instr_t                  alloc_slot_i,
  input  logic                    alloc_clear_i,
  input  logic                    alloc_lost_i,
  input  pkt_id_t                 alloc_pkt_id_i,
  output logic    [SCB_IDX_W-1:0] tail_index_o,

  // Feature unit write-backs
  input ctx_wb_t wb_i,
  input logic    wb_valid_i,

  // Lookup read of one entry, with the version in the next cycle
  input  logic                       read_i,
  input  logic     [  SCB_IDX_W-1:0] read_entry_i,
  output context_t                   read_ctx_o,
  output logic                       read_poison_o,
  output logic                       read_ce_o,
  output logic                       read_ue_o,
  output logic     [ECC_COUNT_W-1:0] read_ce_count_o,
  output logic     [ECC_COUNT_W-1:0] read_ue_count_o,

  // Packet-end tokens and partition epochs
  input  ctx_token_t                     token_i,
  input  logic                           token_valid_i,
  output logic                           token_ready_o,
  output logic         [TOKEN_SEQ_W-1:0] tokens_done_o,
  output logic                           clear_pending_o,
  input  logic         [     PART_W-1:0] epoch_partition_i,
  output logic         [    EPOCH_W-1:0] epoch_o,
  output gap_declare_t                   gap_declare_o,

  // Commit drain into the state RAM
  output logic                       state_write_o,
  output logic     [ ROW_ADDR_W-1:0] state_write_index_o,
  output context_t                   state_write_ctx_o,
  output logic                       state_write_poison_o,
  input  logic                       state_write_grant_i,
  output logic                       drain_done_o,
  output logic                       host_clear_done_o,
  output logic     [ECC_COUNT_W-1:0] drain_ce_count_o,
  output logic     [ECC_COUNT_W-1:0] drain_ue_count_o,
  output fault_t                     drain_fault_o,

  input  ecc_inject_t ecc_inject_i,
  output logic        inject_done_o,
  output logic        busy_o
);

  `include "sgb_assert.svh"

  // ===========================================================================
  // Pointers and metadata
  // ===========================================================================

  // Entries are named by SCB_IDX_W bits outside the ring, of which a reduced
  // ring uses the low ENTRY_W
  typedef logic [ENTRY_W:0] pointer_t;
  typedef logic [ENTRY_W-1:0] entry_t;

  pointer_t                                    head_q;
  pointer_t                                    commit_q;
  pointer_t                                    tail_q;
  pointer_t                                    committed_len;
  pointer_t                                    ring_len;
  entry_t                                      head_index;
  entry_t                                      tail_index;
  entry_t                                      wb_entry;
  entry_t                                      read_entry;
  entry_t                                      probe_newest;
  entry_t                                      probe_committed;
  instr_t       [    ENTRIES-1:0]              meta_slot_q;
  logic         [    ENTRIES-1:0]              meta_modified_q;
  logic         [    ENTRIES-1:0]              meta_host_q;
  logic         [    ENTRIES-1:0]              meta_poison_q;
  logic         [ PARTITIONS-1:0][EPOCH_W-1:0] epoch_q;
  logic         [TOKEN_SEQ_W-1:0]              tokens_done_q;
  logic                                        clear_pending_q;
  gap_declare_t                                gap_declare_q;
  logic                                        drain_skip;
  logic                                        drain_read;
  logic                                        drain_done;
  logic                                        clear_commit;

  // Packets with entries in the ring, oldest first, for the drain's faults
  group_ptr_t                                  group_tail_q;
  group_ptr_t                                  group_head;
  group_ptr_t                                  alloc_group;
  logic                                        group_open_q;
  logic                                        groups_full;
  pkt_id_t      [ PKT_GROUPS-1:0]              group_pkt_q;
  group_ptr_t   [    ENTRIES-1:0]              meta_group_q;

  assign head_index      = head_q[ENTRY_W-1:0];
  assign tail_index      = tail_q[ENTRY_W-1:0];
  assign wb_entry        = wb_i.ctx_id[ENTRY_W-1:0];
  assign read_entry      = read_entry_i[ENTRY_W-1:0];
  assign probe_newest    = probe_i.newest[ENTRY_W-1:0];
  assign probe_committed = probe_i.committed[ENTRY_W-1:0];
  assign committed_len   = commit_q - head_q;
  assign ring_len        = tail_q - head_q;
  assign tail_index_o    = SCB_IDX_W'(tail_index);
  assign group_head      = (head_q == tail_q) ? group_tail_q : meta_group_q[head_index];
  assign groups_full     = 32'(group_ptr_t'(group_tail_q - group_head)) >= PKT_GROUPS;
  assign alloc_group     = group_open_q ? group_ptr_t'(group_tail_q - 1'b1) : group_tail_q;
  assign full_o          = (32'(ring_len) >= ENTRIES) || (!group_open_q && groups_full);
  assign drained_o       = committed_len == '0;

  function automatic logic entry_committed(entry_t index, entry_t head, pointer_t committed);
    entry_t offset;
    offset = index - head;
    return {1'b0, offset} < committed;
  endfunction

  function automatic logic entry_speculative(entry_t index, entry_t head, pointer_t committed,
                                             pointer_t length);
    entry_t offset;
    offset = index - head;
    return ({1'b0, offset} >= committed) && ({1'b0, offset} < length);
  endfunction

  // A map word names live entries only while they still hold the instrument
  always_comb begin
    newest_spec_o = probe_i.newest_valid &&
      entry_speculative(probe_newest, head_index, committed_len, ring_len) &&
      (meta_slot_q[probe_newest] == probe_slot_i);
    newest_com_o = probe_i.newest_valid && entry_committed(
      probe_newest, head_index, committed_len) && (meta_slot_q[probe_newest] == probe_slot_i);
    older_com_o = probe_i.committed_valid && entry_committed(
      probe_committed, head_index, committed_len) && (meta_slot_q[probe_committed] == probe_slot_i);
  end

  // ===========================================================================
  // SCB RAM
  // ===========================================================================

  logic   [        ROW_W-1:0] scb_wcode;
  logic   [        ROW_W-1:0] scb_wcode_injected;
  logic   [  WORD_CODE_W-1:0] scb_word0_injected;
  logic                       scb_re;
  entry_t                     scb_raddr;
  logic   [        ROW_W-1:0] scb_rcode;
  logic                       wb_poison;
  logic   [ROW_CODEWORDS-1:0] read_word_ce;
  logic   [ROW_CODEWORDS-1:0] read_word_ue;
  logic                       read_q;

  // An entry opened on a bad map word stays poisoned until a write-back modifies it
  assign wb_poison = meta_poison_q[wb_entry] && !wb_i.modified;

  sgb_context_row_enc u_enc (
    .ctx_i   (wb_i.ctx),
    .poison_i(wb_poison),
    .row_o   (scb_wcode)
  );

  sgb_ecc_inject #(
    .CODE_W(WORD_CODE_W),
    .ARRAY (ARR_SCB)
  ) u_inject (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .inject_i(ecc_inject_i),
    .write_i (wb_valid_i),
    .code_i  (scb_wcode[WORD_CODE_W-1:0]),
    .code_o  (scb_word0_injected),
    .done_o  (inject_done_o)
  );

  assign scb_wcode_injected = {scb_wcode[ROW_W-1:WORD_CODE_W], scb_word0_injected};
  assign scb_re             = read_i || drain_read;
  assign scb_raddr          = read_i ? read_entry : head_index;

  sgb_ram_1r1w #(
    .WIDTH(ROW_W),
    .DEPTH(ENTRIES)
  ) u_ram (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .we_i   (wb_valid_i),
    .waddr_i(wb_entry),
    .wdata_i(scb_wcode_injected),
    .re_i   (scb_re),
    .raddr_i(scb_raddr),
    .rdata_o(scb_rcode)
  );

  sgb_context_row_dec u_dec (
    .row_i    (scb_rcode),
    .ctx_o    (read_ctx_o),
    .poison_o (read_poison_o),
    .ce_o     (read_ce_o),
    .ue_o     (read_ue_o),
    .word_ce_o(read_word_ce),
    .word_ue_o(read_word_ue)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= 1'b0;
    end else begin
      read_q <= read_i;
    end
  end

  assign read_ce_count_o = read_q ? codeword_count(read_word_ce) : '0;
  assign read_ue_count_o = read_q ? codeword_count(read_word_ue) : '0;

  // ===========================================================================
  // Tokens, epochs and pointers
  // ===========================================================================

  assign token_ready_o   = init_done_i;
  assign clear_commit    = wb_valid_i && meta_host_q[wb_entry];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q          <= '0;
      commit_q        <= '0;
      tail_q          <= '0;
      tokens_done_q   <= '0;
      clear_pending_q <= 1'b0;
      epoch_q         <= '0;
      gap_declare_q   <= '0;
      group_tail_q    <= '0;
      group_open_q    <= 1'b0;
    end else begin
      gap_declare_q <= '0;

      if (alloc_i) begin
        tail_q <= tail_q + 1'b1;
        if (alloc_clear_i) begin
          clear_pending_q <= 1'b1;
        end
        if (!group_open_q) begin
          group_tail_q <= group_tail_q + 1'b1;
          group_open_q <= 1'b1;
        end
      end

      // A host clear commits on its write-back
      if (clear_commit) begin
        commit_q        <= tail_q;
        clear_pending_q <= 1'b0;
        group_open_q    <= 1'b0;
      end

      // A lost packet advanced the sequence at the framer, so its partition
      // epoch advances here too, and a gap is declared unless it was gapped.
      if (token_valid_i) begin
        tokens_done_q <= tokens_done_q + 1'b1;
        group_open_q  <= 1'b0;
        if (token_i.commit) begin
          commit_q <= tail_q;
        end else begin
          tail_q <= commit_q;
          if (group_open_q) begin
            group_tail_q <= group_tail_q - 1'b1;
          end
        end
        if ((token_i.commit && token_i.gapped) || (!token_i.commit && token_i.lost)) begin
          epoch_q[token_i.partition] <= epoch_q[token_i.partition] + 1'b1;
        end
        if (!token_i.commit && token_i.lost && !token_i.gapped) begin
          gap_declare_q.valid     <= 1'b1;
          gap_declare_q.partition <= token_i.partition;
          gap_declare_q.pkt_id    <= token_i.pkt_id;
        end
      end

      if (drain_skip || drain_done) begin
        head_q <= head_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_slot_q     <= '0;
      meta_modified_q <= '0;
      meta_host_q     <= '0;
      meta_poison_q   <= '0;
      meta_group_q    <= '0;
    end else begin
      if (wb_valid_i) begin
        meta_modified_q[wb_entry] <= meta_modified_q[wb_entry] | wb_i.modified;
        if (wb_i.modified) begin
          meta_poison_q[wb_entry] <= 1'b0;
        end
      end
      if (alloc_i) begin
        meta_group_q[tail_index]    <= alloc_group;
        meta_slot_q[tail_index]     <= alloc_slot_i;
        meta_modified_q[tail_index] <= alloc_clear_i || alloc_lost_i;
        meta_host_q[tail_index]     <= alloc_clear_i;
        meta_poison_q[tail_index]   <= alloc_lost_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_i && !group_open_q) begin
      group_pkt_q[group_tail_q[PKT_GROUP_IDX_W-1:0]] <= alloc_pkt_id_i;
    end
  end

  assign tokens_done_o   = tokens_done_q;
  assign clear_pending_o = clear_pending_q;
  assign epoch_o         = epoch_q[epoch_partition_i];
  assign gap_declare_o   = gap_declare_q;

  // ===========================================================================
  // Commit drain
  // ===========================================================================

  logic drain_ce;
  logic drain_ue;

  // Committed entries reach the state RAM in commit order, one write each
  sgb_context_drain u_drain (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .pending_i     (head_q != commit_q),
    .modified_i    (meta_modified_q[head_index]),
    .skip_o        (drain_skip),
    .port_busy_i   (read_i),
    .read_o        (drain_read),
    .scb_row_i     (scb_rcode),
    .write_o       (state_write_o),
    .write_ctx_o   (state_write_ctx_o),
    .write_poison_o(state_write_poison_o),
    .write_grant_i (state_write_grant_i),
    .done_o        (drain_done),
    .ce_o          (drain_ce),
    .ue_o          (drain_ue),
    .ce_count_o    (drain_ce_count_o),
    .ue_count_o    (drain_ue_count_o)
  );

  assign state_write_index_o = meta_slot_q[head_index][ROW_ADDR_W-1:0];
  assign drain_done_o        = drain_done;
  assign host_clear_done_o   = drain_done && meta_host_q[head_index];

  always_comb begin
    drain_fault_o = '0;
    if (drain_done && (drain_ce || drain_ue)) begin
      drain_fault_o.valid  = 1'b1;
      drain_fault_o.code   = drain_ue ? FAULT_ECC_UNCORRECTED : FAULT_ECC_CORRECTED;
      drain_fault_o.array  = FAULT_ARRAY_W'(ARR_SCB);
      drain_fault_o.index  = FAULT_INDEX_W'(meta_slot_q[head_index]);
      drain_fault_o.pkt_id = group_pkt_q[meta_group_q[head_index][PKT_GROUP_IDX_W-1:0]];
    end
  end

  // The map hands out a damaged word as empty, so its flag is always 0 here
  logic unused_damaged;
  assign unused_damaged = probe_i.damaged;

  assign busy_o         = (head_q != tail_q) || state_write_o || clear_pending_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SGB_ASSERT(writeback_instrument, wb_valid_i |-> meta_slot_q[wb_entry] == wb_i.instrument)
  `SGB_ASSERT(writeback_speculative, wb_valid_i |-> entry_speculative(wb_entry, head_index,
                                                                      committed_len, ring_len))
  `SGB_ASSERT(token_after_clear, token_valid_i |-> !clear_pending_q)
  `SGB_ASSERT(token_between_lookups, token_valid_i |-> !alloc_i)
  `SGB_ASSERT(alloc_with_room, alloc_i |-> !full_o)
  `SGB_ASSERT(ring_bound, 32'(ring_len) <= ENTRIES && committed_len <= ring_len)
  `SGB_ASSERT(group_bound, 32'(group_ptr_t'(group_tail_q - group_head)) <= PKT_GROUPS)
  `SGB_ASSERT(group_closed_between_packets, alloc_i && alloc_clear_i |-> !group_open_q)
  `SGB_ASSERT(lost_only_on_abort, token_valid_i && token_i.lost |-> !token_i.commit)
  `SGB_ASSERT(read_only_with_free_port, drain_read |-> !read_i)
  `SGB_ASSERT_KNOWN(token_valid_known, token_valid_i)
  `SGB_ASSERT_KNOWN(writeback_valid_known, wb_valid_i)

`ifndef SYNTHESIS
  // At most one speculative version per instrument, except an entry opened on
  // a bad map word, which supersedes the one it could not find
  logic spec_duplicate;

  always_comb begin
    spec_duplicate = 1'b0;
    if (alloc_i && !alloc_lost_i) begin
      for (int unsigned e = 0; e < ENTRIES; e++) begin
        if (entry_speculative(
            ENTRY_W'(e), head_index, committed_len, ring_len
          ) && meta_slot_q[e] == alloc_slot_i) begin
          spec_duplicate = 1'b1;
        end
      end
    end
  end

  `SGB_ASSERT(one_speculative_version, !spec_duplicate)
`endif

endmodule
