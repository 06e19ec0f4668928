// =============================================================================
// sgb_eval_queue.sv : evaluation queue with ordered packet-end tokens
// =============================================================================

module sgb_eval_queue
  import sgb_pkg::*;
  import sgb_tree_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // From the feature unit
  input  eval_item_t eval_i,
  input  logic       eval_valid_i,
  output logic       eval_ready_o,

  // Head evaluation toward issue
  output logic                                               head_valid_o,
  output logic                                               head_after_token_o,
  output eval_tag_t                                          head_etag_o,
  output logic      [                FEATURES-1:0]           head_missing_o,
  output logic      [                FEATURES-1:0][FP_W-1:0] head_feature_o,
  output logic                                               head_ce_o,
  output logic                                               head_ue_o,
  output logic      [$clog2(EVAL_QUEUE_DEPTH)-1:0]           head_entry_o,
  input  logic                                               head_pop_i,

  // Token at the front of the order
  output logic   token_valid_o,
  output token_t token_o,
  output logic   token_slot_o,
  input  logic   token_pop_i,

  // Accounting
  output logic    drop_o,
  output instr_t  drop_instrument_o,
  output pkt_id_t drop_pkt_id_o,
  output logic    busy_o,

  input  ecc_inject_t ecc_inject_i,
  output logic        inject_done_o
);

  `include "sgb_assert.svh"

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned WORD_W = $bits(eval_word_t);
  localparam int unsigned CODE_W = WORD_W + secded_check_w(WORD_W);
  localparam int unsigned ENTRIES = EVAL_QUEUE_DEPTH;
  localparam int unsigned PTR_W = $clog2(ENTRIES);
  localparam int unsigned COUNT_W = $clog2(ENTRIES + 1);
  localparam int unsigned TOKENS = 4;
  localparam int unsigned TOKEN_CNT_W = $clog2(TOKENS + 1);

  // ===========================================================================
  // Accept or drop
  // ===========================================================================

  logic [COUNT_W-1:0] ram_count_q;
  logic               read_pending_q;
  logic               head_full_q;
  logic [COUNT_W-1:0] queued;
  logic               token_in_ready;
  logic               is_eval;
  logic               accept;
  logic               bypass;
  logic               inject_armed;
  logic               ram_write;
  logic               ram_read;

  assign queued = ram_count_q + COUNT_W'(read_pending_q) + COUNT_W'(head_full_q);
  assign is_eval = eval_valid_i && !eval_i.is_token;

  // A pop this cycle frees an entry, so the count is taken after it
  assign accept = is_eval && ((queued < COUNT_W'(ENTRIES)) || head_pop_i);

  assign eval_ready_o = !eval_i.is_token || token_in_ready;

  // Straight into the head when nothing older waits. While an injection is
  // armed for this array every request is stored, so that one takes the flip.
  assign inject_armed = ecc_inject_i.arm && (ecc_inject_i.array == ARR_EVAL_QUEUE);
  assign bypass = accept && !inject_armed && (ram_count_q == '0) && !read_pending_q
                  && (!head_full_q || head_pop_i);
  assign ram_write = accept && !bypass;

  // Read only when the head is sure to be free once the word arrives
  assign ram_read = (ram_count_q != '0) && !read_pending_q && (!head_full_q || head_pop_i);

  assign drop_o = is_eval && !accept;
  assign drop_instrument_o = eval_i.etag.instrument;
  assign drop_pkt_id_o = eval_i.etag.tag.pkt_id;

  // ===========================================================================
  // Storage
  // ===========================================================================

  eval_word_t              in_word;
  logic       [CODE_W-1:0] in_code;
  logic       [CODE_W-1:0] stored_code;
  logic       [CODE_W-1:0] read_code;
  eval_word_t              read_word;
  logic                    read_ce;
  logic                    read_ue;
  logic       [ PTR_W-1:0] write_ptr_q;
  logic       [ PTR_W-1:0] read_ptr_q;

  assign in_word = '{etag: eval_i.etag, missing: eval_i.missing, feature: eval_i.feature};

  sgb_secded_enc #(
    .DATA_W(WORD_W)
  ) u_enc (
    .data_i(in_word),
    .code_o(in_code)
  );

  sgb_ecc_inject #(
    .CODE_W(CODE_W),
    .ARRAY (ARR_EVAL_QUEUE)
  ) u_inject (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .inject_i(ecc_inject_i),
    .write_i (ram_write),
    .code_i  (in_code),
    .code_o  (stored_code),
    .done_o  (inject_done_o)
  );

  sgb_ram_1r1w #(
    .WIDTH(CODE_W),
    .DEPTH(ENTRIES)
  ) u_ram (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .we_i   (ram_write),
    .waddr_i(write_ptr_q),
    .wdata_i(stored_code),
    .re_i   (ram_read),
    .raddr_i(read_ptr_q),
    .rdata_o(read_code)
  );

  sgb_secded_dec #(
    .DATA_W(WORD_W)
  ) u_dec (
    .code_i(read_code),
    .data_o(read_word),
    .ce_o  (read_ce),
    .ue_o  (read_ue)
  );

  // ===========================================================================
  // Pointers and head
  // ===========================================================================

  eval_word_t             head_q;
  logic                   head_ce_q;
  logic                   head_ue_q;
  logic       [PTR_W-1:0] head_entry_q;
  logic       [PTR_W-1:0] read_entry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q    <= '0;
      read_ptr_q     <= '0;
      ram_count_q    <= '0;
      read_pending_q <= 1'b0;
      head_full_q    <= 1'b0;
      head_ce_q      <= 1'b0;
      head_ue_q      <= 1'b0;
      read_entry_q   <= '0;
      head_entry_q   <= '0;
    end else begin
      if (ram_write) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (ram_read) begin
        read_ptr_q   <= read_ptr_q + 1'b1;
        read_entry_q <= read_ptr_q;
      end
      ram_count_q    <= ram_count_q + COUNT_W'(ram_write) - COUNT_W'(ram_read);
      read_pending_q <= ram_read;

      if (read_pending_q) begin
        head_full_q  <= 1'b1;
        head_ce_q    <= read_ce;
        head_ue_q    <= read_ue;
        head_entry_q <= read_entry_q;
      end else if (bypass) begin
        head_full_q <= 1'b1;
        head_ce_q   <= 1'b0;
        head_ue_q   <= 1'b0;
      end else if (head_pop_i) begin
        head_full_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_pending_q) begin
      head_q <= read_word;
    end else if (bypass) begin
      head_q <= in_word;
    end
  end

  // ===========================================================================
  // Token order
  // ===========================================================================

  // A token stores how many evaluations were accepted before it, so it is at
  // the front once that many have left the head.
  logic              [EVAL_ORDER_W-1:0] accept_seq_q;
  logic              [EVAL_ORDER_W-1:0] pop_seq_q;
  eval_token_entry_t                    token_head;
  logic                                 token_head_valid;
  logic              [ TOKEN_CNT_W-1:0] token_count;
  logic                                 token_front;

  sgb_fifo #(
    .WIDTH($bits(eval_token_entry_t)),
    .DEPTH(TOKENS)
  ) u_tokens (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_i       ({accept_seq_q, eval_i.etag.tag.model_slot, eval_i.token}),
    .in_valid_i (eval_valid_i && eval_i.is_token),
    .in_ready_o (token_in_ready),
    .out_o      (token_head),
    .out_valid_o(token_head_valid),
    .out_ready_i(token_pop_i),
    .count_o    (token_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accept_seq_q <= '0;
      pop_seq_q    <= '0;
    end else begin
      if (accept) begin
        accept_seq_q <= accept_seq_q + 1'b1;
      end
      if (head_pop_i) begin
        pop_seq_q <= pop_seq_q + 1'b1;
      end
    end
  end

  assign token_front = token_head_valid && (token_head.seq == pop_seq_q);
  assign token_valid_o = token_front;
  assign token_o = token_head.token;
  assign token_slot_o = token_head.model_slot;

  // ===========================================================================
  // Head outputs
  // ===========================================================================

  assign head_valid_o = head_full_q && !token_front;
  assign head_after_token_o = head_full_q && token_front && (token_count == TOKEN_CNT_W'(1));
  assign head_etag_o = head_q.etag;
  assign head_missing_o = head_q.missing;
  assign head_feature_o = head_q.feature;
  assign head_ce_o = head_ce_q;
  assign head_ue_o = head_ue_q;
  assign head_entry_o = head_entry_q;

  assign busy_o = head_full_q || read_pending_q || (ram_count_q != '0) || token_head_valid;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SGB_ASSERT(queue_bound, queued <= COUNT_W'(ENTRIES))
  `SGB_ASSERT(pop_only_head, head_pop_i |-> head_full_q)
  `SGB_ASSERT(pop_in_order, head_pop_i |-> !token_front || token_pop_i)
  `SGB_ASSERT(token_pop_at_front, token_pop_i |-> token_front)
  `SGB_ASSERT(read_lands_in_free_head, read_pending_q |-> !head_full_q)
  `SGB_ASSERT(input_held, eval_valid_i && !eval_ready_o |=> eval_valid_i && $stable(eval_i))
  `SGB_ASSERT_KNOWN(eval_valid_known, eval_valid_i)
  `SGB_ASSERT_KNOWN(pop_known, head_pop_i)

endmodule
