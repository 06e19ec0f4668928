// =============================================================================
// tb_context_map_props.sv : random stimulus for the map properties
// =============================================================================

module tb_context_map_props;

  import sgb_pkg::*;
  import sgb_context_pkg::*;

  localparam int unsigned INSTRUMENTS = 4;
  localparam int unsigned ROW_ADDR_W = $clog2(INSTRUMENTS);
  localparam int unsigned CYCLES = 100000;
  localparam int unsigned RESET_AT = 51287;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  logic                         read;
  logic                         read_check;
  logic        [ROW_ADDR_W-1:0] read_index;
  map_entry_t                   entry;
  logic                         entry_bad;
  logic                         write;
  logic        [ROW_ADDR_W-1:0] write_index;
  map_entry_t                   write_entry;
  scrub_cfg_t                   scrub_cfg;
  ecc_inject_t                  ecc_inject;
  logic                         inject_done;
  logic                         init_done;
  logic                         scrub_wrap;
  logic                         ce;
  logic                         ue;
  fault_t                       fault;

  sgb_context_map #(
    .INSTRUMENTS(INSTRUMENTS)
  ) u_map (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .read_i       (read),
    .read_check_i (read_check),
    .read_index_i (read_index),
    .read_pkt_id_i('0),
    .entry_o      (entry),
    .entry_bad_o  (entry_bad),
    .write_i      (write),
    .write_index_i(write_index),
    .write_entry_i(write_entry),
    .scrub_cfg_i  (scrub_cfg),
    .ecc_inject_i (ecc_inject),
    .inject_done_o(inject_done),
    .init_done_o  (init_done),
    .scrub_wrap_o (scrub_wrap),
    .ce_o         (ce),
    .ue_o         (ue),
    .fault_o      (fault)
  );

  // ===========================================================================
  // Activity
  // ===========================================================================

  int unsigned watched_reads = 0;
  int unsigned lost_reads = 0;
  int unsigned errors = 0;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      watched_reads <= watched_reads + 32'(u_map.u_map_props.read_watched_q && !entry_bad);
      lost_reads    <= lost_reads + 32'(u_map.u_map_props.read_watched_q
                                        && u_map.u_map_props.read_lost_q && !entry_bad);
      errors <= errors + 32'(ce || ue);
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  task automatic start_up();
    rst_n      = 1'b0;
    read       = 1'b0;
    write      = 1'b0;
    ecc_inject = '0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
  endtask

  initial begin
    read_check  = 1'b0;
    read_index  = '0;
    write_index = '0;
    write_entry = '0;
    scrub_cfg   = '{enable: 1'b1, interval: 16'd3};

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      if ((cycle == 0) || (cycle == RESET_AT)) begin
        start_up();
      end
      @(negedge clk);
      read                = init_done && ($urandom_range(0, 2) == 0);
      write               = init_done && ($urandom_range(0, 3) == 0);
      read_check          = $urandom_range(0, 3) != 0;
      read_index          = ROW_ADDR_W'($urandom);
      write_index         = ROW_ADDR_W'($urandom);
      write_entry         = map_entry_t'($urandom);
      write_entry.damaged = 1'b0;

      // Arm a single or double flip now and then, then disarm after its use
      if (inject_done || ($urandom_range(0, 63) == 0)) begin
        ecc_inject = '0;
      end else if (!ecc_inject.arm && ($urandom_range(0, 15) == 0)) begin
        ecc_inject.arm        = 1'b1;
        ecc_inject.array      = ARR_MAP;
        ecc_inject.bit_a      = 8'($urandom_range(0, MAP_CODE_W - 1));
        ecc_inject.bit_b      = 8'($urandom_range(0, MAP_CODE_W - 1));
        ecc_inject.double_bit = 1'($urandom);
      end
    end

    $display("watched reads %0d, after a loss %0d, ECC events %0d", watched_reads, lost_reads,
             errors);
    if ((watched_reads < 5000) || (lost_reads < 50) || (errors < 500)) begin
      $fatal(1, "too little activity");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
