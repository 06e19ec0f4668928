// =============================================================================
// sgb_tree_faults.sv : tree array faults, slot events and counters
// =============================================================================

module sgb_tree_faults
  import sgb_pkg::*;
  import sgb_tree_pkg::*;
#(
  parameter  int unsigned LANES          = 16,
  localparam int unsigned TREES_PER_LANE = TREES / LANES,
  localparam int unsigned SLOT_W         = $clog2(TREES_PER_LANE),
  localparam int unsigned LANE_W         = $clog2(LANES),
  localparam int unsigned MAINT_W        = SLOT_W + DEPTH - 2
) (
  input logic clk_i,
  input logic rst_ni,

  // Evaluation queue and issue
  input logic                                   drop_i,
  input instr_t                                 drop_instrument_i,
  input pkt_id_t                                drop_pkt_id_i,
  input logic                                   suppress_i,
  input logic                                   bubble_i,
  input logic                                   queue_ce_i,
  input logic                                   queue_ue_i,
  input logic    [$clog2(EVAL_QUEUE_DEPTH)-1:0] queue_entry_i,
  input pkt_id_t                                queue_pkt_id_i,

  // Evaluation reads, per lane and level, and the first of them
  input logic    [  LANES-1:0][DEPTH-1:0] eval_ce_i,
  input logic    [  LANES-1:0][DEPTH-1:0] eval_ue_i,
  input logic    [  DEPTH-1:0]            check_slot_i,
  input pkt_id_t [  DEPTH-1:0]            check_pkt_id_i,
  input logic                             eval_fault_ue_i,
  input logic                             eval_fault_ce_i,
  input logic                             eval_fault_slot_i,
  input logic    [LEVEL_W-1:0]            eval_fault_level_i,
  input logic    [ LANE_W-1:0]            eval_fault_lane_i,
  input logic    [MAINT_W-1:0]            eval_fault_addr_i,

  // Host and scrub reads
  input logic [  LANES-1:0] maint_ce_i,
  input logic [  LANES-1:0] maint_ue_i,
  input logic               result_slot_i,
  input logic [LEVEL_W-1:0] result_level_i,
  input logic [MAINT_W-1:0] result_addr_i,
  input logic               node_write_i,

  output fault_t      fault_o,
  output logic        ue_event_o,
  output logic        ue_slot_o,
  output pkt_id_t     ue_pkt_id_o,
  output count_inc_t  count_inc_o,
  output ecc_counts_t ecc_count_o
);

  `include "sgb_assert.svh"

  localparam int unsigned LEVELS = DEPTH;
  localparam int unsigned QUEUE_PTR_W = $clog2(EVAL_QUEUE_DEPTH);

  // Fault index in MODEL_ADDR layout, naming the first node of the word. Pair
  // q of level k of the tree in issue slot s sits at s * 2^(k-1) + q and
  // starts at node 2^k - 1 + 2q, and the root has a word alone.
  function automatic logic [FAULT_INDEX_W-1:0] node_index(
    logic slot, logic [LEVEL_W-1:0] level, logic [LANE_W-1:0] lane, logic [MAINT_W-1:0] addr);
    logic [SLOT_W-1:0] issue;
    logic [       5:0] node;
    logic [TREE_W-1:0] tree;
    issue = SLOT_W'(addr);
    node  = '0;
    for (int k = 1; k < LEVELS; k++) begin
      if (32'(level) == k) begin
        issue = SLOT_W'(addr >> (k - 1));
        node  = 6'((1 << k) - 1) + 6'((32'(addr) & ((1 << (k - 1)) - 1)) << 1);
      end
    end
    tree = TREE_W'((32'(issue) << LANE_W) | 32'(lane));
    return {1'b0, slot, 1'b0, tree, node};
  endfunction

  // ===========================================================================
  // Host and scrub candidate
  // ===========================================================================

  logic              maint_fault_ue;
  logic              maint_fault_ce;
  logic [LANE_W-1:0] maint_fault_lane;
  logic              maint_first;

  assign maint_fault_ue = |maint_ue_i;
  assign maint_fault_ce = |maint_ce_i && !maint_fault_ue;

  // Lowest lane, uncorrectable first
  always_comb begin
    maint_fault_lane = '0;
    for (int l = LANES - 1; l >= 0; l--) begin
      if (maint_fault_ue ? maint_ue_i[l] : maint_ce_i[l]) begin
        maint_fault_lane = LANE_W'(l);
      end
    end
  end

  // ===========================================================================
  // Candidate register
  // ===========================================================================

  // The candidates are registered before the choice, so the bank read, the
  // check and the lane priority have a cycle of their own
  typedef struct packed {
    logic                   drop;
    instr_t                 drop_instrument;
    pkt_id_t                drop_pkt_id;
    logic                   queue_ce;
    logic                   queue_ue;
    logic [QUEUE_PTR_W-1:0] queue_entry;
    pkt_id_t                queue_pkt_id;
    logic                   eval_ue;
    logic                   eval_ce;
    logic                   eval_slot;
    logic [LEVEL_W-1:0]     eval_level;
    logic [LANE_W-1:0]      eval_lane;
    logic [MAINT_W-1:0]     eval_addr;
    pkt_id_t                eval_pkt_id;
    logic                   maint_ue;
    logic                   maint_ce;
    logic [LANE_W-1:0]      maint_lane;
    logic                   maint_slot;
    logic [LEVEL_W-1:0]     maint_level;
    logic [MAINT_W-1:0]     maint_addr;
    logic                   node_write;
  } candidates_t;

  candidates_t cand_d;
  candidates_t cand_q;

  always_comb begin
    cand_d                 = '0;
    cand_d.drop            = drop_i;
    cand_d.drop_instrument = drop_instrument_i;
    cand_d.drop_pkt_id     = drop_pkt_id_i;
    cand_d.queue_ce        = queue_ce_i;
    cand_d.queue_ue        = queue_ue_i;
    cand_d.queue_entry     = queue_entry_i;
    cand_d.queue_pkt_id    = queue_pkt_id_i;
    cand_d.eval_ue         = eval_fault_ue_i;
    cand_d.eval_ce         = eval_fault_ce_i;
    cand_d.eval_slot       = eval_fault_slot_i;
    cand_d.eval_level      = eval_fault_level_i;
    cand_d.eval_lane       = eval_fault_lane_i;
    cand_d.eval_addr       = eval_fault_addr_i;
    cand_d.eval_pkt_id     = check_pkt_id_i[eval_fault_level_i];
    cand_d.maint_ue        = maint_fault_ue;
    cand_d.maint_ce        = maint_fault_ce;
    cand_d.maint_lane      = maint_fault_lane;
    cand_d.maint_slot      = result_slot_i;
    cand_d.maint_level     = result_level_i;
    cand_d.maint_addr      = result_addr_i;
    cand_d.node_write      = node_write_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_q <= '0;
    end else begin
      cand_q <= cand_d;
    end
  end

  // Against the evaluation candidate: lower lane, then level, then slot
  always_comb begin
    maint_first = 1'b0;
    if (cand_q.maint_lane != cand_q.eval_lane) begin
      maint_first = cand_q.maint_lane < cand_q.eval_lane;
    end else if (cand_q.maint_level != cand_q.eval_level) begin
      maint_first = cand_q.maint_level < cand_q.eval_level;
    end else begin
      maint_first = cand_q.maint_slot < cand_q.eval_slot;
    end
  end

  // ===========================================================================
  // Repeated corrected words
  // ===========================================================================

  // Every tree of an evaluation reads the same upper words, so a corrected word
  // enters once until a write reaches the array, to avoid flooding the queue.
  logic                     last_ce_valid_q;
  logic [FAULT_INDEX_W-1:0] last_ce_index_q;
  logic [FAULT_INDEX_W-1:0] eval_index;
  logic                     eval_ce_repeat;
  logic                     eval_ce_entry;

  assign eval_index = node_index(
    cand_q.eval_slot, cand_q.eval_level, cand_q.eval_lane, cand_q.eval_addr
  );
  assign eval_ce_repeat = last_ce_valid_q && (last_ce_index_q == eval_index);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_ce_valid_q <= 1'b0;
      last_ce_index_q <= '0;
    end else if (cand_q.node_write) begin
      last_ce_valid_q <= 1'b0;
    end else if (eval_ce_entry) begin
      last_ce_valid_q <= 1'b1;
      last_ce_index_q <= eval_index;
    end
  end

  // ===========================================================================
  // Fault entry
  // ===========================================================================

  tree_pick_e pick;
  fault_t     fault_d;
  logic       eval_ce_open;

  // Drop, then uncorrectable (queue, then nodes), then corrected in the same order
  assign eval_ce_open = cand_q.eval_ce && !eval_ce_repeat;

  always_comb begin
    pick = TREE_PICK_NONE;
    if (cand_q.drop) begin
      pick = TREE_PICK_DROP;
    end else if (cand_q.queue_ue) begin
      pick = TREE_PICK_QUEUE_UE;
    end else if (cand_q.eval_ue && !(cand_q.maint_ue && maint_first)) begin
      pick = TREE_PICK_EVAL;
    end else if (cand_q.maint_ue) begin
      pick = TREE_PICK_MAINT;
    end else if (cand_q.queue_ce) begin
      pick = TREE_PICK_QUEUE_CE;
    end else if (eval_ce_open && !(cand_q.maint_ce && maint_first)) begin
      pick = TREE_PICK_EVAL;
    end else if (cand_q.maint_ce) begin
      pick = TREE_PICK_MAINT;
    end
  end

  assign eval_ce_entry = (pick == TREE_PICK_EVAL) && !cand_q.eval_ue;

  always_comb begin
    fault_d = '0;
    unique case (pick)
      TREE_PICK_DROP: begin
        fault_d.valid  = 1'b1;
        fault_d.code   = FAULT_EVAL_QUEUE_FULL;
        fault_d.index  = FAULT_INDEX_W'(cand_q.drop_instrument);
        fault_d.pkt_id = cand_q.drop_pkt_id;
      end
      TREE_PICK_QUEUE_UE, TREE_PICK_QUEUE_CE: begin
        fault_d.valid  = 1'b1;
        fault_d.code   = (pick == TREE_PICK_QUEUE_UE) ? FAULT_ECC_UNCORRECTED : FAULT_ECC_CORRECTED;
        fault_d.array  = FAULT_ARRAY_W'(ARR_EVAL_QUEUE);
        fault_d.index  = FAULT_INDEX_W'(cand_q.queue_entry);
        fault_d.pkt_id = cand_q.queue_pkt_id;
      end
      TREE_PICK_EVAL: begin
        fault_d.valid  = 1'b1;
        fault_d.code   = cand_q.eval_ue ? FAULT_ECC_UNCORRECTED : FAULT_ECC_CORRECTED;
        fault_d.array  = FAULT_ARRAY_W'(ARR_NODE);
        fault_d.index  = eval_index;
        fault_d.pkt_id = cand_q.eval_pkt_id;
      end
      TREE_PICK_MAINT: begin
        fault_d.valid = 1'b1;
        fault_d.code = cand_q.maint_ue ? FAULT_ECC_UNCORRECTED : FAULT_ECC_CORRECTED;
        fault_d.array = FAULT_ARRAY_W'(ARR_NODE);
        fault_d.index =
          node_index(cand_q.maint_slot, cand_q.maint_level, cand_q.maint_lane, cand_q.maint_addr);
      end
      default: begin
        fault_d = '0;
      end
    endcase
  end

  // ===========================================================================
  // Slot events
  // ===========================================================================

  // Every read path reports, slot 0 first when both slots report
  logic    [1:0]              ue_new;
  logic    [1:0]              ue_all;
  logic    [1:0]              ue_pending_q;
  logic    [1:0]              ue_eval;
  logic    [1:0][LEVEL_W-1:0] ue_level;
  pkt_id_t [1:0]              ue_pkt_new;
  pkt_id_t [1:0]              ue_pkt_all;
  pkt_id_t [1:0]              ue_pkt_pending_q;

  always_comb begin
    ue_new = '0;
    for (int l = 0; l < LANES; l++) begin
      for (int k = 0; k < LEVELS; k++) begin
        if (eval_ue_i[l][k]) begin
          ue_new[check_slot_i[k]] = 1'b1;
        end
      end
    end
    if (maint_fault_ue) begin
      ue_new[result_slot_i] = 1'b1;
    end
  end

  // Packet of the slot's first uncorrectable evaluation read, lowest lane then
  // level, and 0 when only a host or scrub read found one
  always_comb begin
    ue_eval  = '0;
    ue_level = '0;
    for (int m = 0; m < 2; m++) begin
      for (int l = LANES - 1; l >= 0; l--) begin
        for (int k = LEVELS - 1; k >= 0; k--) begin
          if (eval_ue_i[l][k] && (check_slot_i[k] == 1'(m))) begin
            ue_eval[m]  = 1'b1;
            ue_level[m] = LEVEL_W'(k);
          end
        end
      end
    end
    for (int m = 0; m < 2; m++) begin
      ue_pkt_new[m] = ue_eval[m] ? check_pkt_id_i[ue_level[m]] : '0;
      ue_pkt_all[m] = ue_pending_q[m] ? ue_pkt_pending_q[m] : ue_pkt_new[m];
    end
  end

  assign ue_all = ue_pending_q | ue_new;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_o          <= '0;
      ue_event_o       <= 1'b0;
      ue_slot_o        <= 1'b0;
      ue_pkt_id_o      <= '0;
      ue_pending_q     <= '0;
      ue_pkt_pending_q <= '0;
      count_inc_o      <= '0;
    end else begin
      fault_o                                <= fault_d;
      ue_event_o                             <= |ue_all;
      ue_slot_o                              <= !ue_all[0];
      ue_pkt_id_o                            <= ue_all[0] ? ue_pkt_all[0] : ue_pkt_all[1];
      ue_pending_q                           <= ue_all & ~(ue_all[0] ? 2'b01 : 2'b10);
      ue_pkt_pending_q                       <= ue_pkt_all;
      count_inc_o                            <= '0;
      count_inc_o[CNT_EVAL_DROPPED]          <= drop_i;
      count_inc_o[CNT_EVAL_SUPPRESSED_MODEL] <= suppress_i;
      count_inc_o[CNT_SCRUB_BUBBLES]         <= bubble_i;
    end
  end

  // ===========================================================================
  // ECC counts
  // ===========================================================================

  // Every checked word adds. Each lane is summed in the cycle of the check and
  // the lanes in the next, as a balanced tree, so the count leaves with the
  // fault entry.
  localparam int unsigned LANE_COUNT_W = $clog2(LEVELS + 2);

  typedef logic [LANES-1:0][LANE_COUNT_W-1:0] lane_counts_t;

  function automatic logic [ECC_COUNT_W-1:0] lane_total(lane_counts_t counts);
    logic [LANES-1:0][ECC_COUNT_W-1:0] partial;
    for (int l = 0; l < LANES; l++) begin
      partial[l] = ECC_COUNT_W'(counts[l]);
    end
    for (int width = LANES; width > 1; width = width >> 1) begin
      for (int i = 0; i < (width >> 1); i++) begin
        partial[i] = partial[2*i] + partial[2*i+1];
      end
    end
    return partial[0];
  endfunction

  lane_counts_t lane_ce_d;
  lane_counts_t lane_ue_d;
  lane_counts_t lane_ce_q;
  lane_counts_t lane_ue_q;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      lane_ce_d[l] = LANE_COUNT_W'(maint_ce_i[l]);
      lane_ue_d[l] = LANE_COUNT_W'(maint_ue_i[l]);
      for (int k = 0; k < LEVELS; k++) begin
        lane_ce_d[l] = lane_ce_d[l] + LANE_COUNT_W'(eval_ce_i[l][k]);
        lane_ue_d[l] = lane_ue_d[l] + LANE_COUNT_W'(eval_ue_i[l][k]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_ce_q   <= '0;
      lane_ue_q   <= '0;
      ecc_count_o <= '0;
    end else begin
      lane_ce_q                               <= lane_ce_d;
      lane_ue_q                               <= lane_ue_d;
      ecc_count_o[ARR_NODE].corrected         <= lane_total(lane_ce_q);
      ecc_count_o[ARR_NODE].uncorrected       <= lane_total(lane_ue_q);
      ecc_count_o[ARR_EVAL_QUEUE].corrected   <= ECC_COUNT_W'(cand_q.queue_ce);
      ecc_count_o[ARR_EVAL_QUEUE].uncorrected <= ECC_COUNT_W'(cand_q.queue_ue);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  if (LANES * (LEVELS + 1) >= (1 << ECC_COUNT_W)) begin : g_count_width
    $error("ECC_COUNT_W too narrow for one cycle of node checks");
  end

  logic candidate_ue;

  assign candidate_ue = cand_q.eval_ue || cand_q.maint_ue || cand_q.queue_ue;

  `SGB_ASSERT(one_word_per_check, !(eval_fault_ue_i && eval_fault_ce_i))
  `SGB_ASSERT(eval_candidate_present,
              (eval_ce_i | eval_ue_i) != '0 |-> eval_fault_ue_i || eval_fault_ce_i)
  `SGB_ASSERT(ue_before_ce,
              fault_d.valid && (fault_d.code == FAULT_ECC_CORRECTED) |-> !candidate_ue)
  `SGB_ASSERT(eval_level_in_range,
              eval_fault_ue_i || eval_fault_ce_i |-> eval_fault_level_i < LEVEL_W'(LEVELS))
  `SGB_ASSERT_KNOWN(fault_valid_known, fault_o.valid)

endmodule
