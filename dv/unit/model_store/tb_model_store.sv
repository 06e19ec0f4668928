// =============================================================================
// tb_model_store.sv : model store testbench with node and leaf bank models
// =============================================================================

module tb_model_store;

  import sgb_pkg::*;

  timeunit 1ns;
  timeprecision 1ps;

  localparam int unsigned LANES = 4;
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned WATCHDOG_CYCLES = 2000000;
  localparam int unsigned WALK_CYCLES = 200000;
  localparam int unsigned IMAGE_NODES = TREES * NODES_PER_TREE;
  localparam int unsigned IMAGE_LEAVES = TREES * LEAVES_PER_TREE;
  localparam int unsigned HOST_WRITES = 48;

  localparam logic [REG_ADDR_W-1:0] MODEL_ADDR = REG_BASE_MODEL + 16'h00;
  localparam logic [REG_ADDR_W-1:0] MODEL_DATA0 = REG_BASE_MODEL + 16'h04;
  localparam logic [REG_ADDR_W-1:0] MODEL_DATA1 = REG_BASE_MODEL + 16'h08;
  localparam logic [REG_ADDR_W-1:0] MODEL_CMD = REG_BASE_MODEL + 16'h0C;
  localparam logic [REG_ADDR_W-1:0] MODEL_STATUS = REG_BASE_MODEL + 16'h10;
  localparam logic [REG_ADDR_W-1:0] MODEL_CRC = REG_BASE_MODEL + 16'h14;
  localparam logic [REG_ADDR_W-1:0] MODEL_CRC_RESULT = REG_BASE_MODEL + 16'h18;

  localparam logic [31:0] CMD_WRITE = 32'd1;
  localparam logic [31:0] CMD_READ = 32'd2;
  localparam logic [31:0] CMD_VERIFY = 32'd3;
  localparam logic [31:0] CMD_ACTIVATE = 32'd4;
  localparam logic [31:0] CMD_REVERT = 32'd5;

  // MODEL_STATUS bits
  localparam int unsigned ST_ACTIVE = 0;
  localparam int unsigned ST_VERIFIED0 = 1;
  localparam int unsigned ST_VERIFIED1 = 2;
  localparam int unsigned ST_RETIRED = 3;
  localparam int unsigned ST_BUSY = 4;
  localparam int unsigned ST_DONE = 5;
  localparam int unsigned ST_PASS = 6;
  localparam int unsigned ST_PENDING = 7;
  localparam int unsigned ST_REFUSED = 8;
  localparam int unsigned ST_READ_UE = 9;

  // ===========================================================================
  // Clock, reset and device
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  reg_req_t       reg_req = '0;
  reg_rsp_t       reg_rsp;
  model_open_t    cmd_open;
  logic           frame_start = 1'b0;
  logic           frame_slot;
  logic [1:0]     slot_usable;
  node_bank_req_t node_req;
  logic           node_req_ready;
  node_bank_rsp_t node_rsp;
  leaf_bank_req_t leaf_req;
  logic           leaf_req_ready;
  leaf_bank_rsp_t leaf_rsp;
  logic           packet_accept = 1'b0;
  logic           packet_accept_slot = 1'b0;
  logic           packet_discard = 1'b0;
  logic           packet_discard_slot = 1'b0;
  logic           packet_end = 1'b0;
  logic           packet_end_slot = 1'b0;
  logic [1:0]     slot_busy;
  logic           node_ue_event;
  logic           node_ue_slot;
  logic           leaf_ue_event;
  logic           leaf_ue_slot;
  pkt_id_t        node_ue_pkt_id;
  pkt_id_t        leaf_ue_pkt_id;
  logic           bank_node_ue;
  logic           bank_node_slot;
  logic           bank_leaf_ue;
  logic           bank_leaf_slot;
  logic           eval_node_ue = 1'b0;
  logic           eval_leaf_ue = 1'b0;
  logic           eval_node_slot = 1'b0;
  logic           eval_leaf_slot = 1'b0;
  pkt_id_t        eval_node_pkt_id = '0;
  pkt_id_t        eval_leaf_pkt_id = '0;
  logic           retired_event;
  logic           verify_done;
  fault_t         fault;

  sgb_model_store #(
    .LANES(LANES)
  ) u_dut (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .reg_req_i       (reg_req),
    .reg_rsp_o       (reg_rsp),
    .cmd_open_o      (cmd_open),
    .frame_start_i   (frame_start),
    .frame_slot_o    (frame_slot),
    .slot_usable_o   (slot_usable),
    .node_req_o      (node_req),
    .node_req_ready_i(node_req_ready),
    .node_rsp_i      (node_rsp),
    .leaf_req_o      (leaf_req),
    .leaf_req_ready_i(leaf_req_ready),
    .leaf_rsp_i      (leaf_rsp),
    .packet_accept_i      (packet_accept),
    .packet_accept_slot_i (packet_accept_slot),
    .packet_discard_i     (packet_discard),
    .packet_discard_slot_i(packet_discard_slot),
    .packet_end_i         (packet_end),
    .packet_end_slot_i    (packet_end_slot),
    .slot_busy_o          (slot_busy),
    .node_ue_event_i (node_ue_event),
    .node_ue_slot_i  (node_ue_slot),
    .node_ue_pkt_id_i(node_ue_pkt_id),
    .leaf_ue_event_i (leaf_ue_event),
    .leaf_ue_slot_i  (leaf_ue_slot),
    .leaf_ue_pkt_id_i(leaf_ue_pkt_id),
    .retired_event_o (retired_event),
    .verify_done_o   (verify_done),
    .fault_o         (fault)
  );

  `include "tb_check.svh"

  // ===========================================================================
  // Bank models
  // ===========================================================================

  // Words are kept by slot, lane, level and pair address in the layout the
  // tree lanes read: level k >= 1 of issue slot s holds its pair q at
  // s * 2^(k-1) + q, the root of issue slot s sits alone at word s, and the
  // even node or leaf of a pair is the low half. Unwritten words read as 0.
  logic [NODE_PAIR_W-1:0] node_mem       [longint unsigned];
  logic [LEAF_PAIR_W-1:0] leaf_mem       [longint unsigned];
  bit                     node_bad       [longint unsigned];
  bit                     leaf_bad       [longint unsigned];
  bit                     bank_stall     [2];
  int unsigned            ready_percent = 70;
  int unsigned            node_writes = 0;
  int unsigned            leaf_writes = 0;
  int unsigned            bad_reads = 0;

  function automatic longint unsigned node_key(logic slot, int unsigned lane, int unsigned level,
                                               int unsigned addr);
    return (longint'(slot) << 40) | (longint'(lane) << 32) | (longint'(level) << 24)
        | longint'(addr);
  endfunction

  function automatic longint unsigned leaf_key(logic slot, int unsigned lane, int unsigned addr);
    return (longint'(slot) << 40) | (longint'(lane) << 32) | longint'(addr);
  endfunction

  typedef struct {
    longint unsigned key;
    int unsigned     half;
  } place_t;

  function automatic place_t node_place(logic slot, int unsigned tree, int unsigned index);
    int unsigned level;
    int unsigned position;
    int unsigned issue;
    int unsigned addr;
    place_t      place;
    level = $clog2(index + 2) - 1;
    position = index + 1 - (1 << level);
    issue = tree / LANES;
    addr = (level == 0) ? issue : issue * (1 << (level - 1)) + position / 2;
    place.key = node_key(slot, tree % LANES, level, addr);
    place.half = position % 2;
    return place;
  endfunction

  function automatic place_t leaf_place(logic slot, int unsigned tree, int unsigned index);
    place_t place;
    place.key  = leaf_key(slot, tree % LANES, (tree / LANES) * (LEAVES_PER_TREE / 2) + index / 2);
    place.half = index % 2;
    return place;
  endfunction

  function automatic logic [NODE_W-1:0] node_word(logic [31:0] threshold, logic [31:0] ctrl);
    return {ctrl[8], ctrl[FEATURE_W-1:0], threshold};
  endfunction

  function automatic logic [NODE_W-1:0] stored_node(logic slot, int unsigned tree,
                                                    int unsigned index);
    place_t                 place;
    logic   [NODE_PAIR_W-1:0] pair;
    place = node_place(slot, tree, index);
    pair  = node_mem.exists(place.key) ? node_mem[place.key] : '0;
    return place.half ? pair[NODE_PAIR_W-1:NODE_W] : pair[NODE_W-1:0];
  endfunction

  function automatic logic [31:0] stored_leaf(logic slot, int unsigned tree, int unsigned index);
    place_t                 place;
    logic   [LEAF_PAIR_W-1:0] pair;
    place = leaf_place(slot, tree, index);
    pair  = leaf_mem.exists(place.key) ? leaf_mem[place.key] : '0;
    return place.half ? pair[LEAF_PAIR_W-1:FP_W] : pair[FP_W-1:0];
  endfunction

  task automatic put_node(logic slot, int unsigned tree, int unsigned index,
                          logic [NODE_W-1:0] node);
    place_t                 place;
    logic   [NODE_PAIR_W-1:0] pair;
    place = node_place(slot, tree, index);
    pair  = node_mem.exists(place.key) ? node_mem[place.key] : '0;
    if (place.half) pair[NODE_PAIR_W-1:NODE_W] = node;
    else pair[NODE_W-1:0] = node;
    node_mem[place.key] = pair;
  endtask

  task automatic put_leaf(logic slot, int unsigned tree, int unsigned index, logic [31:0] value);
    place_t                 place;
    logic   [LEAF_PAIR_W-1:0] pair;
    place = leaf_place(slot, tree, index);
    pair  = leaf_mem.exists(place.key) ? leaf_mem[place.key] : '0;
    if (place.half) pair[LEAF_PAIR_W-1:FP_W] = value;
    else pair[FP_W-1:0] = value;
    leaf_mem[place.key] = pair;
  endtask

  // Requests are granted at random unless the slot is stalled, and reads are
  // answered two cycles after the grant
  logic                   node_grant;
  logic                   leaf_grant;
  logic [1:0]             node_read_q;
  logic [1:0]             leaf_read_q;
  logic [NODE_PAIR_W-1:0] node_data_q   [2];
  logic [LEAF_PAIR_W-1:0] leaf_data_q   [2];
  logic [1:0]             node_bad_q;
  logic [1:0]             leaf_bad_q;
  logic [1:0]             node_slot_q;
  logic [1:0]             leaf_slot_q;

  always @(negedge clk) begin
    node_grant = node_req.valid && !bank_stall[node_req.slot] && ($urandom_range(99) < ready_percent);
    leaf_grant = leaf_req.valid && !bank_stall[leaf_req.slot] && ($urandom_range(99) < ready_percent);
  end

  assign node_req_ready = node_grant && rst_n;
  assign leaf_req_ready = leaf_grant && rst_n;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      node_read_q   <= '0;
      leaf_read_q   <= '0;
      node_bad_q    <= '0;
      leaf_bad_q    <= '0;
      node_rsp      <= '0;
      leaf_rsp      <= '0;
      bank_node_ue  <= 1'b0;
      bank_leaf_ue  <= 1'b0;
    end else begin
      longint unsigned key;
      node_read_q[0] <= 1'b0;
      leaf_read_q[0] <= 1'b0;
      node_bad_q[0]  <= 1'b0;
      leaf_bad_q[0]  <= 1'b0;
      if (node_req_ready) begin
        key = node_key(node_req.slot, node_req.lane, node_req.level, node_req.addr);
        if (node_req.write) begin
          node_mem[key] = node_req.wdata;
          node_writes++;
          node_bad.delete(key);
        end else begin
          node_read_q[0] <= 1'b1;
          node_data_q[0] <= node_mem.exists(key) ? node_mem[key] : '0;
          node_bad_q[0]  <= node_bad.exists(key);
          if (node_bad.exists(key)) bad_reads++;
          node_slot_q[0] <= node_req.slot;
        end
      end
      if (leaf_req_ready) begin
        key = leaf_key(leaf_req.slot, leaf_req.lane, leaf_req.addr);
        if (leaf_req.write) begin
          leaf_mem[key] = leaf_req.wdata;
          leaf_writes++;
          leaf_bad.delete(key);
        end else begin
          leaf_read_q[0] <= 1'b1;
          leaf_data_q[0] <= leaf_mem.exists(key) ? leaf_mem[key] : '0;
          leaf_bad_q[0]  <= leaf_bad.exists(key);
          if (leaf_bad.exists(key)) bad_reads++;
          leaf_slot_q[0] <= leaf_req.slot;
        end
      end
      node_read_q[1] <= node_read_q[0];
      leaf_read_q[1] <= leaf_read_q[0];
      node_data_q[1] <= node_data_q[0];
      leaf_data_q[1] <= leaf_data_q[0];
      node_bad_q[1]  <= node_bad_q[0];
      leaf_bad_q[1]  <= leaf_bad_q[0];
      node_slot_q[1] <= node_slot_q[0];
      leaf_slot_q[1] <= leaf_slot_q[0];

      node_rsp.valid <= node_read_q[1];
      node_rsp.ue    <= node_read_q[1] && node_bad_q[1];
      node_rsp.rdata <= node_bad_q[1] ? ~node_data_q[1] : node_data_q[1];
      leaf_rsp.valid <= leaf_read_q[1];
      leaf_rsp.ue    <= leaf_read_q[1] && leaf_bad_q[1];
      leaf_rsp.rdata <= leaf_bad_q[1] ? ~leaf_data_q[1] : leaf_data_q[1];

      // The bank reports its uncorrectable words to the store as well
      bank_node_ue   <= node_read_q[1] && node_bad_q[1];
      bank_node_slot <= node_slot_q[1];
      bank_leaf_ue   <= leaf_read_q[1] && leaf_bad_q[1];
      bank_leaf_slot <= leaf_slot_q[1];
    end
  end

  // Errors found by evaluations are driven by the tests
  assign node_ue_event = bank_node_ue || eval_node_ue;
  assign node_ue_slot  = eval_node_ue ? eval_node_slot : bank_node_slot;
  assign leaf_ue_event = bank_leaf_ue || eval_leaf_ue;
  assign leaf_ue_slot  = eval_leaf_ue ? eval_leaf_slot : bank_leaf_slot;

  // Host and walk reads carry no packet
  assign node_ue_pkt_id = eval_node_ue ? eval_node_pkt_id : '0;
  assign leaf_ue_pkt_id = eval_leaf_ue ? eval_leaf_pkt_id : '0;

  task automatic evaluation_errors(input logic node, input logic leaf, input logic slot,
                                   input pkt_id_t node_pkt_id, input pkt_id_t leaf_pkt_id,
                                   input logic leaf_slot_differs = 1'b0);
    eval_node_slot   = slot;
    eval_leaf_slot   = slot ^ leaf_slot_differs;
    eval_node_ue     = node;
    eval_leaf_ue     = leaf;
    eval_node_pkt_id = node_pkt_id;
    eval_leaf_pkt_id = leaf_pkt_id;
    @(negedge clk);
    eval_node_ue = 1'b0;
    eval_leaf_ue = 1'b0;
    repeat (3) @(negedge clk);
  endtask

  task automatic evaluation_error(input logic leaf, input logic slot, input pkt_id_t pkt_id);
    evaluation_errors(!leaf, leaf, slot, pkt_id, pkt_id);
  endtask

  // ===========================================================================
  // Faults
  // ===========================================================================

  fault_t      faults [$];
  int unsigned retired_events = 0;
  int unsigned verify_events = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (fault.valid) faults.push_back(fault);
      if (retired_event) retired_events++;
      if (verify_done) verify_events++;
    end
  end

  task automatic expect_fault(input fault_code_e code, input int unsigned index, input string what,
                              input pkt_id_t pkt_id = '0);
    if (faults.size() == 0) begin
      errors++;
      $error("%s: no fault queued", what);
    end else begin
      fault_t f;
      f = faults.pop_front();
      check(f.code == code && f.index == 16'(index) && f.array == 8'd0 && f.pkt_id == pkt_id,
            $sformatf("%s: fault code %0d index %0d packet %0d", what, f.code, f.index,
                      f.pkt_id));
    end
  endtask

  task automatic expect_no_fault(input string what);
    check(faults.size() == 0, $sformatf("%s: %0d unexpected faults", what, faults.size()));
    faults.delete();
  endtask

  // ===========================================================================
  // Register bus
  // ===========================================================================

  `include "tb_reg_bus.svh"
  `include "tb_reg_checks.svh"

  function automatic logic [31:0] address_of(logic slot, logic leaf, int unsigned tree,
                                              int unsigned index);
    return {17'd0, slot, leaf, 7'(tree), 6'(index)};
  endfunction

  task automatic status(output logic [31:0] value);
    reg_read(MODEL_STATUS, value);
  endtask

  task automatic status_expect(input int unsigned bit_number, input logic value, input string what);
    logic [31:0] word;
    status(word);
    check(word[bit_number] == value, $sformatf("%s: MODEL_STATUS 0x%03h bit %0d", what, word,
                                               bit_number));
  endtask

  task automatic model_write(input logic slot, input logic leaf, input int unsigned tree,
                             input int unsigned index, input logic [31:0] data0,
                             input logic [31:0] data1, input logic expect_error,
                             input string what);
    reg_write(MODEL_ADDR, address_of(slot, leaf, tree, index), 1'b0, what);
    reg_write(MODEL_DATA0, data0, 1'b0, what);
    reg_write(MODEL_DATA1, data1, 1'b0, what);
    reg_write(MODEL_CMD, CMD_WRITE, expect_error, what);
  endtask

  task automatic start_verify(input logic [31:0] crc, input logic expect_error, input string what);
    reg_write(MODEL_CRC, crc, 1'b0, what);
    reg_write(MODEL_CMD, CMD_VERIFY, expect_error, what);
  endtask

  task automatic wait_verify(input string what);
    logic [31:0] word;
    reg_poll(MODEL_STATUS, 32'(1) << ST_BUSY, '0, 200, WALK_CYCLES / 200,
             $sformatf("%s: verify walk ended", what), word);
    check(word[ST_DONE], $sformatf("%s: verify walk done", what));
  endtask

  task automatic pulse_frame_start();
    frame_start = 1'b1;
    @(negedge clk);
    frame_start = 1'b0;
    @(negedge clk);
  endtask

  // Packet events as the parser, the framer and the tree array report them,
  // one cycle each. A packet is accepted on the active slot, and it ends
  // either with its end token leaving the tree array or as a discarded
  // duplicate.
  typedef enum {
    PACKET_ACCEPT,
    PACKET_DISCARD,
    PACKET_END
  } packet_event_e;

  task automatic packet_event(input packet_event_e kind, input logic slot);
    if (clk) @(negedge clk);
    unique case (kind)
      PACKET_ACCEPT: begin
        packet_accept      = 1'b1;
        packet_accept_slot = slot;
      end
      PACKET_DISCARD: begin
        packet_discard      = 1'b1;
        packet_discard_slot = slot;
      end
      default: begin
        packet_end      = 1'b1;
        packet_end_slot = slot;
      end
    endcase
    @(negedge clk);
    packet_accept  = 1'b0;
    packet_discard = 1'b0;
    packet_end     = 1'b0;
  endtask

  // A MODEL_CMD write presented in the cycle of a packet event
  task automatic command_with_event(input logic [31:0] command, input packet_event_e kind,
                                    input logic slot, input logic expect_error,
                                    input string what);
    @(negedge clk);
    fork
      reg_write(MODEL_CMD, command, expect_error, what);
      packet_event(kind, slot);
    join
  endtask

  // An access answered at once gets its response at most 4 cycles after the
  // host port takes it (Interface Specification, section 2.5). The register
  // file spends 2 of them, so the store must answer in the second cycle after
  // the request at the latest.
  localparam int unsigned AT_ONCE_CYCLES = 2;

  task automatic command_at_once(input logic [31:0] command, input logic expect_error,
                                 input string what);
    int unsigned waited;
    if (clk) @(negedge clk);
    reg_req.valid = 1'b1;
    reg_req.write = 1'b1;
    reg_req.addr  = MODEL_CMD;
    reg_req.wdata = command;
    waited        = 0;
    do begin
      @(negedge clk);
      waited++;
    end while (!reg_rsp.ready && waited < 100);
    check(reg_rsp.ready && (reg_rsp.error == expect_error),
          $sformatf("%s: response %0d error %0d", what, reg_rsp.ready, reg_rsp.error));
    check(waited <= AT_ONCE_CYCLES, $sformatf("%s: answered after %0d cycles", what, waited));
    @(posedge clk);
    reg_req <= '0;
    @(negedge clk);
  endtask

  // ===========================================================================
  // Image
  // ===========================================================================

  logic [63:0] image_nodes  [IMAGE_NODES];
  logic [31:0] image_leaves [IMAGE_LEAVES];
  logic [95:0] host_writes  [HOST_WRITES];
  logic [31:0] crcs         [3];

  localparam int unsigned CRC_ZERO = 0;
  localparam int unsigned CRC_IMAGE = 1;
  localparam int unsigned CRC_WRITTEN = 2;

  task automatic preload(input logic slot);
    for (int unsigned t = 0; t < TREES; t++) begin
      for (int unsigned n = 0; n < NODES_PER_TREE; n++) begin
        logic [63:0] entry;
        entry = image_nodes[t*NODES_PER_TREE+n];
        put_node(slot, t, n, node_word(entry[31:0], entry[63:32]));
      end
      for (int unsigned l = 0; l < LEAVES_PER_TREE; l++) begin
        put_leaf(slot, t, l, image_leaves[t*LEAVES_PER_TREE+l]);
      end
    end
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  task automatic test_reset_state();
    read_expect(MODEL_STATUS, 32'd0, "MODEL_STATUS after reset");
    read_expect(MODEL_ADDR, 32'd0, "MODEL_ADDR after reset");
    read_expect(MODEL_CRC_RESULT, 32'd0, "MODEL_CRC_RESULT after reset");
    check(slot_usable == 2'b00, "no slot usable after reset");
    check(frame_slot == 1'b0, "frames use slot 0");
    reg_write(MODEL_STATUS, 32'h1, 1'b1, "write to MODEL_STATUS");
    reg_write(MODEL_CRC_RESULT, 32'h1, 1'b1, "write to MODEL_CRC_RESULT");
    reg_write(MODEL_CMD, 32'd9, 1'b1, "unknown command");
    reg_write(MODEL_ADDR, 32'hFFFF_FFFF, 1'b0, "MODEL_ADDR write");
    read_expect(MODEL_ADDR, 32'h0000_7FFF, "MODEL_ADDR keeps bits 14:0");
    reg_write(MODEL_DATA1, 32'hFFFF_FFFF, 1'b0, "MODEL_DATA1 write");
    read_expect(MODEL_DATA1, 32'h0000_013F, "MODEL_DATA1 keeps FEATURE and DEFAULT_RIGHT");
    reg_write(MODEL_DATA1, 32'h1234_5678, 1'b0, "MODEL_DATA1 write");
    read_expect(MODEL_DATA1, 32'h0000_0038, "MODEL_DATA1 reserved bits read 0");
  endtask

  // The commands that would reach the banks, as the register file sees them
  task automatic test_command_open();
    reg_write(MODEL_ADDR, address_of(1'b0, 1'b0, 3, 4), 1'b0, "address in the active slot");
    check(!cmd_open.write && cmd_open.read && cmd_open.verify, "WRITE closed for the active slot");
    reg_write(MODEL_ADDR, address_of(1'b1, 1'b0, 3, 63), 1'b0, "node index 63");
    check(!cmd_open.write && !cmd_open.read && cmd_open.verify, "WRITE and READ closed for node 63");
    reg_write(MODEL_ADDR, address_of(1'b1, 1'b1, 3, 63), 1'b0, "leaf index 63");
    check(cmd_open.write && cmd_open.read, "WRITE and READ open for leaf 63");
  endtask

  task automatic test_write_refusals();
    int unsigned writes_before;
    writes_before = node_writes + leaf_writes;
    model_write(1'b0, 1'b0, 3, 4, 32'h1, 32'h1, 1'b1, "write to the active slot");
    model_write(1'b1, 1'b0, 3, 63, 32'h1, 32'h1, 1'b1, "node index 63");
    reg_write(MODEL_CMD, CMD_READ, 1'b1, "read of node index 63");
    check(node_writes + leaf_writes == writes_before, "refused writes reach no bank");
  endtask

  // The CRC walk of a preloaded image, then host writes over it
  task automatic test_verify_image();
    logic [31:0] value;
    preload(1'b1);
    start_verify(crcs[CRC_IMAGE], 1'b0, "verify the preloaded image");
    status_expect(ST_BUSY, 1'b1, "BUSY during the walk");
    check(!cmd_open.verify, "VERIFY closed during the walk");
    start_verify(crcs[CRC_IMAGE], 1'b1, "VERIFY while a walk runs");

    // A read of the other slot meanwhile leaves the walk intact
    reg_write(MODEL_ADDR, address_of(1'b0, 1'b0, 5, 7), 1'b0, "address in the active slot");
    reg_write(MODEL_CMD, CMD_READ, 1'b0, "READ during the walk");
    read_expect(MODEL_DATA0, 32'd0, "active slot holds zeros");
    wait_verify("preloaded image");
    read_expect(MODEL_CRC_RESULT, crcs[CRC_IMAGE], "CRC of the preloaded image");
    status(value);
    check(value[ST_PASS] && value[ST_VERIFIED1] && !value[ST_VERIFIED0], "slot 1 verified");
    check(slot_usable == 2'b10, "slot 1 usable");
    check(verify_events == 1, "one verify done event");
    expect_no_fault("passing verify");

    // READ of nodes and leaves at their bank positions
    for (int unsigned i = 0; i < 40; i++) begin
      int unsigned tree;
      int unsigned index;
      logic        leaf;
      tree  = $urandom_range(TREES - 1);
      leaf  = i[0];
      index = leaf ? $urandom_range(LEAVES_PER_TREE - 1) : $urandom_range(NODES_PER_TREE - 1);
      if (i < 4) index = (i < 2) ? 0 : (leaf ? 63 : 62);
      reg_write(MODEL_ADDR, address_of(1'b1, leaf, tree, index), 1'b0, "READ address");
      reg_write(MODEL_CMD, CMD_READ, 1'b0, "READ");
      if (leaf) begin
        read_expect(MODEL_DATA0, image_leaves[tree*LEAVES_PER_TREE+index],
                    $sformatf("leaf %0d of tree %0d", index, tree));
        read_expect(MODEL_DATA1, 32'd0, "leaf READ clears MODEL_DATA1");
      end else begin
        logic [63:0] entry;
        entry = image_nodes[tree*NODES_PER_TREE+index];
        read_expect(MODEL_DATA0, entry[31:0], $sformatf("threshold of node %0d tree %0d", index,
                                                        tree));
        read_expect(MODEL_DATA1, entry[63:32], $sformatf("control of node %0d tree %0d", index,
                                                         tree));
      end
    end
    status_expect(ST_VERIFIED1, 1'b1, "READ keeps VERIFIED");

    // Host writes land at the bank positions and clear VERIFIED
    for (int unsigned w = 0; w < HOST_WRITES; w++) begin
      logic [95:0] entry;
      logic [31:0] addr;
      entry = host_writes[w];
      addr  = entry[95:64];
      reg_write(MODEL_ADDR, addr, 1'b0, "write address");
      reg_write(MODEL_DATA0, entry[63:32], 1'b0, "write data 0");
      reg_write(MODEL_DATA1, entry[31:0], 1'b0, "write data 1");
      reg_write(MODEL_CMD, CMD_WRITE, 1'b0, "WRITE");
      if (addr[13]) begin
        check(stored_leaf(1'b1, addr[12:6], addr[5:0]) == entry[63:32],
              $sformatf("leaf write %0d at its bank position", w));
      end else begin
        check(stored_node(1'b1, addr[12:6], addr[5:0]) == node_word(entry[63:32], entry[31:0]),
              $sformatf("node write %0d at its bank position", w));
      end
    end
    status_expect(ST_VERIFIED1, 1'b0, "a write clears VERIFIED");

    // Wrong CRC first, then the right one
    start_verify(crcs[CRC_WRITTEN] ^ 32'h0000_0100, 1'b0, "verify with a wrong CRC");
    wait_verify("wrong CRC");
    read_expect(MODEL_CRC_RESULT, crcs[CRC_WRITTEN], "computed CRC after a mismatch");
    status(value);
    check(!value[ST_PASS] && !value[ST_VERIFIED1], "mismatch leaves slot 1 unverified");
    repeat (3) @(negedge clk);
    expect_fault(FAULT_VERIFY_FAILED, 1, "mismatch");
    start_verify(crcs[CRC_WRITTEN], 1'b0, "verify after the host writes");
    wait_verify("written image");
    read_expect(MODEL_CRC_RESULT, crcs[CRC_WRITTEN], "CRC after the host writes");
    status_expect(ST_VERIFIED1, 1'b1, "written image verified");
    expect_no_fault("second verify");
  endtask

  // A write to the slot under verify fails the walk whatever it writes
  task automatic test_write_during_verify();
    logic [31:0] value;
    logic [63:0] entry;
    entry = image_nodes[9*NODES_PER_TREE+3];
    start_verify(crcs[CRC_WRITTEN], 1'b0, "verify before the write");
    repeat (500) @(negedge clk);
    model_write(1'b1, 1'b0, 9, 3, stored_node(1'b1, 9, 3) [31:0],
                {23'd0, stored_node(1'b1, 9, 3) [38], 2'd0, stored_node(1'b1, 9, 3) [37:32]}, 1'b0,
                "same data written during the walk");
    repeat (20) @(negedge clk);
    status(value);
    check(!value[ST_BUSY] && value[ST_DONE] && !value[ST_PASS] && !value[ST_VERIFIED1],
          "walk failed by the write");
    read_expect(MODEL_CRC_RESULT, 32'd0, "cancelled walk reports CRC 0");
    expect_fault(FAULT_VERIFY_FAILED, 1, "write during verify");
    start_verify(crcs[CRC_WRITTEN], 1'b0, "verify again");
    wait_verify("after the cancelled walk");
    status_expect(ST_VERIFIED1, 1'b1, "slot 1 verified again");
  endtask

  task automatic test_activate();
    logic [31:0] value;
    reg_write(MODEL_CMD, CMD_ACTIVATE, 1'b0, "ACTIVATE slot 1");
    status(value);
    check(value[ST_PENDING] && !value[ST_REFUSED] && !value[ST_ACTIVE], "activation pending");
    check(frame_slot == 1'b1, "the next frame takes slot 1");
    check(!cmd_open.verify, "VERIFY closed while an activation is pending");
    start_verify(crcs[CRC_ZERO], 1'b1, "VERIFY while an activation is pending");
    reg_write(MODEL_CMD, CMD_REVERT, 1'b0, "REVERT while pending changes nothing");
    status_expect(ST_PENDING, 1'b1, "still pending");
    repeat (50) @(negedge clk);
    status_expect(ST_ACTIVE, 1'b0, "no swap without a frame start");
    packet_event(PACKET_ACCEPT, 1'b0);
    check(slot_busy == 2'b01, "a packet accepted on slot 0");
    pulse_frame_start();
    status(value);
    check(value[ST_ACTIVE] && !value[ST_PENDING] && value[ST_VERIFIED1], "slot 1 active");
    check(frame_slot == 1'b1, "slot 1 drives evaluation");

    // The old slot is writable once its packet has left the tree array
    reg_write(MODEL_ADDR, address_of(1'b0, 1'b1, 0, 0), 1'b0, "address in the old slot");
    check(!cmd_open.write && cmd_open.read, "WRITE closed while the old slot is in flight");
    model_write(1'b0, 1'b1, 0, 0, 32'h5, 32'h0, 1'b1, "old slot still in flight");
    model_write(1'b1, 1'b1, 0, 0, 32'h5, 32'h0, 1'b1, "write to the new active slot");
    packet_event(PACKET_END, 1'b0);
    check(slot_busy == 2'b00, "no packet in flight");
    model_write(1'b0, 1'b1, 0, 0, 32'h0, 32'h0, 1'b0, "old slot written after draining");

    // ACTIVATE of an unverified slot
    reg_write(MODEL_CMD, CMD_ACTIVATE, 1'b0, "ACTIVATE unverified slot 0");
    status(value);
    check(value[ST_REFUSED] && !value[ST_PENDING], "activation refused");
    expect_no_fault("activation");
  endtask

  // A write to a slot that waits for activation cancels the activation
  task automatic test_write_during_activation();
    logic [31:0] value;
    start_verify(crcs[CRC_ZERO], 1'b0, "verify slot 0 of zeros");
    wait_verify("slot 0");
    status_expect(ST_VERIFIED0, 1'b1, "slot 0 verified");
    reg_write(MODEL_CMD, CMD_REVERT, 1'b0, "REVERT to slot 0");
    status(value);
    check(value[ST_PENDING] && !value[ST_REFUSED], "revert pending");
    model_write(1'b0, 1'b0, 20, 2, 32'h3F80_0000, 32'h0000_0005, 1'b0, "write to the pending slot");
    status(value);
    check(!value[ST_PENDING] && value[ST_REFUSED] && !value[ST_VERIFIED0],
          "write cancelled the activation");
    check(frame_slot == 1'b1, "frames keep slot 1");
    pulse_frame_start();
    status_expect(ST_ACTIVE, 1'b1, "no swap after the cancel");

    // Restore slot 0 and revert for real
    model_write(1'b0, 1'b0, 20, 2, 32'h0, 32'h0, 1'b0, "restore slot 0");
    start_verify(crcs[CRC_ZERO], 1'b0, "verify slot 0 again");
    wait_verify("slot 0 again");
    reg_write(MODEL_CMD, CMD_REVERT, 1'b0, "REVERT");
    status_expect(ST_REFUSED, 1'b0, "accepted REVERT clears REFUSED");
    pulse_frame_start();
    status(value);
    check(!value[ST_ACTIVE] && value[ST_VERIFIED0] && value[ST_VERIFIED1],
          "reverted to slot 0, slot 1 still verified");
    check(slot_usable == 2'b11, "both slots usable");
    expect_no_fault("revert");
  endtask

  // Uncorrectable words: evaluation in the active slot, a verify walk, a READ
  task automatic test_retire();
    logic [31:0] value;
    place_t      place;
    int unsigned retired_before;
    retired_before = retired_events;

    // Inactive slot: VERIFIED cleared only
    evaluation_error(1'b0, 1'b1, 32'd17);
    status(value);
    check(!value[ST_VERIFIED1] && value[ST_VERIFIED0] && !value[ST_RETIRED],
          "inactive slot unverified by an uncorrectable word");
    expect_no_fault("inactive slot error");

    // Reverify slot 1 and make it pending, then retire the active slot
    start_verify(crcs[CRC_WRITTEN], 1'b0, "verify slot 1");
    wait_verify("slot 1 before retire");
    reg_write(MODEL_CMD, CMD_ACTIVATE, 1'b0, "ACTIVATE slot 1");
    evaluation_error(1'b1, 1'b0, 32'h0001_2345);
    status(value);
    check(value[ST_RETIRED] && !value[ST_VERIFIED0] && value[ST_PENDING],
          "active slot retired, activation still pending");
    check(slot_usable == 2'b10, "retired slot not usable");
    check(retired_events == retired_before + 1, "one retired event");
    expect_fault(FAULT_SLOT_RETIRED, 0, "retire", 32'h0001_2345);
    evaluation_error(1'b0, 1'b0, 32'd18);
    expect_no_fault("second error in a retired slot");
    pulse_frame_start();
    status(value);
    check(value[ST_ACTIVE] && !value[ST_RETIRED] && !value[ST_PENDING], "swap clears RETIRED");

    // Uncorrectable word met by a walk and by a READ of slot 0
    place = node_place(1'b0, 77, 12);
    node_bad[place.key] = 1'b1;
    start_verify(crcs[CRC_ZERO], 1'b0, "verify over an uncorrectable word");
    wait_verify("uncorrectable word");
    status(value);
    check(!value[ST_PASS] && !value[ST_VERIFIED0], "walk failed on the word");
    read_expect(MODEL_CRC_RESULT, 32'd0, "failed walk reports CRC 0");
    expect_fault(FAULT_VERIFY_FAILED, 0, "walk over an uncorrectable word");
    reg_write(MODEL_ADDR, address_of(1'b0, 1'b0, 77, 11), 1'b0, "READ address of the bad word");
    reg_write(MODEL_CMD, CMD_READ, 1'b0, "READ the bad word");
    status_expect(ST_READ_UE, 1'b1, "READ_UE set");
    reg_write(MODEL_ADDR, address_of(1'b0, 1'b0, 77, 10), 1'b0, "READ address of a good word");
    reg_write(MODEL_CMD, CMD_READ, 1'b0, "READ a good word");
    status_expect(ST_READ_UE, 1'b0, "READ_UE cleared");
    expect_no_fault("reads");

    // Node and leaf words of the active slot in one cycle: the node's packet
    evaluation_errors(1'b1, 1'b1, 1'b1, 32'd41, 32'd40);
    status(value);
    check(value[ST_RETIRED] && !value[ST_VERIFIED1], "slot 1 retired by node and leaf words");
    expect_fault(FAULT_SLOT_RETIRED, 1, "node and leaf words in one cycle", 32'd41);
    expect_no_fault("one entry for both words");
  endtask

  // A WRITE into an uncorrectable pair word stores the new node or leaf and
  // its sibling empty, never the unreadable sibling
  task automatic test_write_into_uncorrectable();
    place_t      place;
    logic [31:0] value;
    int unsigned ue_before;
    status_expect(ST_ACTIVE, 1'b1, "slot 0 is the inactive slot");
    status_expect(ST_READ_UE, 1'b0, "READ_UE clear before the writes");

    // Node 5 of a pair whose sibling node 6 holds data
    put_node(1'b0, 33, 5, node_word(32'h4120_0000, 32'h0000_0107));
    put_node(1'b0, 33, 6, node_word(32'hC2C8_0000, 32'h0000_0015));
    place = node_place(1'b0, 33, 5);
    node_bad[place.key] = 1'b1;
    model_write(1'b0, 1'b0, 33, 5, 32'h3F80_0000, 32'h0000_0122, 1'b0,
                "node WRITE into an uncorrectable word answers OKAY");
    check(stored_node(1'b0, 33, 5) == node_word(32'h3F80_0000, 32'h0000_0122),
          "node WRITE stores the new node");
    check(stored_node(1'b0, 33, 6) == '0, "node WRITE stores the sibling empty");
    check(!node_bad.exists(place.key), "node word rewritten with valid check bits");

    // Odd leaf 21 whose sibling leaf 20 holds data
    put_leaf(1'b0, 40, 20, 32'hBF00_0000);
    put_leaf(1'b0, 40, 21, 32'h4000_0000);
    place = leaf_place(1'b0, 40, 21);
    leaf_bad[place.key] = 1'b1;
    model_write(1'b0, 1'b1, 40, 21, 32'h4040_0000, 32'h0, 1'b0,
                "leaf WRITE into an uncorrectable word answers OKAY");
    check(stored_leaf(1'b0, 40, 21) == 32'h4040_0000, "leaf WRITE stores the new leaf");
    check(stored_leaf(1'b0, 40, 20) == 32'h0, "leaf WRITE stores the sibling empty");
    check(!leaf_bad.exists(place.key), "leaf word rewritten with valid check bits");

    // A readable sibling is kept
    model_write(1'b0, 1'b0, 33, 6, 32'h4110_0000, 32'h0000_0003, 1'b0, "node WRITE beside it");
    check(stored_node(1'b0, 33, 5) == node_word(32'h3F80_0000, 32'h0000_0122),
          "readable sibling kept");

    status(value);
    check(!value[ST_READ_UE] && !value[ST_VERIFIED0], "WRITE leaves READ_UE and VERIFIED0 clear");
    expect_no_fault("writes into uncorrectable words");
  endtask

  task automatic test_reset_mid_walk();
    logic [31:0] value;
    model_write(1'b0, 1'b0, 77, 11, 32'h0, 32'h0, 1'b0, "rewrite the bad word");
    start_verify(crcs[CRC_ZERO], 1'b0, "verify before reset");
    repeat (300) @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    check(!node_req.valid && !leaf_req.valid && !fault.valid, "no request in reset");
    rst_n = 1'b1;
    reg_req.valid = 1'b1;
    reg_req.write = 1'b0;
    reg_req.addr  = MODEL_STATUS;
    @(negedge clk);
    while (!reg_rsp.ready) @(negedge clk);
    check(reg_rsp.rdata == 32'd0, "status in the first cycle after reset");
    @(posedge clk);
    reg_req <= '0;
    @(negedge clk);
    faults.delete();

    // The banks keep their words, so slot 1 still holds the written image
    start_verify(crcs[CRC_WRITTEN], 1'b0, "verify after reset");
    wait_verify("after reset");
    status(value);
    check(value[ST_PASS] && value[ST_VERIFIED1] && !value[ST_ACTIVE], "slot 1 verified after reset");
    expect_no_fault("after reset");
  endtask

  // An uncorrectable word of the walk's slot found by another reader ends the
  // walk at once, and the walk reads no further word
  task automatic expect_walk_ended(input int unsigned reads_expected, input string what);
    logic [31:0] value;
    repeat (10) @(negedge clk);
    status(value);
    check(!value[ST_BUSY] && value[ST_DONE] && !value[ST_PASS] && !value[ST_VERIFIED1],
          $sformatf("%s: walk failed", what));
    read_expect(MODEL_CRC_RESULT, 32'd0, $sformatf("%s: CRC 0", what));
    check(bad_reads == reads_expected, $sformatf("%s: %0d reads of bad words, expected %0d", what,
                                                 bad_reads, reads_expected));
    reg_write(MODEL_CMD, CMD_ACTIVATE, 1'b0, what);
    status(value);
    check(value[ST_REFUSED] && !value[ST_PENDING], $sformatf("%s: ACTIVATE refused", what));
  endtask

  task automatic test_error_ends_walk();
    logic [31:0] value;
    place_t      place;
    int unsigned reads_before;
    int unsigned verify_before;
    status(value);
    check(!value[ST_ACTIVE] && value[ST_VERIFIED1], "slot 1 verified and inactive");

    // READ of a leaf word that the walk has not reached
    place = leaf_place(1'b1, 120, 9);
    leaf_bad[place.key] = 1'b1;
    reads_before = bad_reads;
    verify_before = verify_events;
    start_verify(crcs[CRC_WRITTEN], 1'b0, "verify before a leaf READ");
    reg_write(MODEL_ADDR, address_of(1'b1, 1'b1, 120, 9), 1'b0, "READ address of a bad leaf");
    reg_write(MODEL_CMD, CMD_READ, 1'b0, "READ of a bad leaf during the walk");
    status_expect(ST_READ_UE, 1'b1, "READ_UE after the leaf READ");
    expect_walk_ended(reads_before + 1, "leaf READ during the walk");
    check(verify_events == verify_before + 1, "one verify done event for the leaf READ");
    expect_fault(FAULT_VERIFY_FAILED, 1, "leaf READ during the walk");
    expect_no_fault("leaf READ during the walk");
    leaf_bad.delete(place.key);

    // READ of a node word
    place = node_place(1'b1, 100, 20);
    node_bad[place.key] = 1'b1;
    reads_before = bad_reads;
    start_verify(crcs[CRC_WRITTEN], 1'b0, "verify before a node READ");
    reg_write(MODEL_ADDR, address_of(1'b1, 1'b0, 100, 20), 1'b0, "READ address of a bad node");
    reg_write(MODEL_CMD, CMD_READ, 1'b0, "READ of a bad node during the walk");
    expect_walk_ended(reads_before + 1, "node READ during the walk");
    expect_fault(FAULT_VERIFY_FAILED, 1, "node READ during the walk");
    expect_no_fault("node READ during the walk");
    node_bad.delete(place.key);

    // An evaluation of the walk's slot
    start_verify(crcs[CRC_WRITTEN], 1'b0, "verify before an evaluation error");
    repeat (100) @(negedge clk);
    reads_before = bad_reads;
    evaluation_error(1'b1, 1'b1, 32'd55);
    expect_walk_ended(reads_before, "evaluation error during the walk");
    status_expect(ST_RETIRED, 1'b0, "inactive slot not retired");
    expect_fault(FAULT_VERIFY_FAILED, 1, "evaluation error during the walk");
    expect_no_fault("evaluation error during the walk");

    // A scrub find of the walk's slot, which carries no packet
    start_verify(crcs[CRC_WRITTEN], 1'b0, "verify before a scrub find");
    repeat (100) @(negedge clk);
    reads_before = bad_reads;
    evaluation_error(1'b0, 1'b1, '0);
    expect_walk_ended(reads_before, "scrub find during the walk");
    status_expect(ST_RETIRED, 1'b0, "inactive slot not retired by the scrub find");
    expect_fault(FAULT_VERIFY_FAILED, 1, "scrub find during the walk");
    expect_no_fault("scrub find during the walk");

    // A retire of the active slot in the cycle the walk fails: both faults
    start_verify(crcs[CRC_WRITTEN], 1'b0, "verify before a retire");
    repeat (100) @(negedge clk);
    evaluation_errors(1'b1, 1'b1, 1'b0, 32'd61, 32'd62, 1'b1);
    expect_walk_ended(reads_before, "retire in the cycle the walk fails");
    status_expect(ST_RETIRED, 1'b1, "active slot retired");
    expect_fault(FAULT_SLOT_RETIRED, 0, "retire beside a failed walk", 32'd61);
    expect_fault(FAULT_VERIFY_FAILED, 1, "failed walk beside a retire");
    expect_no_fault("retire beside a failed walk");

    // Slot 1 verifies again once the walk reads clean words
    start_verify(crcs[CRC_WRITTEN], 1'b0, "verify after the errors");
    wait_verify("after the errors");
    status_expect(ST_VERIFIED1, 1'b1, "slot 1 verified again");
    expect_no_fault("verify after the errors");
  endtask

  // WRITE and VERIFY of the slot just swapped out wait for the packets that
  // started on it, whether they are still before the tree array, in it, or
  // discarded as duplicates. Slot 0 is active and both slots verified.
  task automatic test_commands_in_flight();
    logic [31:0] value;
    status(value);
    check(!value[ST_ACTIVE] && value[ST_VERIFIED0] && value[ST_VERIFIED1],
          "slot 0 active, both verified");
    packet_event(PACKET_ACCEPT, 1'b0);
    packet_event(PACKET_ACCEPT, 1'b0);
    reg_write(MODEL_CMD, CMD_ACTIVATE, 1'b0, "ACTIVATE slot 1");
    pulse_frame_start();
    status_expect(ST_ACTIVE, 1'b1, "slot 1 active");

    // Two packets of slot 0 in flight
    reg_write(MODEL_ADDR, address_of(1'b0, 1'b0, 7, 9), 1'b0, "address in slot 0");
    check(!cmd_open.write && !cmd_open.verify, "WRITE and VERIFY closed while slot 0 is in flight");
    model_write(1'b0, 1'b0, 7, 9, 32'h4000_0000, 32'h2, 1'b1, "WRITE while two packets fly");
    start_verify(crcs[CRC_ZERO], 1'b1, "VERIFY while two packets fly");
    status(value);
    check(value[ST_VERIFIED0] && !value[ST_BUSY], "refused VERIFY keeps VERIFIED0");
    check(slot_usable == 2'b11, "slot 0 still usable for its packets");

    // One leaves the tree array, the other is discarded as a duplicate. A
    // command in the cycle of the last end is still refused.
    packet_event(PACKET_END, 1'b0);
    model_write(1'b0, 1'b0, 7, 9, 32'h4000_0000, 32'h2, 1'b1, "WRITE while one packet flies");
    start_verify(crcs[CRC_ZERO], 1'b1, "VERIFY while one packet flies");
    command_with_event(CMD_VERIFY, PACKET_DISCARD, 1'b0, 1'b1, "VERIFY beside the last end");
    status_expect(ST_VERIFIED0, 1'b1, "VERIFIED0 kept");
    check(cmd_open.verify && cmd_open.write, "WRITE and VERIFY open once slot 0 has drained");
    start_verify(crcs[CRC_ZERO], 1'b0, "VERIFY after the last end");
    wait_verify("slot 0 after draining");
    status_expect(ST_VERIFIED0, 1'b1, "slot 0 verified again");

    // Back to slot 0, with a packet of slot 1 ending in a WRITE's cycle
    packet_event(PACKET_ACCEPT, 1'b1);
    reg_write(MODEL_CMD, CMD_REVERT, 1'b0, "REVERT to slot 0");
    pulse_frame_start();
    status_expect(ST_ACTIVE, 1'b0, "slot 0 active again");
    reg_write(MODEL_ADDR, address_of(1'b1, 1'b1, 2, 3), 1'b0, "address in slot 1");
    reg_write(MODEL_DATA0, 32'h3F80_0000, 1'b0, "data for slot 1");
    command_with_event(CMD_WRITE, PACKET_END, 1'b1, 1'b1, "WRITE beside the last end");
    status(value);
    check(value[ST_VERIFIED0] && value[ST_VERIFIED1] && slot_busy == 2'b00,
          "both slots verified, none in flight");
    expect_no_fault("commands in flight");
  endtask

  // Commands that need no bank are answered at once while a walk runs, and a
  // walk cancelled while its read is still out leaves nothing to the next one
  task automatic test_commands_during_walk();
    logic [31:0] value;
    status(value);
    check(!value[ST_ACTIVE] && value[ST_VERIFIED1], "slot 1 inactive and verified");
    start_verify(crcs[CRC_WRITTEN], 1'b0, "walk for the commands");
    for (int unsigned i = 0; i < 60; i++) begin
      repeat ($urandom_range(0, 6)) @(negedge clk);
      unique case (i % 7)
        0: command_at_once(CMD_VERIFY, 1'b1, "VERIFY while a walk runs");
        1: command_at_once(CMD_ACTIVATE, 1'b0, "ACTIVATE while a walk runs");
        2: command_at_once(CMD_REVERT, 1'b0, "REVERT while a walk runs");
        3: command_at_once(32'd6, 1'b1, "unknown command while a walk runs");
        4: begin
          reg_write(MODEL_ADDR, address_of(1'b1, 1'b0, 9, 63), 1'b0, "node 63 of the walked slot");
          command_at_once(CMD_READ, 1'b1, "READ of node 63 while a walk runs");
        end
        5: begin
          reg_write(MODEL_ADDR, address_of(1'b1, 1'b0, 9, 63), 1'b0, "node 63 of the walked slot");
          command_at_once(CMD_WRITE, 1'b1, "WRITE of node 63 while a walk runs");
        end
        default: begin
          reg_write(MODEL_ADDR, address_of(1'b0, 1'b0, 9, 4), 1'b0, "address in the active slot");
          command_at_once(CMD_WRITE, 1'b1, "WRITE to the active slot while a walk runs");
        end
      endcase
    end
    status(value);
    check(value[ST_BUSY] && value[ST_REFUSED] && !value[ST_PENDING],
          "walk still running, activations refused");
    wait_verify("walk beside the commands");
    status(value);
    check(value[ST_PASS] && value[ST_VERIFIED1], "walk passed beside the commands");
    read_expect(MODEL_CRC_RESULT, crcs[CRC_WRITTEN], "CRC beside the commands");
    expect_no_fault("commands during a walk");

    // A scrub find cancels the walk with its read out, and VERIFY follows at once
    for (int unsigned i = 0; i < 8; i++) begin
      start_verify(crcs[CRC_WRITTEN], 1'b0, "walk to cancel");
      repeat (200 + $urandom_range(0, 7)) @(negedge clk);
      eval_node_slot = 1'b1;
      eval_node_pkt_id = '0;
      eval_node_ue = 1'b1;
      @(negedge clk);
      eval_node_ue = 1'b0;
      reg_write(MODEL_CMD, CMD_VERIFY, 1'b0, "VERIFY right after the cancel");
      wait_verify("walk after a cancel");
      status(value);
      check(value[ST_PASS] && value[ST_VERIFIED1], "walk after a cancel passes");
      read_expect(MODEL_CRC_RESULT, crcs[CRC_WRITTEN], "CRC of the walk after a cancel");
      expect_fault(FAULT_VERIFY_FAILED, 1, "cancelled walk");
      expect_no_fault("walk after a cancel");
    end
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    bank_stall[0] = 1'b0;
    bank_stall[1] = 1'b0;
    $readmemh("nodes.mem", image_nodes);
    $readmemh("leaves.mem", image_leaves);
    $readmemh("writes.mem", host_writes);
    $readmemh("crc.mem", crcs);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    test_reset_state();
    test_command_open();
    test_write_refusals();
    test_verify_image();
    test_write_during_verify();
    test_activate();
    test_write_during_activation();
    test_commands_in_flight();
    test_commands_during_walk();
    test_retire();
    test_write_into_uncorrectable();
    test_reset_mid_walk();
    test_error_ends_walk();

    repeat (5) @(negedge clk);
    $display("%0d cycles", cycle);
    finish_test();
  end

endmodule
