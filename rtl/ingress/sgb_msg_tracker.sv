// =============================================================================
// sgb_msg_tracker.sv : packet sequence class and declared gaps
// =============================================================================

module sgb_msg_tracker
  import sgb_pkg::*;
  import sgb_ingress_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input logic              start_i,
  input logic              first_beat_i,
  input logic [PART_W-1:0] partition_i,

  input  logic                   classify_i,
  input  logic       [SEQ_W-1:0] seq_i,
  input  msg_count_t             count_i,
  input  logic                   restart_i,
  output logic                   class_dup_o,
  output logic                   class_partial_o,
  output logic                   class_gapped_o,
  output msg_count_t             class_skip_o,

  input logic                 commit_i,
  input logic    [PART_W-1:0] commit_partition_i,
  input logic                 commit_gapped_i,
  input pkt_id_t              commit_pkt_id_i,
  input logic                 format_fault_i,

  input  gap_declare_t gap_declare_i,
  output gap_declare_t gap_o,
  output logic         busy_o,

  input  reg_req_t reg_req_i,
  output reg_rsp_t reg_rsp_o
);

  `include "sgb_assert.svh"

  // ===========================================================================
  // Classification
  // ===========================================================================

  logic [SEQ_W-1:0] sel_expected;
  logic             sel_synced;
  logic [SEQ_W-1:0] expected_q;
  logic             synced_q;
  logic [SEQ_W-1:0] next_expected_q;
  logic [SEQ_W-1:0] seq_delta;
  logic [SEQ_W-1:0] seq_delta_end;

  assign seq_delta     = seq_i - expected_q;
  assign seq_delta_end = seq_delta + SEQ_W'(count_i);

  always_comb begin
    logic ordinary;
    logic behind;
    ordinary        = synced_q && !restart_i;
    behind          = seq_delta[SEQ_W-1];
    class_gapped_o  = restart_i || (ordinary && !behind && (seq_delta != '0));
    class_dup_o     = ordinary && behind && (seq_delta_end[SEQ_W-1] || (seq_delta_end == '0));
    class_partial_o = ordinary && behind && !class_dup_o;
  end

  assign class_skip_o = class_partial_o ? msg_count_t'(-seq_delta) : '0;

  // The partition state is read at the end of a good first beat, before the
  // header can be complete
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected_q      <= '0;
      synced_q        <= 1'b0;
      next_expected_q <= '0;
    end else if (!start_i) begin
      if (first_beat_i) begin
        expected_q <= sel_expected;
        synced_q   <= sel_synced;
      end
      if (classify_i) begin
        next_expected_q <= seq_i + SEQ_W'(count_i);
      end
    end
  end

  // ===========================================================================
  // Gaps declared after the commit
  // ===========================================================================

  // A declared gap waits while the framer enters a fault of its own. A packet
  // enters at most one, so a short queue never fills.
  localparam int unsigned DECLARE_DEPTH = 4;

  declared_gap_t                               declare_in;
  declared_gap_t                               declare_head;
  logic                                        declare_waiting;
  logic                                        declare_room;
  logic          [$clog2(DECLARE_DEPTH+1)-1:0] declare_count;
  logic                                        commit_gap;
  logic                                        own_fault;
  logic                                        declare_go;

  assign commit_gap = commit_i && commit_gapped_i;
  assign own_fault  = format_fault_i || commit_gap;
  assign declare_go = declare_waiting && !own_fault;
  assign declare_in = '{partition: gap_declare_i.partition, pkt_id: gap_declare_i.pkt_id};

  sgb_fifo #(
    .WIDTH($bits(declared_gap_t)),
    .DEPTH(DECLARE_DEPTH)
  ) u_declare_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_i       (declare_in),
    .in_valid_i (gap_declare_i.valid),
    .in_ready_o (declare_room),
    .out_o      (declare_head),
    .out_valid_o(declare_waiting),
    .out_ready_i(!own_fault),
    .count_o    (declare_count)
  );

  always_comb begin
    gap_o = '0;
    if (commit_gap) begin
      gap_o = '{valid: 1'b1, partition: commit_partition_i, pkt_id: commit_pkt_id_i};
    end else if (declare_go) begin
      gap_o = '{valid: 1'b1, partition: declare_head.partition, pkt_id: declare_head.pkt_id};
    end
  end

  assign busy_o = declare_waiting;

  // ===========================================================================
  // Sequence state
  // ===========================================================================

  sgb_msg_sequence u_sequence (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .sel_partition_i    (partition_i),
    .sel_expected_o     (sel_expected),
    .sel_synced_o       (sel_synced),
    .commit_i           (commit_i),
    .commit_partition_i (commit_partition_i),
    .commit_expected_i  (next_expected_q),
    .commit_gapped_i    (commit_gapped_i),
    .declare_i          (declare_go),
    .declare_partition_i(declare_head.partition),
    .reg_req_i          (reg_req_i),
    .reg_rsp_o          (reg_rsp_o)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SGB_ASSERT(declare_never_lost, gap_declare_i.valid |-> declare_room)
  `SGB_ASSERT(one_own_fault, !(format_fault_i && commit_gap))
  `SGB_ASSERT(one_class, $onehot0({class_dup_o, class_partial_o, class_gapped_o}))
  `SGB_ASSERT_KNOWN(commit_known, commit_i)
  `SGB_ASSERT_KNOWN(classify_known, classify_i)
  `SGB_COVER(gap_commit, commit_gap)
  `SGB_COVER(declare_waits, declare_waiting && !declare_go)
  `SGB_COVER(declare_queued, declare_count > 1)
  `SGB_COVER(declare_applied, declare_go)

endmodule
