// =============================================================================
// sgb_model_store.sv : model slots, host image access, verify and swap
// =============================================================================

module sgb_model_store
  import sgb_pkg::*;
#(
  parameter int unsigned LANES = 16
) (
  input logic clk_i,
  input logic rst_ni,

  input  reg_req_t    reg_req_i,
  output reg_rsp_t    reg_rsp_o,
  output model_open_t cmd_open_o,

  input  logic       frame_start_i,
  output logic       frame_slot_o,
  output logic [1:0] slot_usable_o,

  output node_bank_req_t node_req_o,
  input  logic           node_req_ready_i,
  input  node_bank_rsp_t node_rsp_i,
  output leaf_bank_req_t leaf_req_o,
  input  logic           leaf_req_ready_i,
  input  leaf_bank_rsp_t leaf_rsp_i,

  input  logic       packet_accept_i,
  input  logic       packet_accept_slot_i,
  input  logic       packet_discard_i,
  input  logic       packet_discard_slot_i,
  input  logic       packet_end_i,
  input  logic       packet_end_slot_i,
  output logic [1:0] slot_busy_o,

  input logic    node_ue_event_i,
  input logic    node_ue_slot_i,
  input pkt_id_t node_ue_pkt_id_i,
  input logic    leaf_ue_event_i,
  input logic    leaf_ue_slot_i,
  input pkt_id_t leaf_ue_pkt_id_i,

  output logic   retired_event_o,
  output logic   verify_done_o,
  output fault_t fault_o
);

  `include "sgb_assert.svh"

  // ===========================================================================
  // Sizes and register offsets
  // ===========================================================================

  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned SLOT_W = $clog2(TREES / LANES);
  localparam int unsigned TREE_PAIRS = LEAVES_PER_TREE / 2;
  localparam int unsigned STEPS = TREES * (1 + (NODES_PER_TREE - 1) / 2 + TREE_PAIRS);
  localparam int unsigned STEP_W = $clog2(STEPS);
  localparam int unsigned TREE_STEP_W = STEP_W - TREE_W;

  localparam logic [7:0] OFF_ADDR = 8'h00;
  localparam logic [7:0] OFF_DATA0 = 8'h04;
  localparam logic [7:0] OFF_DATA1 = 8'h08;
  localparam logic [7:0] OFF_CMD = 8'h0C;
  localparam logic [7:0] OFF_STATUS = 8'h10;
  localparam logic [7:0] OFF_CRC = 8'h14;
  localparam logic [7:0] OFF_CRC_RESULT = 8'h18;

  localparam logic [7:0] CMD_WRITE = 8'd1;
  localparam logic [7:0] CMD_READ = 8'd2;
  localparam logic [7:0] CMD_VERIFY = 8'd3;
  localparam logic [7:0] CMD_ACTIVATE = 8'd4;
  localparam logic [7:0] CMD_REVERT = 8'd5;

  localparam logic [31:0] CRC_INIT = 32'hFFFF_FFFF;

  localparam logic [STEP_W-1:0] LAST_STEP = STEP_W'(STEPS - 1);

  if (TREE_STEP_W != LEAF_IDX_W) begin : g_bad_steps
    $error("a tree must take 64 walk steps");
  end

  // ===========================================================================
  // Bank addressing
  // ===========================================================================

  // Level k >= 1 holds 2^(k-1) pairs per tree, so pair q of level k of the
  // tree in issue slot s sits at s * 2^(k-1) + q. The root has a word alone.
  function automatic logic [BANK_ADDR_W-1:0] node_addr(
    logic [SLOT_W-1:0] slot, logic [LEVEL_W-1:0] level, logic [DEPTH-2:0] pair);
    logic [BANK_ADDR_W-1:0] addr;
    addr = BANK_ADDR_W'(slot);
    if (level != '0) begin
      addr = (BANK_ADDR_W'(slot) << (level - LEVEL_W'(1))) + BANK_ADDR_W'(pair);
    end
    return addr;
  endfunction

  // Position of the highest set bit of a nonzero value
  function automatic logic [LEVEL_W-1:0] top_bit(logic [LEAF_IDX_W-1:0] value);
    logic [LEVEL_W-1:0] position;
    position = '0;
    for (int unsigned b = 0; b < LEAF_IDX_W; b++) begin
      if (value[b]) begin
        position = LEVEL_W'(b);
      end
    end
    return position;
  endfunction

  function automatic node_t node_of(logic [NODE_PAIR_W-1:0] pair, logic half);
    return half ? node_t'(pair[NODE_PAIR_W-1:NODE_W]) : node_t'(pair[NODE_W-1:0]);
  endfunction

  // MODEL_DATA1 as read, with its reserved bits 0
  function automatic logic [31:0] ctrl_word(logic default_right, logic [FEATURE_W-1:0] feature);
    return {23'd0, default_right, 2'd0, feature};
  endfunction

  // ===========================================================================
  // Slot state
  // ===========================================================================

  logic       active_q;
  logic [1:0] verified_q;
  logic       retired_q;
  logic       pending_q;
  logic       verify_done_q;
  logic       verify_pass_q;
  logic       refused_q;
  logic       read_ue_q;

  logic       inactive;
  logic       swap;
  logic       active_next;

  assign inactive      = !active_q;
  assign swap          = frame_start_i && pending_q && verified_q[inactive];
  assign active_next   = swap ? inactive : active_q;
  assign frame_slot_o  = (pending_q && verified_q[inactive]) ? inactive : active_q;

  // A retired slot has lost VERIFIED, so a verified slot is usable
  assign slot_usable_o = verified_q;

  // ===========================================================================
  // Packets in flight
  // ===========================================================================

  // A packet takes its slot at its first beat but is counted from its first
  // payload beat out of the parser, after the accept. The slot stays active in
  // between, because a swap needs a frame start and the parser decides before
  // the frame ends. A packet leaves the count when its end token leaves the tree
  // array, after its last evaluation, or when the framer discards it as a
  // duplicate, which sends no token.
  //
  // A packet in flight holds a beat of the ingress buffer or one of fewer than
  // 32 beat and token places around the buffer and behind the framer.
  localparam int unsigned PACKETS_MAX = INGRESS_BEATS + 32;
  localparam int unsigned PACKET_W = $clog2(PACKETS_MAX + 1);

  logic [1:0][PACKET_W-1:0] packets_q;
  logic [1:0]               packet_in;
  logic [1:0]               packet_out;
  logic [1:0]               token_out;
  logic [1:0]               slot_busy;

  always_comb begin
    for (int m = 0; m < 2; m++) begin
      packet_in[m]  = packet_accept_i && (packet_accept_slot_i == 1'(m));
      packet_out[m] = packet_discard_i && (packet_discard_slot_i == 1'(m));
      token_out[m]  = packet_end_i && (packet_end_slot_i == 1'(m));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      packets_q <= '0;
    end else begin
      for (int m = 0; m < 2; m++) begin
        packets_q[m] <= packets_q[m] + PACKET_W'(packet_in[m]) - PACKET_W'(packet_out[m])
                        - PACKET_W'(token_out[m]);
      end
    end
  end

  // A packet accepted in this cycle counts at once
  assign slot_busy   = packet_in | {packets_q[1] != '0, packets_q[0] != '0};
  assign slot_busy_o = slot_busy;

  // ===========================================================================
  // Register decode
  // ===========================================================================

  logic          [          14:0] model_addr_q;
  logic          [          31:0] data0_q;
  logic          [          31:0] data1_q;
  logic          [          31:0] crc_expected_q;
  logic          [          31:0] crc_result_q;
  reg_rsp_t                       rsp_q;

  logic          [           7:0] offset;
  logic          [           7:0] command;
  logic                           request_new;
  logic                           target_slot;
  logic                           target_leaf;
  logic          [    TREE_W-1:0] target_tree;
  logic          [LEAF_IDX_W-1:0] target_index;
  logic                           bad_index;
  node_t                          host_node;

  model_engine_e                  engine_q;
  logic                           host_op_q;

  assign offset       = reg_req_i.addr[7:0];
  assign command      = reg_req_i.wdata[7:0];
  assign target_index = model_addr_q[5:0];
  assign target_tree  = model_addr_q[12:6];
  assign target_leaf  = model_addr_q[13];
  assign target_slot  = model_addr_q[14];
  assign bad_index    = !target_leaf && (target_index == 6'd63);

  // MODEL_DATA0 and MODEL_DATA1 as the node that a WRITE stores
  assign host_node    = node_t'({data1_q[8], data1_q[FEATURE_W-1:0], data0_q});

  // Commands wait out a cycle with a swap, so that the slot checks below see
  // settled state. Only a bank access and a VERIFY that starts a walk wait for
  // an idle engine, the rest are answered at once. A walk starts on an idle
  // engine only, so that a read of a walk that has just been cancelled never
  // enters the new one.
  logic cmd_request;
  logic cmd_engine;
  logic cmd_ready;
  logic cmd_write_ok;
  logic cmd_accept;
  logic swap_cycle;

  assign request_new  = reg_req_i.valid && !rsp_q.ready && !host_op_q;
  assign cmd_request  = request_new && reg_req_i.write && (offset == OFF_CMD);
  assign cmd_write_ok = (target_slot != active_q) && !slot_busy[target_slot] && !bad_index;
  assign swap_cycle   = frame_start_i && pending_q;
  assign cmd_ready    = !swap_cycle && (!cmd_engine || (engine_q == MODEL_IDLE));
  assign cmd_accept   = cmd_request && cmd_ready;

  always_comb begin
    unique case (command)
      CMD_WRITE:  cmd_engine = cmd_write_ok;
      CMD_READ:   cmd_engine = !bad_index;
      CMD_VERIFY: cmd_engine = cmd_open_o.verify;
      default:    cmd_engine = 1'b0;
    endcase
  end

  // ===========================================================================
  // Engine and verify walk
  // ===========================================================================

  logic                    walk_active_q;
  logic                    walk_slot_q;
  logic  [     STEP_W-1:0] walk_step_q;
  logic  [           31:0] crc_q;

  logic                    eng_leaf_q;
  logic                    eng_slot_q;
  logic  [    LEVEL_W-1:0] eng_level_q;
  logic  [     LANE_W-1:0] eng_lane_q;
  logic  [BANK_ADDR_W-1:0] eng_addr_q;
  logic                    eng_half_q;
  logic                    eng_write_q;
  logic  [NODE_PAIR_W-1:0] eng_wdata_q;
  logic  [NODE_PAIR_W-1:0] second_q;

  logic                    rsp_valid;
  logic                    rsp_ue;
  logic  [NODE_PAIR_W-1:0] rsp_data;
  node_t                   read_node;
  logic                    req_done;

  assign rsp_valid = eng_leaf_q ? leaf_rsp_i.valid : node_rsp_i.valid;
  assign rsp_ue    = eng_leaf_q ? leaf_rsp_i.ue : node_rsp_i.ue;
  assign rsp_data  = eng_leaf_q ? NODE_PAIR_W'(leaf_rsp_i.rdata) : node_rsp_i.rdata;
  assign req_done  = eng_leaf_q ? leaf_req_ready_i : node_req_ready_i;
  assign read_node = node_of(rsp_data, eng_half_q);

  always_comb begin
    node_req_o       = '0;
    leaf_req_o       = '0;
    node_req_o.valid = !eng_leaf_q && ((engine_q == MODEL_READ) || (engine_q == MODEL_WRITE));
    node_req_o.write = engine_q == MODEL_WRITE;
    node_req_o.slot  = eng_slot_q;
    node_req_o.lane  = LANE_IDX_W'(eng_lane_q);
    node_req_o.level = eng_level_q;
    node_req_o.addr  = eng_addr_q;
    node_req_o.wdata = eng_wdata_q;
    leaf_req_o.valid = eng_leaf_q && ((engine_q == MODEL_READ) || (engine_q == MODEL_WRITE));
    leaf_req_o.write = engine_q == MODEL_WRITE;
    leaf_req_o.slot  = eng_slot_q;
    leaf_req_o.lane  = LANE_IDX_W'(eng_lane_q);
    leaf_req_o.addr  = eng_addr_q;
    leaf_req_o.wdata = eng_wdata_q[LEAF_PAIR_W-1:0];
  end

  // The register file holds these commands until initialization is done
  assign cmd_open_o.write  = cmd_write_ok;
  assign cmd_open_o.read   = !bad_index;
  assign cmd_open_o.verify = !walk_active_q && !pending_q && !slot_busy[inactive];

  // Walk step: 0 the root, 1..31 the node pairs in heap order, 32..63 the
  // leaf pairs, then the next tree.
  logic [    TREE_W-1:0] walk_tree;
  logic [LEAF_IDX_W-1:0] walk_index;
  logic [   LEVEL_W-1:0] walk_level;

  assign walk_tree  = walk_step_q[STEP_W-1-:TREE_W];
  assign walk_index = walk_step_q[LEAF_IDX_W-1:0];
  assign walk_level = (walk_index == '0) ? '0 : top_bit(walk_index) + LEVEL_W'(1);

  // CRC input: one node as {CTRL, THRESHOLD}, or a leaf pair as stored
  logic  [63:0] crc_data;
  logic  [31:0] crc_next;
  node_t        crc_node;
  logic  [63:0] crc_node_word;

  assign crc_node = (engine_q == MODEL_SECOND) ? node_of(second_q, 1'b1) : node_of(rsp_data, 1'b0);
  assign crc_node_word = {ctrl_word(crc_node.default_right, crc_node.feature), crc_node.threshold};
  assign crc_data = (eng_leaf_q && (engine_q != MODEL_SECOND)) ? rsp_data[63:0] : crc_node_word;

  sgb_crc32 u_crc32 (
    .crc_i (crc_q),
    .data_i(crc_data),
    .crc_o (crc_next)
  );

  // ===========================================================================
  // Events on a slot
  // ===========================================================================

  logic [1:0] ue_hit;
  logic [1:0] write_hit;
  logic [1:0] spoiled;
  logic       retire;
  logic       walk_cancel;
  logic       walk_finish;
  logic       walk_pass;
  logic       walk_ue;
  logic       walk_step_done;
  logic       walk_crc_update;

  always_comb begin
    ue_hit = '0;
    if (node_ue_event_i) begin
      ue_hit[node_ue_slot_i] = 1'b1;
    end
    if (leaf_ue_event_i) begin
      ue_hit[leaf_ue_slot_i] = 1'b1;
    end
    write_hit = '0;
    if (cmd_accept && (command == CMD_WRITE) && cmd_write_ok) begin
      write_hit[target_slot] = 1'b1;
    end
  end

  assign spoiled = ue_hit | write_hit;
  assign retire = ue_hit[active_next] && !retired_q;
  assign walk_ue = walk_active_q && !host_op_q && (engine_q == MODEL_WAIT) && rsp_valid && rsp_ue;
  assign walk_cancel = walk_active_q && (spoiled[walk_slot_q] || walk_ue);

  // A node pair takes a second cycle for its odd node, except at the root
  assign walk_crc_update = walk_active_q && !host_op_q
                           && (((engine_q == MODEL_WAIT) && rsp_valid && !rsp_ue)
                               || (engine_q == MODEL_SECOND));
  assign walk_step_done = walk_active_q && !host_op_q
                          && (((engine_q == MODEL_WAIT) && rsp_valid && !rsp_ue
                               && (eng_leaf_q || (eng_level_q == '0)))
                              || (engine_q == MODEL_SECOND));
  assign walk_finish = walk_step_done && (walk_step_q == LAST_STEP) && !walk_cancel;
  assign walk_pass = ~crc_next == crc_expected_q;

  // ===========================================================================
  // Sequencing
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q       <= 1'b0;
      verified_q     <= '0;
      retired_q      <= 1'b0;
      pending_q      <= 1'b0;
      verify_done_q  <= 1'b0;
      verify_pass_q  <= 1'b0;
      refused_q      <= 1'b0;
      read_ue_q      <= 1'b0;
      model_addr_q   <= '0;
      data0_q        <= '0;
      data1_q        <= '0;
      crc_expected_q <= '0;
      crc_result_q   <= '0;
      rsp_q          <= '0;
      engine_q       <= MODEL_IDLE;
      host_op_q      <= 1'b0;
      walk_active_q  <= 1'b0;
      walk_slot_q    <= 1'b0;
      walk_step_q    <= '0;
      crc_q          <= CRC_INIT;
      eng_leaf_q     <= 1'b0;
      eng_slot_q     <= 1'b0;
      eng_level_q    <= '0;
      eng_lane_q     <= '0;
      eng_addr_q     <= '0;
      eng_half_q     <= 1'b0;
      eng_write_q    <= 1'b0;
      eng_wdata_q    <= '0;
      second_q       <= '0;
    end else begin
      rsp_q <= '0;

      // Swap at a frame start, re-checked against the verified flag
      if (frame_start_i && pending_q) begin
        pending_q <= 1'b0;
        if (swap) begin
          active_q  <= inactive;
          retired_q <= 1'b0;
        end else begin
          refused_q <= 1'b1;
        end
      end

      // Writes and uncorrectable words spoil a slot. A write cancels a pending
      // activation of its slot at once, an uncorrectable word at the frame start.
      if (spoiled[0]) begin
        verified_q[0] <= 1'b0;
      end
      if (spoiled[1]) begin
        verified_q[1] <= 1'b0;
      end
      if (pending_q && write_hit[inactive]) begin
        pending_q <= 1'b0;
        refused_q <= 1'b1;
      end
      if (retire) begin
        retired_q <= 1'b1;
      end

      // Plain registers
      if (request_new && (offset != OFF_CMD)) begin
        rsp_q.ready <= 1'b1;
        unique case (offset)
          OFF_ADDR: begin
            rsp_q.rdata <= 32'(model_addr_q);
            if (reg_req_i.write) begin
              model_addr_q <= reg_req_i.wdata[14:0];
            end
          end
          OFF_DATA0: begin
            rsp_q.rdata <= data0_q;
            if (reg_req_i.write) begin
              data0_q <= reg_req_i.wdata;
            end
          end
          OFF_DATA1: begin
            rsp_q.rdata <= data1_q;
            if (reg_req_i.write) begin
              data1_q <= ctrl_word(reg_req_i.wdata[8], reg_req_i.wdata[FEATURE_W-1:0]);
            end
          end
          OFF_STATUS: begin
            rsp_q.error <= reg_req_i.write;
            rsp_q.rdata <= {
              22'd0,
              read_ue_q,
              refused_q,
              pending_q,
              verify_pass_q,
              verify_done_q,
              walk_active_q,
              retired_q,
              verified_q,
              active_q
            };
          end
          OFF_CRC: begin
            rsp_q.rdata <= crc_expected_q;
            if (reg_req_i.write) begin
              crc_expected_q <= reg_req_i.wdata;
            end
          end
          OFF_CRC_RESULT: begin
            rsp_q.error <= reg_req_i.write;
            rsp_q.rdata <= crc_result_q;
          end
          default: begin
            rsp_q.error <= reg_req_i.write;
          end
        endcase
      end

      // Commands
      if (request_new && !reg_req_i.write && (offset == OFF_CMD)) begin
        rsp_q.ready <= 1'b1;
      end
      if (cmd_accept) begin
        unique case (command)
          CMD_WRITE, CMD_READ: begin
            if ((command == CMD_WRITE && !cmd_write_ok) || bad_index) begin
              rsp_q.ready <= 1'b1;
              rsp_q.error <= 1'b1;
            end else begin
              host_op_q   <= 1'b1;
              engine_q    <= MODEL_READ;
              eng_write_q <= command == CMD_WRITE;
              eng_leaf_q  <= target_leaf;
              eng_slot_q  <= target_slot;
              eng_lane_q  <= target_tree[LANE_W-1:0];
              if (target_leaf) begin
                eng_level_q <= '0;
                eng_addr_q <= BANK_ADDR_W'({
                  target_tree[TREE_W-1:LANE_W], target_index[LEAF_IDX_W-1:1]
                });
                eng_half_q <= target_index[0];
              end else begin
                automatic logic [LEAF_IDX_W-1:0] number = target_index + 1'b1;
                automatic logic [   LEVEL_W-1:0] level = top_bit(number);
                automatic logic [LEAF_IDX_W-1:0] place = number & ~(LEAF_IDX_W'(1) << level);
                eng_level_q <= level;
                eng_addr_q <= node_addr(
                  target_tree[TREE_W-1:LANE_W], level, (DEPTH - 1)'(place >> 1)
                );
                eng_half_q <= place[0];
                // The root word has no sibling, so it is written without a read
                if ((level == '0) && (command == CMD_WRITE)) begin
                  engine_q    <= MODEL_WRITE;
                  eng_wdata_q <= NODE_PAIR_W'(host_node);
                end
              end
            end
          end
          CMD_VERIFY: begin
            rsp_q.ready <= 1'b1;
            if (!cmd_open_o.verify) begin
              rsp_q.error <= 1'b1;
            end else begin
              walk_active_q        <= 1'b1;
              walk_slot_q          <= inactive;
              walk_step_q          <= '0;
              crc_q                <= CRC_INIT;
              verify_done_q        <= 1'b0;
              verify_pass_q        <= 1'b0;
              verified_q[inactive] <= 1'b0;
            end
          end
          // REVERT differs from ACTIVATE only in the host's intent
          CMD_ACTIVATE, CMD_REVERT: begin
            rsp_q.ready <= 1'b1;
            if (!pending_q) begin
              if (verified_q[inactive]) begin
                pending_q <= 1'b1;
                refused_q <= 1'b0;
              end else begin
                refused_q <= 1'b1;
              end
            end
          end
          default: begin
            rsp_q.ready <= 1'b1;
            rsp_q.error <= 1'b1;
          end
        endcase
      end

      // Next walk read when the host leaves the engine free
      if (walk_active_q && (engine_q == MODEL_IDLE) && !cmd_request && !walk_cancel) begin
        engine_q    <= MODEL_READ;
        eng_write_q <= 1'b0;
        eng_slot_q  <= walk_slot_q;
        eng_lane_q  <= walk_tree[LANE_W-1:0];
        eng_leaf_q  <= walk_index[LEAF_IDX_W-1];
        eng_level_q <= walk_index[LEAF_IDX_W-1] ? '0 : walk_level;
        eng_half_q  <= 1'b0;
        if (walk_index[LEAF_IDX_W-1]) begin
          eng_addr_q <= BANK_ADDR_W'({walk_tree[TREE_W-1:LANE_W], walk_index[LEAF_IDX_W-2:0]});
        end else begin
          eng_addr_q <= node_addr(
            walk_tree[TREE_W-1:LANE_W],
            walk_level,
            (DEPTH - 1)'(walk_index & ~(LEAF_IDX_W'(1) << (walk_level - LEVEL_W'(1))))
          );
        end
      end

      // Engine
      unique case (engine_q)
        MODEL_READ: begin
          if (req_done) begin
            engine_q <= MODEL_WAIT;
          end
        end
        MODEL_WAIT: begin
          if (rsp_valid) begin
            engine_q <= MODEL_IDLE;
            if (host_op_q && eng_write_q) begin
              // An uncorrectable sibling is stored empty, so that the write
              // never re-encodes unreadable data as a good word.
              engine_q    <= MODEL_WRITE;
              eng_wdata_q <= rsp_ue ? '0 : rsp_data;
              if (eng_leaf_q) begin
                if (eng_half_q) begin
                  eng_wdata_q[LEAF_PAIR_W-1:FP_W] <= data0_q;
                end else begin
                  eng_wdata_q[FP_W-1:0] <= data0_q;
                end
              end else begin
                if (eng_half_q) begin
                  eng_wdata_q[NODE_PAIR_W-1:NODE_W] <= host_node;
                end else begin
                  eng_wdata_q[NODE_W-1:0] <= host_node;
                end
              end
            end else if (host_op_q) begin
              host_op_q   <= 1'b0;
              rsp_q.ready <= 1'b1;
              read_ue_q   <= rsp_ue;
              if (eng_leaf_q) begin
                data0_q <= eng_half_q ? rsp_data[LEAF_PAIR_W-1:FP_W] : rsp_data[FP_W-1:0];
                data1_q <= '0;
              end else begin
                data0_q <= read_node.threshold;
                data1_q <= ctrl_word(read_node.default_right, read_node.feature);
              end
            end else if (!eng_leaf_q && (eng_level_q != '0) && !rsp_ue) begin
              engine_q <= MODEL_SECOND;
              second_q <= rsp_data;
            end
          end
        end
        MODEL_SECOND: begin
          engine_q <= MODEL_IDLE;
        end
        MODEL_WRITE: begin
          if (req_done) begin
            engine_q    <= MODEL_IDLE;
            host_op_q   <= 1'b0;
            rsp_q.ready <= 1'b1;
          end
        end
        default: begin
        end
      endcase

      // Walk progress and result
      if (walk_crc_update) begin
        crc_q <= crc_next;
      end
      if (walk_step_done) begin
        walk_step_q <= walk_step_q + 1'b1;
      end
      if (walk_finish) begin
        walk_active_q           <= 1'b0;
        verify_done_q           <= 1'b1;
        verify_pass_q           <= walk_pass;
        crc_result_q            <= ~crc_next;
        verified_q[walk_slot_q] <= walk_pass && !spoiled[walk_slot_q];
      end
      if (walk_cancel) begin
        walk_active_q <= 1'b0;
        verify_done_q <= 1'b1;
        verify_pass_q <= 1'b0;
        crc_result_q  <= '0;
      end
    end
  end

  assign reg_rsp_o = rsp_q;

  // ===========================================================================
  // Events and faults
  // ===========================================================================

  logic    walk_failed;
  logic    verify_fault_q;
  logic    retire_by_node;
  pkt_id_t retire_pkt_id;
  fault_t  fault_d;

  assign walk_failed    = walk_cancel || (walk_finish && !walk_pass);

  // A node word before a leaf word found in the same cycle
  assign retire_by_node = node_ue_event_i && (node_ue_slot_i == active_next);
  assign retire_pkt_id  = retire_by_node ? node_ue_pkt_id_i : leaf_ue_pkt_id_i;

  // A failed walk that meets SLOT_RETIRED in one cycle enters its fault in
  // the next cycle. No retire can follow at once, because the slot stays
  // retired until a swap and no activation is pending while a walk runs.
  always_comb begin
    fault_d = '0;
    if (retire) begin
      fault_d.valid  = 1'b1;
      fault_d.code   = FAULT_SLOT_RETIRED;
      fault_d.index  = FAULT_INDEX_W'(active_next);
      fault_d.pkt_id = retire_pkt_id;
    end else if (walk_failed || verify_fault_q) begin
      fault_d.valid = 1'b1;
      fault_d.code  = FAULT_VERIFY_FAILED;
      fault_d.index = FAULT_INDEX_W'(walk_slot_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_o         <= '0;
      verify_fault_q  <= 1'b0;
      retired_event_o <= 1'b0;
      verify_done_o   <= 1'b0;
    end else begin
      fault_o         <= fault_d;
      verify_fault_q  <= retire && walk_failed;
      retired_event_o <= retire;
      verify_done_o   <= walk_finish || walk_cancel;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic bank_write;

  assign bank_write = (node_req_o.valid && node_req_o.write)
                      || (leaf_req_o.valid && leaf_req_o.write);

  `SGB_ASSERT(never_write_active, bank_write |-> eng_slot_q != active_q)
  `SGB_ASSERT(write_slot_drained, bank_write |-> !slot_busy[eng_slot_q])
  `SGB_ASSERT(node_request_held,
              node_req_o.valid && !node_req_ready_i |=> node_req_o.valid && $stable(node_req_o))
  `SGB_ASSERT(leaf_request_held,
              leaf_req_o.valid && !leaf_req_ready_i |=> leaf_req_o.valid && $stable(leaf_req_o))
  `SGB_ASSERT(one_request_kind, !(node_req_o.valid && leaf_req_o.valid))
  `SGB_ASSERT(swap_only_verified, swap |-> verified_q[inactive])
  `SGB_ASSERT(no_walk_while_pending, !(pending_q && walk_active_q))
  `SGB_ASSERT(retired_not_verified, retired_q |-> !verified_q[active_q])
  `SGB_ASSERT(verify_fault_not_lost, verify_fault_q |-> !retire && !walk_failed)
  `SGB_ASSERT(response_one_cycle, rsp_q.ready |=> !rsp_q.ready)
  `SGB_ASSERT(accept_on_active_slot, packet_accept_i |-> packet_accept_slot_i == active_q)
  `SGB_ASSERT(walk_slot_drained, walk_active_q |-> !slot_busy[walk_slot_q])
  `SGB_ASSERT_KNOWN(frame_start_known, frame_start_i)
  `SGB_ASSERT_KNOWN(reg_valid_known, reg_req_i.valid)
  `SGB_ASSERT_KNOWN(packet_events_known, {packet_accept_i, packet_discard_i, packet_end_i})

  for (genvar m = 0; m < 2; m++) begin : g_packet_checks
    `SGB_ASSERT(no_underflow,
                32'(packets_q[m]) + 32'(packet_in[m]) >= 32'(packet_out[m]) + 32'(token_out[m]))
    `SGB_ASSERT(bounded, packets_q[m] <= PACKET_W'(PACKETS_MAX))
  end

endmodule
