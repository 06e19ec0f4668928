// =============================================================================
// tb_output_fifo_props.sv : random stimulus for the output FIFO properties
// =============================================================================

module tb_output_fifo_props;

  import sgb_pkg::*;

  localparam int unsigned CYCLES = 200000;
  localparam int unsigned RESET_EVERY = 9973;
  localparam int unsigned COUNT_W = $clog2(OUT_FIFO_RECORDS + 1);
  localparam int unsigned BEAT_CODE_W = DATA_W + secded_check_w(DATA_W);

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  logic        [            RECORD_BEATS-1:0][DATA_W-1:0] record;
  logic                                                   record_valid;
  logic        [                 COUNT_W-1:0]             occupancy;
  logic        [                  DATA_W-1:0]             tdata;
  logic        [                  KEEP_W-1:0]             tkeep;
  logic                                                   tvalid;
  logic                                                   tlast;
  logic                                                   tready;
  ecc_inject_t                                            ecc_inject;
  logic                                                   inject_done;
  logic        [            RECORD_BEATS-1:0]             ecc_ce;
  logic        [            RECORD_BEATS-1:0]             ecc_ue;
  logic        [$clog2(OUT_FIFO_RECORDS)-1:0]             ecc_entry;
  pkt_id_t                                                ecc_pkt_id;

  sgb_output_fifo u_fifo (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .record_i       (record),
    .record_valid_i (record_valid),
    .occupancy_o    (occupancy),
    .m_axis_tdata_o (tdata),
    .m_axis_tkeep_o (tkeep),
    .m_axis_tvalid_o(tvalid),
    .m_axis_tlast_o (tlast),
    .m_axis_tready_i(tready),
    .ecc_inject_i   (ecc_inject),
    .inject_done_o  (inject_done),
    .ecc_ce_o       (ecc_ce),
    .ecc_ue_o       (ecc_ue),
    .ecc_entry_o    (ecc_entry),
    .ecc_pkt_id_o   (ecc_pkt_id)
  );

  // ===========================================================================
  // Activity
  // ===========================================================================

  // Watched records that left and injections taken, so that a run that
  // checked nothing shows up
  int unsigned watched_out = 0;
  int unsigned injections = 0;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      watched_out <= watched_out + 32'(u_fifo.u_props.watched_at_head && u_fifo.u_props.record_out);
      injections <= injections + 32'(inject_done);
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  // Each phase of 400 cycles picks its own record and ready rates, so the FIFO
  // spends time both full and empty
  int unsigned push_percent;
  int unsigned ready_percent;

  initial begin
    rst_n        = 1'b0;
    record       = '0;
    record_valid = 1'b0;
    tready       = 1'b0;
    ecc_inject   = '0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle % 400 == 0) begin
        push_percent  = $urandom_range(5, 95);
        ready_percent = $urandom_range(5, 95);
      end
      @(negedge clk);
      rst_n = (cycle % RESET_EVERY) != RESET_EVERY - 1;
      for (int b = 0; b < RECORD_BEATS; b++) begin
        record[b] = {$urandom, $urandom};
      end
      record_valid = ($urandom_range(0, 99) < push_percent) &&
        (occupancy < COUNT_W'(OUT_FIFO_RECORDS));
      tready = $urandom_range(0, 99) < ready_percent;

      // Single-bit flips now and then, held until taken
      if (!ecc_inject.arm && ($urandom_range(0, 199) == 0)) begin
        ecc_inject.arm   = 1'b1;
        ecc_inject.array = ARR_OUT_FIFO;
        ecc_inject.bit_a = 8'($urandom_range(0, BEAT_CODE_W - 1));
      end else if (inject_done) begin
        ecc_inject.arm = 1'b0;
      end
    end

    $display("watched records out %0d, injections %0d", watched_out, injections);
    if ((watched_out < 1000) || (injections < 10)) begin
      $fatal(1, "too little activity");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
