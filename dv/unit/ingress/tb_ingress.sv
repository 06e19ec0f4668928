// =============================================================================
// tb_ingress.sv : parser, buffer and framer chained as in the top level
// =============================================================================

`timescale 1ns / 1ps

module tb_ingress;
  import sgb_pkg::*;
  import tb_unit_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 5000;
  localparam int unsigned SEED            = 11;
  localparam int unsigned LATENCY         = 3;

  logic              clk;
  logic              rst_n;
  logic [DATA_W-1:0] tdata;
  logic [KEEP_W-1:0] tkeep;
  logic              tvalid;
  logic              tlast;
  logic              tuser;
  logic              tready;
  logic              slot;
  logic              frame_start;
  logic              init_done;
  logic              buffer_overrun;
  pay_beat_t         parser_beat;
  logic              parser_beat_valid;
  pay_beat_t         buffer_beat;
  logic              buffer_beat_valid;
  logic              buffer_beat_ready;
  frm_item_t         item;
  logic              item_valid;
  logic              item_ready;
  logic              busy_parser;
  logic              busy_buffer;
  logic              busy_framer;
  logic              gap_event;
  reg_req_t          reg_req;
  reg_rsp_t          reg_rsp;
  reg_rsp_t          framer_rsp;
  count_inc_t        count_parser;
  count_inc_t        count_buffer;
  count_inc_t        count_framer;
  fault_t            fault_parser;
  fault_t            fault_buffer;
  fault_t            fault_framer;
  logic              inject_done_parser;
  logic              inject_done_buffer;
  logic [ARRAYS-1:0] scrub_wrap;
  scrub_cfg_t        scrub_cfg;

  sgb_ingress_parser u_parser (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .active_i         (rst_n),
    .s_axis_tdata_i   (tdata),
    .s_axis_tkeep_i   (tkeep),
    .s_axis_tvalid_i  (tvalid),
    .s_axis_tlast_i   (tlast),
    .s_axis_tuser_i   (tuser),
    .s_axis_tready_o  (tready),
    .accept_i         (init_done),
    .buffer_overrun_i (buffer_overrun),
    .frame_slot_i     (slot),
    .frame_start_o    (frame_start),
    .beat_o           (parser_beat),
    .beat_valid_o     (parser_beat_valid),
    .busy_o           (busy_parser),
    .reg_req_i        (reg_req),
    .reg_rsp_o        (reg_rsp),
    .count_inc_o      (count_parser),
    .fault_o          (fault_parser),
    .scrub_cfg_i      (scrub_cfg),
    .ecc_inject_i     ('0),
    .inject_done_o    (inject_done_parser),
    .init_done_o      (init_done),
    .scrub_wrap_o     (scrub_wrap)
  );

  sgb_ingress_buffer u_buffer (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .beat_i        (parser_beat),
    .beat_valid_i  (parser_beat_valid),
    .beat_o        (buffer_beat),
    .beat_valid_o  (buffer_beat_valid),
    .beat_ready_i  (buffer_beat_ready),
    .overrun_o     (buffer_overrun),
    .busy_o        (busy_buffer),
    .count_inc_o   (count_buffer),
    .fault_o       (fault_buffer),
    .ecc_inject_i  ('0),
    .inject_done_o (inject_done_buffer)
  );

  sgb_msg_framer u_framer (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .beat_i          (buffer_beat),
    .beat_valid_i    (buffer_beat_valid),
    .beat_ready_o    (buffer_beat_ready),
    .host_op_i       ('0),
    .host_op_valid_i (1'b0),
    .host_op_ready_o (),
    .item_o          (item),
    .item_valid_o    (item_valid),
    .item_ready_i    (item_ready),
    .gap_declare_i   ('0),
    .gap_event_o     (gap_event),
    .busy_o          (busy_framer),
    .reg_req_i       ('0),
    .reg_rsp_o       (framer_rsp),
    .count_inc_o     (count_framer),
    .fault_o         (fault_framer)
  );

  initial clk = 1'b0;
  always #1.5625 clk = !clk;

  // ===========================================================================
  // Bookkeeping
  // ===========================================================================

  int unsigned cycle;
  int unsigned idle_cycles;
  int unsigned counters [COUNTERS];
  int unsigned beats_sent;
  int unsigned sent_cycle [int unsigned];
  int unsigned items_checked;
  int unsigned latency_items;
  bit          latency_mode;
  int          expect_fd;
  int unsigned stall_phase;

  always @(posedge clk) begin
    cycle       <= cycle + 1;
    idle_cycles <= (tvalid || (item_valid && item_ready)) ? 0 : idle_cycles + 1;
    if (idle_cycles > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no progress for %0d cycles", idle_cycles);
    end
    if (rst_n) begin
      for (int i = 0; i < COUNTERS; i++) begin
        if (count_parser[i] || count_buffer[i] || count_framer[i]) begin
          counters[i]++;
        end
      end
      if (tvalid && tready) begin
        beats_sent++;
        sent_cycle[beats_sent] = cycle;
      end
      if (fault_buffer.valid || fault_parser.valid) begin
        $fatal(1, "unexpected fault %0d from the parser or %0d from the buffer",
               fault_parser.code, fault_buffer.code);
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      item_ready  <= 1'b0;
      stall_phase <= 0;
    end else if (latency_mode) begin
      item_ready <= 1'b1;
    end else if (stall_phase != 0) begin
      stall_phase <= stall_phase - 1;
      item_ready  <= 1'b0;
    end else if (!busy_buffer && $urandom_range(0, 999) < 4) begin
      // A long stall starts only on an empty buffer, so it never overruns
      stall_phase <= $urandom_range(20, 200);
      item_ready  <= 1'b0;
    end else begin
      item_ready <= $urandom_range(0, 99) < 75;
    end
  end

  // ===========================================================================
  // Item check
  // ===========================================================================

  always @(posedge clk) begin
    string       tag;
    int          code;
    int          kind, msg_idx, partition, gapped, item_slot, keep, beat_idx, first, last;
    int          commit, op, lat, order;
    logic [31:0] pkt_id;
    logic [63:0] data;
    bit          ok;

    if (rst_n && item_valid && item_ready) begin
      code = $fscanf(expect_fd, "%s %d %h %d %d %d %d %h %h %d %d %d %d %d %d %d", tag, kind,
                     pkt_id, msg_idx, partition, gapped, item_slot, data, keep, beat_idx, first,
                     last, commit, op, lat, order);
      if (code != 16) begin
        $fatal(1, "item %0d: more items than expected", items_checked);
      end
      ok = int'(item.kind) == kind && item.tag.pkt_id == pkt_id
        && int'(item.tag.partition) == partition && int'(item.tag.gapped) == gapped
        && int'(item.tag.model_slot) == item_slot;
      if (kind == int'(ITEM_MSG)) begin
        ok &= int'(item.tag.msg_idx) == msg_idx && int'(item.keep) == keep
           && ((item.data & keep_mask(item.keep)) == (data & keep_mask(8'(keep))))
           && int'(item.beat) == beat_idx && int'(item.first) == first
           && int'(item.last) == last;
      end else begin
        ok &= int'(item.commit) == commit;
      end
      if (!ok) begin
        $write("expected kind %0d pkt %h idx %0d part %0d gapped %0d slot %0d", kind, pkt_id,
               msg_idx, partition, gapped, item_slot);
        $display(" data %h keep %h beat %0d first %0d last %0d commit %0d", data, keep,
                 beat_idx, first, last, commit);
        $write("got      kind %0d pkt %h idx %0d part %0d gapped %0d slot %0d", item.kind,
               item.tag.pkt_id, item.tag.msg_idx, item.tag.partition, item.tag.gapped,
               item.tag.model_slot);
        $display(" data %h keep %h beat %0d first %0d last %0d commit %0d", item.data,
                 item.keep, item.beat, item.first, item.last, item.commit);
        $fatal(1, "item %0d mismatch at cycle %0d", items_checked, cycle);
      end
      if (lat != 0) begin
        latency_items++;
        if (cycle != sent_cycle[lat] + LATENCY + order) begin
          $fatal(1, "item %0d left %0d cycles after its s_axis beat, expected %0d",
                 items_checked, cycle - sent_cycle[lat], LATENCY + order);
        end
      end
      items_checked++;
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  `include "tb_reg_bus.svh"

  task automatic run_stimulus();
    int          fd;
    string       kind;
    int          code;
    int          gap, keep, last, user, slot_in;
    logic [63:0] data;
    logic [15:0] addr;
    logic [31:0] value;
    logic [31:0] rdata;
    logic        error;

    fd = $fopen("stim.txt", "r");
    if (fd == 0) begin
      $fatal(1, "cannot open stim.txt");
    end
    while (!$feof(fd)) begin
      code = $fscanf(fd, "%s", kind);
      if (code != 1) begin
        break;
      end
      if (kind == "W") begin
        code = $fscanf(fd, "%h %h", addr, value);
        reg_access(1'b1, addr, value, rdata, error);
        if (error) begin
          $fatal(1, "write %h refused", addr);
        end
      end else if (kind == "L") begin
        while (busy_parser || busy_buffer || busy_framer || item_valid) @(negedge clk);
        latency_mode = 1'b1;
        repeat (4) @(negedge clk);
      end else begin
        code = $fscanf(fd, "%d %h %h %d %d %d", gap, data, keep, last, user, slot_in);
        repeat (gap) @(negedge clk);
        tdata  = data;
        tkeep  = 8'(keep);
        tlast  = 1'(last);
        tuser  = 1'(user);
        slot   = 1'(slot_in);
        tvalid = 1'b1;
        @(negedge clk);
        tvalid = 1'b0;
      end
    end
    $fclose(fd);
  endtask

  task automatic check_final();
    int    fd;
    string tag;
    int    code;
    int    index;
    int    value;

    fd = $fopen("final.txt", "r");
    if (fd == 0) begin
      $fatal(1, "cannot open final.txt");
    end
    while (!$feof(fd)) begin
      code = $fscanf(fd, "%s %d %d", tag, index, value);
      if (code != 3) begin
        break;
      end
      if (counters[index] != value) begin
        $fatal(1, "counter %0d: got %0d, expected %0d", index, counters[index], value);
      end
    end
    $fclose(fd);
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    void'($urandom(SEED));
    rst_n        = 1'b0;
    tvalid       = 1'b0;
    tdata        = '0;
    tkeep        = '0;
    tlast        = 1'b0;
    tuser        = 1'b0;
    slot         = 1'b0;
    reg_req      = '0;
    scrub_cfg    = '0;
    cycle        = 0;
    idle_cycles  = 0;
    beats_sent   = 0;
    latency_mode = 1'b0;
    expect_fd    = $fopen("expect.txt", "r");
    if (expect_fd == 0) begin
      $fatal(1, "cannot open expect.txt");
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    while (!init_done) @(negedge clk);

    run_stimulus();
    while (busy_parser || busy_buffer || busy_framer || item_valid) @(negedge clk);
    repeat (20) @(negedge clk);
    begin
      string rest;
      if ($fscanf(expect_fd, "%s", rest) == 1) begin
        $fatal(1, "items missing after %0d checked", items_checked);
      end
    end
    check_final();
    if (latency_items == 0) begin
      $fatal(1, "no latency item was checked");
    end
    $display("latency %0d cycles checked on %0d items", LATENCY, latency_items);
    $display("items checked %0d, cycles %0d", items_checked, cycle);
    $display("TEST PASSED");
    $finish;
  end

endmodule
