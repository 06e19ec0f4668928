// =============================================================================
// sgb_fault_queue_props.sv : fault queue order and drop properties
// =============================================================================

module sgb_fault_queue_props
  import sgb_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input reg_req_t reg_req_i,
  input reg_rsp_t reg_rsp_o,

  input fault_t [FAULT_SOURCES-1:0] fault_i,
  input logic                       fault_pending_o,
  input logic                       fault_overflow_o,

  // Free choices, left open in the proof
  input logic                             watch_i,
  input logic [$clog2(FAULT_SOURCES)-1:0] watch_source_i
);

  `include "sgb_formal.svh"

`SGB_FORMAL_START

  localparam int unsigned OCC_W = $clog2(FAULT_QUEUE_DEPTH + 1);
  localparam int unsigned SOURCE_W = $clog2(FAULT_SOURCES);
  localparam int unsigned ENTRY_W = 64;
  localparam logic [OCC_W-1:0] DEPTH = OCC_W'(FAULT_QUEUE_DEPTH);

  localparam logic [7:0] OFF_FAULT_COUNT = 8'h00;
  localparam logic [7:0] OFF_FAULT_LO = 8'h04;
  localparam logic [7:0] OFF_FAULT_HI = 8'h08;
  localparam logic [7:0] OFF_ECC_INJECT = 8'h14;

  // ===========================================================================
  // Environment
  // ===========================================================================

  // A request stays valid and unchanged up to and including its ready cycle
  logic     request_open_q;
  reg_req_t request_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_open_q <= 1'b0;
      request_q      <= '0;
    end else begin
      request_open_q <= reg_req_i.valid && !reg_rsp_o.ready;
      request_q      <= reg_req_i;
    end
  end

  `SGB_ENV(env_request_held, !request_open_q || (reg_req_i == request_q))
  `SGB_ENV(env_error_window, !reg_req_i.valid || (reg_req_i.addr[15:8] == REG_BASE_ERROR[15:8]))

  // An injected flip changes the stored entry on purpose
  `SGB_ENV(env_no_injection,
           !(reg_req_i.valid && reg_req_i.write && (reg_req_i.addr[7:0] == OFF_ECC_INJECT)))

  // ===========================================================================
  // Watched fault choice
  // ===========================================================================

  logic                watch;
  logic [SOURCE_W-1:0] watch_source;

`ifdef FORMAL
  assign watch        = watch_i;
  assign watch_source = watch_source_i;
