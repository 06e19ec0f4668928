// =============================================================================
// sgb_pkg.sv : shared parameters, types and record layouts
// =============================================================================

package sgb_pkg;

  // ===========================================================================
  // Fixed sizes
  // ===========================================================================

  localparam int unsigned DATA_W = 64;
  localparam int unsigned KEEP_W = DATA_W / 8;

  localparam int unsigned PKT_ID_W = 32;
  localparam int unsigned MSG_IDX_W = 8;
  localparam int unsigned SEQ_W = 64;
  localparam int unsigned EPOCH_W = 32;

  localparam int unsigned PARTITIONS = 16;
  localparam int unsigned PART_W = 4;
  localparam int unsigned TYPES = 16;
  localparam int unsigned TYPE_W = 4;
  localparam int unsigned FIELDS = 16;
  localparam int unsigned FIELD_W = 4;
  localparam int unsigned STATE_WORDS = 16;
  localparam int unsigned FEATURES = 64;
  localparam int unsigned FEATURE_W = 6;

  localparam int unsigned SYMBOLS = 16384;
  localparam int unsigned SYMBOL_IDX_W = 14;
  localparam int unsigned SYMBOL_W = 32;
  localparam int unsigned INSTR_W = 10;

  localparam int unsigned TREES = 128;
  localparam int unsigned TREE_W = 7;
  localparam int unsigned DEPTH = 6;
  localparam int unsigned LEVEL_W = $clog2(DEPTH);
  localparam int unsigned NODES_PER_TREE = 63;
  localparam int unsigned LEAVES_PER_TREE = 64;
  localparam int unsigned LEAF_IDX_W = 6;

  // Bank requests carry a lane of the widest build (LANES = 16)
  localparam int unsigned MAX_LANES = 16;
  localparam int unsigned LANE_IDX_W = $clog2(MAX_LANES);

  localparam int unsigned SCB_ENTRIES = 128;
  localparam int unsigned SCB_IDX_W = 7;
  localparam int unsigned INGRESS_BEATS = 256;
  localparam int unsigned EVAL_QUEUE_DEPTH = 4;
  localparam int unsigned LEAF_TOKEN_DEPTH = 16;
  localparam int unsigned OUT_FIFO_RECORDS = 32;
  localparam int unsigned FAULT_QUEUE_DEPTH = 64;

  localparam int unsigned MSG_MIN_BYTES = 16;
  localparam int unsigned MSG_MAX_BYTES = 64;
  localparam int unsigned PKT_HDR_BYTES = 16;
  localparam int unsigned MSG_HDR_BYTES = 4;
  localparam int unsigned MSG_BEAT_W = 3;
  localparam int unsigned IP_TOTAL_MAX = 1500;
  localparam int unsigned PAY_LEN_W = 11;

  localparam int unsigned FP_W = 32;
  localparam int unsigned BF_W = 16;
  localparam int unsigned FLAGS_W = 5;

  // Node and bank word layouts
  localparam int unsigned NODE_W = 1 + FEATURE_W + FP_W;
  localparam int unsigned NODE_PAIR_W = 2 * NODE_W;
  localparam int unsigned LEAF_PAIR_W = 2 * FP_W;

  // Issue slots and bank words, sized for the reduced build (4 lanes, 32 slots)
  localparam int unsigned ISSUE_SLOT_W = 5;
  localparam int unsigned BANK_ADDR_W = 10;

  // Decision record
  localparam int unsigned RECORD_BEATS = 2;

  // Canonical values
  localparam logic [FP_W-1:0] FP_QNAN = 32'h7FC0_0000;
  localparam logic [FP_W-1:0] FP_POS_INF = 32'h7F80_0000;
  localparam logic [FP_W-1:0] FP_NEG_INF = 32'hFF80_0000;

  // Register bus
  localparam int unsigned REG_ADDR_W = 16;
  localparam int unsigned REG_DATA_W = 32;

  // SECDED check bits for a data width: Hamming bits plus one overall parity
  function automatic int unsigned secded_check_w(int unsigned data_w);
    int unsigned r;
    r = 1;
    while ((1 << r) < data_w + r + 1) begin
      r++;
    end
    return r + 1;
  endfunction

  typedef logic [FP_W-1:0] fp32_t;
  typedef logic [BF_W-1:0] bf16_t;
  typedef logic [FLAGS_W-1:0] fp_flags_t;  // {invalid, infinite, overflow, underflow, inexact}
  typedef logic [PKT_ID_W-1:0] pkt_id_t;
  typedef logic [INSTR_W-1:0] instr_t;

  // ===========================================================================
  // Register windows
  // ===========================================================================

  typedef enum logic [2:0] {
    REG_CLIENT_PARSER    = 3'd0,
    REG_CLIENT_FRAMER    = 3'd1,
    REG_CLIENT_EXTRACTOR = 3'd2,
    REG_CLIENT_CONTEXT   = 3'd3,
    REG_CLIENT_FEATURE   = 3'd4,
    REG_CLIENT_MODEL     = 3'd5,
    REG_CLIENT_DECISION  = 3'd6,
    REG_CLIENT_ERROR     = 3'd7
  } reg_client_e;

  localparam int unsigned REG_CLIENTS = 8;

  localparam logic [REG_ADDR_W-1:0] REG_BASE_GLOBAL = 16'h0000;
  localparam logic [REG_ADDR_W-1:0] REG_BASE_COUNTERS = 16'h0100;
  localparam logic [REG_ADDR_W-1:0] REG_BASE_FILTER = 16'h0200;
  localparam logic [REG_ADDR_W-1:0] REG_BASE_SEQUENCE = 16'h0300;
  localparam logic [REG_ADDR_W-1:0] REG_BASE_TYPE = 16'h0400;
  localparam logic [REG_ADDR_W-1:0] REG_BASE_FIELD = 16'h0800;
  localparam logic [REG_ADDR_W-1:0] REG_BASE_CONTEXT = 16'h0C00;
  localparam logic [REG_ADDR_W-1:0] REG_BASE_UPDATE = 16'h1000;
  localparam logic [REG_ADDR_W-1:0] REG_BASE_FEATURE = 16'h1800;
  localparam logic [REG_ADDR_W-1:0] REG_BASE_MODEL = 16'h2000;
  localparam logic [REG_ADDR_W-1:0] REG_BASE_DECISION = 16'h2100;
  localparam logic [REG_ADDR_W-1:0] REG_BASE_ERROR = 16'h2200;

  // One request at a time per client. valid stays high until the client
  // answers with a one-cycle ready. A client sees only requests inside its
  // own windows, with the full byte address.
  typedef struct packed {
    logic                  valid;
    logic                  write;
    logic [REG_ADDR_W-1:0] addr;
    logic [REG_DATA_W-1:0] wdata;
  } reg_req_t;

  typedef struct packed {
    logic                  ready;
    logic                  error;  // SLVERR
    logic [REG_DATA_W-1:0] rdata;
  } reg_rsp_t;

  // ===========================================================================
  // Control, commands and status
  // ===========================================================================

  typedef enum logic [1:0] {
    HOST_OP_NONE  = 2'd0,
    HOST_OP_CLEAR = 2'd1,
    HOST_OP_READ  = 2'd2
  } host_op_e;

  // Host state operation, handed to the framer and inserted between packets
  typedef struct packed {
    host_op_e            op;
    logic [SYMBOL_W-1:0] symbol;
  } host_state_op_t;

  // ===========================================================================
  // Counters
  // ===========================================================================

  typedef enum logic [5:0] {
    CNT_FRAMES                 = 6'd0,
    CNT_PACKETS                = 6'd1,
    CNT_DROP_NOT_READY         = 6'd2,
    CNT_DROP_RUNT              = 6'd3,
    CNT_DROP_ETHERTYPE         = 6'd4,
    CNT_DROP_IP_HEADER         = 6'd5,
    CNT_DROP_IP_CHECKSUM       = 6'd6,
    CNT_DROP_FRAGMENT          = 6'd7,
    CNT_DROP_PROTOCOL          = 6'd8,
    CNT_DROP_LENGTH            = 6'd9,
    CNT_DROP_FILTER            = 6'd10,
    CNT_PKT_COMMITTED          = 6'd11,
    CNT_PKT_ABORTED            = 6'd12,
    CNT_PKT_TUSER_ERROR        = 6'd13,
    CNT_PKT_FORMAT_ERROR       = 6'd14,
    CNT_PKT_OVERRUN            = 6'd15,
    CNT_PKT_DUPLICATE          = 6'd16,
    CNT_PKT_PARTIAL_DUPLICATE  = 6'd17,
    CNT_MSG_DUPLICATE          = 6'd18,
    CNT_GAPS                   = 6'd19,
    CNT_MESSAGES               = 6'd20,
    CNT_MSG_UNKNOWN_TYPE       = 6'd21,
    CNT_MSG_UNKNOWN_SYMBOL     = 6'd22,
    CNT_MSG_PARTITION_MISMATCH = 6'd23,
    CNT_MSG_FORMAT             = 6'd24,
    CNT_EVALUATIONS            = 6'd25,
    CNT_EVAL_DROPPED           = 6'd26,
    CNT_EVAL_SUPPRESSED        = 6'd27,
    CNT_SIGNALS                = 6'd28,
    CNT_CONFIRMS               = 6'd29,
    CNT_RETRACTS               = 6'd30,
    CNT_RECORDS_DROPPED        = 6'd31,
    CNT_NAN_SCORES             = 6'd32,
    CNT_STATE_READS            = 6'd33,
    CNT_STATE_WRITES           = 6'd34,
    CNT_PKT_BUFFER_ECC         = 6'd35,
    CNT_HOST_OPS               = 6'd36,
    CNT_EVAL_SUPPRESSED_MODEL  = 6'd37,
    CNT_EVAL_SUPPRESSED_ECC    = 6'd38,
    CNT_SCRUB_BUBBLES          = 6'd39
  } counter_e;

  // Counter ids run without a gap up to the last member of counter_e
  localparam int unsigned COUNTERS = int'(CNT_SCRUB_BUBBLES) + 1;

  typedef logic [COUNTERS-1:0] count_inc_t;

  // ===========================================================================
  // Arrays, faults and ECC
  // ===========================================================================

  typedef enum logic [4:0] {
    ARR_FILTER      = 5'd0,
    ARR_INGRESS_BUF = 5'd1,
    ARR_TYPE        = 5'd2,
    ARR_FIELD       = 5'd3,
    ARR_SYMBOL      = 5'd4,
    ARR_STATE       = 5'd5,
    ARR_SCB         = 5'd6,
    ARR_UPDATE      = 5'd7,
    ARR_FEATURE     = 5'd8,
    ARR_EVAL_QUEUE  = 5'd9,
    ARR_NODE        = 5'd10,
    ARR_LEAF        = 5'd11,
    ARR_THRESHOLD   = 5'd12,
    ARR_OUT_FIFO    = 5'd13,
    ARR_FAULT_QUEUE = 5'd14,
    ARR_MAP         = 5'd15
  } array_e;

  localparam int unsigned ARRAYS = 16;

  // ECC events of one unit in one cycle, by array. Every lane, bank and
  // port of the unit adds to the same count.
  localparam int unsigned ECC_COUNT_W = 7;

  typedef struct packed {
    logic [ECC_COUNT_W-1:0] corrected;
    logic [ECC_COUNT_W-1:0] uncorrected;
  } ecc_count_t;

  typedef ecc_count_t [ARRAYS-1:0] ecc_counts_t;

  // Event count of up to COUNT_ONES_N flags as a balanced adder tree. Callers
  // pass fewer flags zero-extended, and the unused adders fold away.
  localparam int unsigned COUNT_ONES_N = 128;

  function automatic logic [ECC_COUNT_W-1:0] count_ones(logic [COUNT_ONES_N-1:0] flags);
    logic [COUNT_ONES_N-1:0][ECC_COUNT_W-1:0] partial;
    for (int unsigned i = 0; i < COUNT_ONES_N; i++) begin
      partial[i] = ECC_COUNT_W'(flags[i]);
    end
    for (int unsigned width = COUNT_ONES_N; width > 1; width = width >> 1) begin
      for (int unsigned i = 0; i < (width >> 1); i++) begin
        partial[i] = partial[2*i] + partial[2*i+1];
      end
    end
    return partial[0];
  endfunction

  // Lowest set flag of up to COUNT_ONES_N, as a balanced priority tree
  localparam int unsigned FIRST_ONE_W = $clog2(COUNT_ONES_N);

  typedef struct packed {
    logic                   found;
    logic [FIRST_ONE_W-1:0] index;
  } first_one_t;

  function automatic first_one_t first_one(logic [COUNT_ONES_N-1:0] flags);
    first_one_t [COUNT_ONES_N-1:0] node;
    for (int unsigned i = 0; i < COUNT_ONES_N; i++) begin
      node[i].found = flags[i];
      node[i].index = FIRST_ONE_W'(i);
    end
    for (int unsigned width = COUNT_ONES_N; width > 1; width = width >> 1) begin
      for (int unsigned i = 0; i < (width >> 1); i++) begin
        node[i] = node[2*i].found ? node[2*i] : node[2*i+1];
      end
    end
    return node[0];
  endfunction

  typedef enum logic [7:0] {
    FAULT_GAP             = 8'h01,
    FAULT_FORMAT          = 8'h02,
    FAULT_OVERRUN         = 8'h03,
    FAULT_EVAL_QUEUE_FULL = 8'h04,
    FAULT_OUTPUT_FULL     = 8'h05,
    FAULT_ECC_CORRECTED   = 8'h06,
    FAULT_ECC_UNCORRECTED = 8'h07,
    FAULT_SLOT_RETIRED    = 8'h08,
    FAULT_VERIFY_FAILED   = 8'h09,
    FAULT_TABLE_CORRUPT   = 8'h0A
  } fault_code_e;

  // Fault entry, ECC_INJECT and SCRUB_INTERVAL fields keep their register
  // widths, which are wider than array_e and every array index need.
  localparam int unsigned FAULT_ARRAY_W = 8;
  localparam int unsigned FAULT_INDEX_W = 16;
  localparam int unsigned INJECT_BIT_W = 8;
  localparam int unsigned SCRUB_INTERVAL_W = 16;

  typedef struct packed {
    logic                     valid;
    fault_code_e              code;
    logic [FAULT_ARRAY_W-1:0] array;   // array_e, or 0
    logic [FAULT_INDEX_W-1:0] index;   // address, instrument or partition
    pkt_id_t                  pkt_id;  // or 0
  } fault_t;

  // Sources of the fault queue, one port each at the error manager
  typedef enum logic [3:0] {
    FSRC_PARSER    = 4'd0,
    FSRC_BUFFER    = 4'd1,
    FSRC_FRAMER    = 4'd2,
    FSRC_EXTRACTOR = 4'd3,
    FSRC_CONTEXT   = 4'd4,
    FSRC_FEATURE   = 4'd5,
    FSRC_TREE      = 4'd6,
    FSRC_LEAF      = 4'd7,
    FSRC_DECISION  = 4'd8,
    FSRC_MODEL     = 4'd9
  } fault_source_e;

  localparam int unsigned FAULT_SOURCES = 10;

  // Error injection: flips BIT_A (and BIT_B when double) of the stored
  // codeword on the next write into array ARRAY, then disarms.
  typedef struct packed {
    logic                    arm;
    array_e                  array;
    logic [INJECT_BIT_W-1:0] bit_a;
    logic [INJECT_BIT_W-1:0] bit_b;
    logic                    double_bit;
  } ecc_inject_t;

  typedef struct packed {
    logic                        enable;
    logic [SCRUB_INTERVAL_W-1:0] interval;  // cycles between scrub reads of one array
  } scrub_cfg_t;

  // ===========================================================================
  // Ingress: parser -> buffer -> framer
  // ===========================================================================

  typedef struct packed {
    logic tuser_error;   // tuser on the last beat
    logic length_error;  // frame shorter than the IPv4 total length
    logic overrun;       // ingress buffer overflow
    logic ecc_error;     // uncorrectable ingress buffer word
  } pkt_status_t;

  // One payload beat. The sop beat carries payload from its lowest kept lane
  // on (lane 2, or lane 6 behind a VLAN tag), every later beat from lane 0.
  // keep marks payload bytes. An eop beat may carry no byte.
  typedef struct packed {
    logic [DATA_W-1:0]    data;
    logic [KEEP_W-1:0]    keep;
    logic                 sop;
    logic                 eop;
    pkt_id_t              pkt_id;      // on every beat of the packet
    logic                 model_slot;  // on every beat of the packet
    logic [PAY_LEN_W-1:0] length;      // UDP payload bytes, on every beat of the packet
    pkt_status_t          status;      // valid on eop
  } pay_beat_t;

  // ===========================================================================
  // Framer -> extractor
  // ===========================================================================

  typedef enum logic [1:0] {
    ITEM_MSG   = 2'd0,  // message-aligned beat
    ITEM_TOKEN = 2'd1,  // packet-end token
    ITEM_HOST  = 2'd2   // host state operation
  } item_kind_e;

  typedef struct packed {
    pkt_id_t              pkt_id;
    logic [MSG_IDX_W-1:0] msg_idx;
    logic [PART_W-1:0]    partition;
    logic                 gapped;      // packet advances the partition epoch
    logic                 model_slot;
  } msg_tag_t;

  // ITEM_MSG: beat b of the message holds message bytes 8b..8b+7 in lanes 0..7.
  // ITEM_TOKEN: commit says whether the packet commits.
  // ITEM_HOST: host_op and the symbol in data[31:0].
  typedef struct packed {
    item_kind_e            kind;
    msg_tag_t              tag;
    logic [DATA_W-1:0]     data;
    logic [KEEP_W-1:0]     keep;
    logic [MSG_BEAT_W-1:0] beat;
    logic                  first;
    logic                  last;
    logic                  commit;
    host_op_e              host_op;
  } frm_item_t;

  // ===========================================================================
  // Extractor -> context manager and feature unit
  // ===========================================================================

  // KIND of a FIELD word
  typedef enum logic [1:0] {
    FIELD_UNSIGNED = 2'd0,
    FIELD_SIGNED   = 2'd1,
    FIELD_RAW      = 2'd2,
    FIELD_SYMBOL   = 2'd3
  } field_kind_e;

  // token_seq counts the packet-end tokens the extractor passed before this
  // request (modulo 2^TOKEN_SEQ_W). The context manager holds the request until
  // it has processed as many, because a packet without lookups is otherwise
  // invisible to it while its token can still change a partition epoch.
  localparam int unsigned TOKEN_SEQ_W = 8;

  typedef struct packed {
    logic                   host;       // host state operation instead of a message
    host_op_e               host_op;
    logic [SYMBOL_W-1:0]    symbol;
    logic [TOKEN_SEQ_W-1:0] token_seq;
    pkt_id_t                pkt_id;
    logic [PART_W-1:0]      partition;
    logic                   gapped;
    logic [TYPE_W-1:0]      msg_type;
    logic                   snapshot;
  } sym_req_t;

  typedef enum logic [1:0] {
    FLD_MSG   = 2'd0,
    FLD_TOKEN = 2'd1,
    FLD_HOST  = 2'd2
  } fld_kind_e;

  // FLD_TOKEN: commit, or lost for a packet that aborts on a corrupt table
  // after its sequence advanced. FLD_MSG: suppress when a TYPE or FIELD word
  // is corrupt, which prevents the evaluation. msg_type is only checked
  // against the context response.
  typedef struct packed {
    fld_kind_e                   kind;
    msg_tag_t                    tag;
    logic [TYPE_W-1:0]           msg_type;
    logic                        evaluate;
    logic                        snapshot;
    host_op_e                    host_op;
    logic                        commit;
    logic                        lost;
    logic                        suppress;
    logic [FIELDS-1:0]           present;
    logic [FIELDS-1:0][FP_W-1:0] value;
  } fld_item_t;

  // ===========================================================================
  // Context manager <-> feature unit
  // ===========================================================================

  typedef struct packed {
    logic [STATE_WORDS-1:0]           valid;
    logic [STATE_WORDS-1:0][FP_W-1:0] word;
    logic [EPOCH_W-1:0]               epoch;
  } context_t;

  // One response per sym_req, in order. skip: the message must not update or
  // evaluate (unknown or uncorrectable symbol entry, partition mismatch).
  // same_as_prev: the previous non-skipped response of the packet named the
  // same instrument, so the feature unit uses its own updated copy, not ctx.
  typedef struct packed {
    logic                    skip;
    logic                    suppress_eval;  // uncorrectable state row, SCB entry or map word
    logic                    stale;
    logic                    same_as_prev;
    logic [SCB_IDX_W-1:0]    ctx_id;
    instr_t                  instrument;
    logic [SYMBOL_IDX_W-1:0] symbol;
    logic [TYPE_W-1:0]       msg_type;
    logic [EPOCH_W-1:0]      epoch_eff;      // epoch a snapshot or clear stores
    context_t                ctx;
  } ctx_rsp_t;

  // Write-back of a complete updated version, one per non-skipped message or
  // host clear, in message order.
  typedef struct packed {
    logic [SCB_IDX_W-1:0] ctx_id;
    instr_t               instrument;
    logic                 modified;
    context_t             ctx;
  } ctx_wb_t;

  // Commit or abort, after the packet's last write-back
  typedef struct packed {
    pkt_id_t           pkt_id;
    logic [PART_W-1:0] partition;
    logic              gapped;
    logic              commit;
    logic              lost;       // aborted on a corrupt table, sequence advanced
  } ctx_token_t;

  // Gap declared after the framer's commit, by the context manager
  typedef struct packed {
    logic              valid;
    logic [PART_W-1:0] partition;
    pkt_id_t           pkt_id;
  } gap_declare_t;

  // ===========================================================================
  // Feature unit -> tree array -> reduction -> decision
  // ===========================================================================

  // Message tag fields that the records and faults behind the feature unit read
  typedef struct packed {
    pkt_id_t              pkt_id;
    logic [MSG_IDX_W-1:0] msg_idx;
    logic                 model_slot;
  } eval_msg_t;

  typedef struct packed {
    eval_msg_t               tag;
    instr_t                  instrument;
    logic [SYMBOL_IDX_W-1:0] symbol;
  } eval_tag_t;

  // Packet end behind the packet's evaluations, closing its records
  typedef struct packed {
    pkt_id_t pkt_id;
    logic    commit;
  } token_t;

  typedef struct packed {
    logic                          is_token;
    token_t                        token;
    eval_tag_t                     etag;
    logic [FEATURES-1:0]           missing;
    logic [FEATURES-1:0][FP_W-1:0] feature;
  } eval_item_t;

  // Threshold prefetch, sent when an evaluation is issued to the lanes
  typedef struct packed {
    logic    valid;
    instr_t  instrument;
    pkt_id_t pkt_id;
  } thr_prefetch_t;

  // Threshold array read in the decision unit
  typedef enum logic [1:0] {
    THR_READ_NONE     = 2'd0,
    THR_READ_PREFETCH = 2'd1,
    THR_READ_HOST     = 2'd2,
    THR_READ_SCRUB    = 2'd3
  } thr_read_e;

  // One issue slot toward the leaf banks, beside the leaf index of every lane
  typedef struct packed {
    logic                    valid;
    logic                    last_slot;   // last issue slot of the evaluation
    logic [ISSUE_SLOT_W-1:0] slot_idx;    // issue slot, tree = slot_idx*LANES + lane
    logic                    model_slot;
    logic                    node_ue;     // uncorrectable node word on this path
    eval_tag_t               etag;
  } leaf_slot_t;

  typedef struct packed {
    logic      valid;
    logic      is_token;
    token_t    token;
    eval_tag_t etag;
    fp32_t     score;
    fp_flags_t flags;
    logic      ue;        // uncorrectable node or leaf word
  } score_t;

  // ===========================================================================
  // Model banks: model store <-> tree array and leaf banks
  // ===========================================================================

  // One node of a node pair word, the left sibling in the low half
  typedef struct packed {
    logic                 default_right;
    logic [FEATURE_W-1:0] feature;
    fp32_t                threshold;
  } node_t;

  typedef struct packed {
    logic                   valid;
    logic                   write;
    logic                   slot;
    logic [LANE_IDX_W-1:0]  lane;
    logic [LEVEL_W-1:0]     level;  // 0..5 node levels
    logic [BANK_ADDR_W-1:0] addr;   // pair word in the bank
    logic [NODE_PAIR_W-1:0] wdata;
  } node_bank_req_t;

  typedef struct packed {
    logic                   valid;  // one cycle, answers the oldest request
    logic                   ue;
    logic [NODE_PAIR_W-1:0] rdata;
  } node_bank_rsp_t;

  typedef struct packed {
    logic                   valid;
    logic                   write;
    logic                   slot;
    logic [LANE_IDX_W-1:0]  lane;
    logic [BANK_ADDR_W-1:0] addr;   // pair word in the bank
    logic [LEAF_PAIR_W-1:0] wdata;
  } leaf_bank_req_t;

  typedef struct packed {
    logic                   valid;
    logic                   ue;
    logic [LEAF_PAIR_W-1:0] rdata;
  } leaf_bank_rsp_t;

  // Model commands that would reach the banks if written now
  typedef struct packed {
    logic write;
    logic read;
    logic verify;
  } model_open_t;

  // Bank access engine of the model store
  typedef enum logic [2:0] {
    MODEL_IDLE   = 3'd0,
    MODEL_READ   = 3'd1,
    MODEL_WAIT   = 3'd2,
    MODEL_SECOND = 3'd3,
    MODEL_WRITE  = 3'd4
  } model_engine_e;

  // ===========================================================================
  // Output records
  // ===========================================================================

  typedef enum logic [7:0] {
    REC_SIGNAL  = 8'h01,
    REC_CONFIRM = 8'h02,
    REC_RETRACT = 8'h03
  } record_kind_e;

  typedef struct packed {
    pkt_id_t              pkt_id;      // 63:32
    logic [7:0]           reserved;    // 31:24
    logic [MSG_IDX_W-1:0] msg_idx;     // 23:16
    fp_flags_t            flags;       // 15:11
    logic                 model_slot;  // 10
    logic                 side;        // 9
    logic                 dropped;     // 8
    record_kind_e         kind;        // 7:0
  } record_beat0_t;

  typedef struct packed {
    logic [5:0]              reserved_hi;   // 63:58
    instr_t                  instrument;    // 57:48
    logic [1:0]              reserved_mid;  // 47:46
    logic [SYMBOL_IDX_W-1:0] symbol;        // 45:32
    fp32_t                   score;         // 31:0
  } signal_beat1_t;

endpackage
