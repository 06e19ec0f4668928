// =============================================================================
// tb_context_ring_props.sv : random stimulus for the SCB ring properties
// =============================================================================

module tb_context_ring_props;

  import sgb_pkg::*;
  import sgb_context_pkg::*;

  localparam int unsigned INSTRUMENTS = 4;
  localparam int unsigned ROW_ADDR_W = $clog2(INSTRUMENTS);
  localparam int unsigned CYCLES = 100000;
  localparam int unsigned RESET_AT = 48611;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  logic                           init_done;
  map_entry_t                     probe;
  logic                           newest_spec;
  logic                           newest_com;
  logic                           older_com;
  logic                           full;
  logic                           drained;
  logic                           alloc;
  instr_t                         alloc_slot;
  logic                           alloc_clear;
  logic                           alloc_lost;
  logic         [  SCB_IDX_W-1:0] tail_index;
  ctx_wb_t                        wb;
  logic                           wb_valid;
  logic                           read;
  logic         [  SCB_IDX_W-1:0] read_entry;
  context_t                       read_ctx;
  logic                           read_poison;
  logic                           read_ce;
  logic                           read_ue;
  logic         [ECC_COUNT_W-1:0] read_ce_count;
  logic         [ECC_COUNT_W-1:0] read_ue_count;
  ctx_token_t                     token;
  logic                           token_valid;
  logic                           token_ready;
  logic         [TOKEN_SEQ_W-1:0] tokens_done;
  logic                           clear_pending;
  logic         [    EPOCH_W-1:0] epoch;
  gap_declare_t                   gap_declare;
  logic                           state_write;
  logic         [ ROW_ADDR_W-1:0] state_write_index;
  context_t                       state_write_ctx;
  logic                           state_write_poison;
  logic                           state_write_grant;
  logic                           drain_done;
  logic                           host_clear_done;
  logic         [ECC_COUNT_W-1:0] drain_ce_count;
  logic         [ECC_COUNT_W-1:0] drain_ue_count;
  fault_t                         drain_fault;
  logic                           inject_done;
  logic                           busy;

  sgb_context_ring #(
    .INSTRUMENTS(INSTRUMENTS)
  ) u_ring (
    .clk_i               (clk),
    .rst_ni              (rst_n),
    .init_done_i         (init_done),
    .probe_i             (probe),
    .probe_slot_i        ('0),
    .newest_spec_o       (newest_spec),
    .newest_com_o        (newest_com),
    .older_com_o         (older_com),
    .full_o              (full),
    .drained_o           (drained),
    .alloc_i             (alloc),
    .alloc_slot_i        (alloc_slot),
    .alloc_clear_i       (alloc_clear),
    .alloc_lost_i        (alloc_lost),
    .alloc_pkt_id_i      ('0),
    .tail_index_o        (tail_index),
    .wb_i                (wb),
    .wb_valid_i          (wb_valid),
    .read_i              (read),
    .read_entry_i        (read_entry),
    .read_ctx_o          (read_ctx),
    .read_poison_o       (read_poison),
    .read_ce_o           (read_ce),
    .read_ue_o           (read_ue),
    .read_ce_count_o     (read_ce_count),
    .read_ue_count_o     (read_ue_count),
    .token_i             (token),
    .token_valid_i       (token_valid),
    .token_ready_o       (token_ready),
    .tokens_done_o       (tokens_done),
    .clear_pending_o     (clear_pending),
    .epoch_partition_i   ('0),
    .epoch_o             (epoch),
    .gap_declare_o       (gap_declare),
    .state_write_o       (state_write),
    .state_write_index_o (state_write_index),
    .state_write_ctx_o   (state_write_ctx),
    .state_write_poison_o(state_write_poison),
    .state_write_grant_i (state_write_grant),
    .drain_done_o        (drain_done),
    .host_clear_done_o   (host_clear_done),
    .drain_ce_count_o    (drain_ce_count),
    .drain_ue_count_o    (drain_ue_count),
    .drain_fault_o       (drain_fault),
    .ecc_inject_i        ('0),
    .inject_done_o       (inject_done),
    .busy_o              (busy)
  );

  assign probe = '0;

  // ===========================================================================
  // Activity
  // ===========================================================================

  int unsigned watched_drains = 0;
  int unsigned watched_releases = 0;
  int unsigned clears = 0;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      watched_drains   <= watched_drains + 32'(u_ring.u_props.drained);
      watched_releases <= watched_releases + 32'(u_ring.u_props.released);
      clears           <= clears + 32'(host_clear_done);
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  // Speculative entries since the last token or clear commit, as the lookup
  // would know them
  logic        [SCB_IDX_W-1:0] spec_entry    [$];
  instr_t                      spec_slot     [$];
  logic                        clear_open;
  logic        [SCB_IDX_W-1:0] clear_entry;
  int unsigned                 alloc_percent;
  int unsigned                 token_percent;
  int unsigned                 pick;

  task automatic start_up();
    rst_n       = 1'b0;
    init_done   = 1'b0;
    alloc       = 1'b0;
    wb_valid    = 1'b0;
    token_valid = 1'b0;
    read        = 1'b0;
    spec_entry.delete();
    spec_slot.delete();
    clear_open = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (5) @(posedge clk);
    #1 init_done = 1'b1;
  endtask

  initial begin
    alloc_slot        = '0;
    alloc_clear       = 1'b0;
    alloc_lost        = 1'b0;
    wb                = '0;
    token             = '0;
    read_entry        = '0;
    state_write_grant = 1'b0;

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      if ((cycle == 0) || (cycle == RESET_AT)) begin
        start_up();
      end
      if (cycle % 700 == 0) begin
        alloc_percent = $urandom_range(10, 90);
        token_percent = $urandom_range(1, 20);
      end
      @(negedge clk);
      alloc             = 1'b0;
      alloc_clear       = 1'b0;
      alloc_lost        = 1'b0;
      wb_valid          = 1'b0;
      token_valid       = 1'b0;
      read              = $urandom_range(0, 3) == 0;
      read_entry        = SCB_IDX_W'($urandom);
      state_write_grant = $urandom_range(0, 2) != 0;

      // Write-back to a speculative entry of its own instrument. The write-back
      // of an open clear commits everything allocated before it.
      if ((spec_entry.size() > 0) && ($urandom_range(0, 2) == 0)) begin
        pick          = $urandom_range(0, spec_entry.size() - 1);
        wb            = '0;
        wb.ctx_id     = spec_entry[pick];
        wb.instrument = spec_slot[pick];
        wb.modified   = 1'($urandom);
        wb.ctx.word   = '{default: FP_W'($urandom)};
        wb_valid      = 1'b1;
        if (clear_open && (wb.ctx_id == clear_entry)) begin
          clear_open = 1'b0;
          spec_entry.delete();
          spec_slot.delete();
        end
      end

      // Token or allocation, never both
      if (!clear_pending && !clear_open && ($urandom_range(0, 99) < token_percent)) begin
        token_valid  = 1'b1;
        token        = '0;
        token.commit = $urandom_range(0, 3) != 0;
        token.lost   = !token.commit && ($urandom_range(0, 3) == 0);
        token.gapped = 1'($urandom);
        spec_entry.delete();
        spec_slot.delete();
      end else if (!full && !clear_pending && !clear_open && ($urandom_range(
          0, 99
        ) < alloc_percent)) begin
        alloc      = 1'b1;
        alloc_slot = instr_t'($urandom_range(0, INSTRUMENTS - 1));
        alloc_lost = $urandom_range(0, 15) == 0;

        // The lookup reuses a speculative version unless the map word was bad
        foreach (spec_slot[e]) begin
          if ((spec_slot[e] == alloc_slot) && !alloc_lost) begin
            alloc = 1'b0;
          end
        end
        if (alloc && !u_ring.group_open_q && ($urandom_range(0, 15) == 0)) begin
          alloc_clear = 1'b1;
          alloc_lost  = 1'b0;
          clear_open  = 1'b1;
          clear_entry = tail_index;
        end
        if (alloc) begin
          spec_entry.push_back(tail_index);
          spec_slot.push_back(alloc_slot);
        end
      end
    end

    $display("watched drains %0d, releases %0d, host clears %0d", watched_drains, watched_releases,
             clears);
    if ((watched_drains < 500) || (watched_releases < 100) || (clears < 20)) begin
      $fatal(1, "too little activity");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