`else
  always_ff @(posedge clk_i) begin
    watch        <= 1'($urandom_range(0, 7) == 0);
    watch_source <= SOURCE_W'($urandom_range(0, FAULT_SOURCES - 1));
  end
`endif

  // ===========================================================================
  // Occupancy model
  // ===========================================================================

  // A removal is seen in the ready cycle of the FAULT_HI read, a cycle after
  // the access, so the entries held before that access are kept as well.
  logic [        OCC_W-1:0]            entered_q;
  logic [        OCC_W-1:0]            held_before_q;
  logic [        OCC_W-1:0]            held;
  logic [        OCC_W-1:0]            room;
  logic [        OCC_W-1:0]            arrived;
  logic [        OCC_W-1:0]            accepted;
  logic                                overflow_expected_q;
  logic                                read_answered;
  logic                                count_read;
  logic                                low_read;
  logic                                removed;
  logic [FAULT_SOURCES-1:0][OCC_W-1:0] below;

  assign read_answered = reg_req_i.valid && !reg_req_i.write && reg_rsp_o.ready;
  assign count_read = read_answered && (reg_req_i.addr[7:0] == OFF_FAULT_COUNT);
  assign low_read = read_answered && (reg_req_i.addr[7:0] == OFF_FAULT_LO);
  assign removed = read_answered && (reg_req_i.addr[7:0] == OFF_FAULT_HI) && (held_before_q != '0);
  assign held = entered_q - OCC_W'(removed);
  assign room = DEPTH - held;

  always_comb begin
    arrived = '0;
    for (int unsigned s = 0; s < FAULT_SOURCES; s++) begin
      below[s] = arrived;
      arrived  = arrived + OCC_W'(fault_i[s].valid);
    end
    accepted = (arrived < room) ? arrived : room;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entered_q           <= '0;
      held_before_q       <= '0;
      overflow_expected_q <= 1'b0;
    end else begin
      entered_q           <= held + accepted;
      held_before_q       <= held;
      overflow_expected_q <= arrived > room;
    end
  end

  // ===========================================================================
  // Watched fault
  // ===========================================================================

  logic                 watching_q;
  logic                 watched_before_q;
  logic                 watched_behind_q;
  logic   [  OCC_W-1:0] ahead_q;
  logic   [ENTRY_W-1:0] watched_q;
  logic                 watch_start;
  logic                 watched_leaves;
  logic                 watched_low_read;
  fault_t               chosen;

  assign chosen = fault_i[watch_source];
  assign watch_start = !watching_q && watch && (32'(watch_source) < FAULT_SOURCES)
                    && chosen.valid && (below[watch_source] < room);
  assign watched_leaves = watching_q && removed && (ahead_q == '0);
  assign watched_low_read = watched_before_q && (ahead_q == '0) && low_read;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watching_q       <= 1'b0;
      watched_before_q <= 1'b0;
      watched_behind_q <= 1'b0;
      ahead_q          <= '0;
      watched_q        <= '0;
    end else begin
      watched_before_q <= watching_q;
      if (watching_q) begin
        if (watched_leaves) begin
          watching_q <= 1'b0;
        end else if (removed) begin
          ahead_q <= ahead_q - 1'b1;
        end
      end else if (watch_start) begin
        watching_q       <= 1'b1;
        watched_behind_q <= (held + below[watch_source]) != '0;
        ahead_q          <= held + below[watch_source];
        watched_q        <= {chosen.pkt_id, chosen.index, chosen.array, chosen.code};
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  `SGB_PROVE(pending_exact, fault_pending_o == (held != '0))
  `SGB_PROVE(overflow_exact, fault_overflow_o == overflow_expected_q)
  `SGB_PROVE(count_exact, !count_read || (reg_rsp_o.rdata == 32'(held_before_q)))
  `SGB_PROVE(watched_inside, !watching_q || (ahead_q < entered_q))
  `SGB_PROVE(watched_high_in_order, !watched_leaves || (reg_rsp_o.rdata == watched_q[63:32]))
  `SGB_PROVE(watched_low_in_order, !watched_low_read || (reg_rsp_o.rdata == watched_q[31:0]))

  // ===========================================================================
  // States reached
  // ===========================================================================

  // Faults taken since reset, to show the write pointer wrap, and a watched
  // fault read after entries that were ahead of it
  logic [OCC_W:0] taken_total_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_total_q <= '0;
    end else if (!taken_total_q[OCC_W]) begin
      taken_total_q <= taken_total_q + (OCC_W + 1)'(accepted);
    end
  end

  `SGB_REACH(reach_drop, fault_overflow_o)
  `SGB_REACH(reach_removal_when_full, removed && (held_before_q == DEPTH))
  `SGB_REACH(reach_write_wrap, 32'(taken_total_q) > FAULT_QUEUE_DEPTH)
  `SGB_REACH(reach_watched_behind, watched_leaves && watched_behind_q)

  // ===========================================================================
  // Data abstraction of the proof
  // ===========================================================================

  // The queue control never looks at an entry, so the proof gives every fault
  // a zero entry but the watched one, which carries a fixed pattern with both
  // values in every field. An entry lost, duplicated or mixed up then reads as
  // a wrong word. A free pattern would make the solver prove the SECDED code
  // along the way, which the unit tests cover. The simulation keeps random
  // entries and checks the watched word only.
`ifdef FORMAL
  localparam logic [ENTRY_W-1:0] PATTERN = 64'hC3A5_5A3C_0FF0_96E1;

  logic [FAULT_SOURCES-1:0] entry_rule;
  logic                     watch_here;
  logic [      ENTRY_W-1:0] entry;

  always_comb begin
    for (int unsigned s = 0; s < FAULT_SOURCES; s++) begin
      watch_here    = !watching_q && watch && (32'(watch_source) == s);
      entry         = {fault_i[s].pkt_id, fault_i[s].index, fault_i[s].array, fault_i[s].code};
      entry_rule[s] = !fault_i[s].valid || (entry == (watch_here ? PATTERN : '0));
    end
  end

  `SGB_ENV(env_entries, &entry_rule)

  `SGB_PROVE(other_high_zero, !removed || watched_leaves || (reg_rsp_o.rdata == '0))
  `SGB_PROVE(other_low_zero, !low_read || watched_low_read || (reg_rsp_o.rdata == '0))
`endif

endmodule

bind sgb_error_mgr sgb_fault_queue_props u_fault_queue_props (
  .watch_i       (),
  .watch_source_i(),
  .*
);
