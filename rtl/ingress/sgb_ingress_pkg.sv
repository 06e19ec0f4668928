// =============================================================================
// sgb_ingress_pkg.sv : parser, ingress buffer and framer types
// =============================================================================

package sgb_ingress_pkg;

  import sgb_pkg::*;

  // ===========================================================================
  // Parser drop reasons
  // ===========================================================================

  typedef enum logic [3:0] {
    PARSE_REASON_NONE,
    PARSE_REASON_NOT_READY,
    PARSE_REASON_RUNT,
    PARSE_REASON_ETHERTYPE,
    PARSE_REASON_IP_HEADER,
    PARSE_REASON_IP_CHECKSUM,
    PARSE_REASON_FRAGMENT,
    PARSE_REASON_PROTOCOL,
    PARSE_REASON_LENGTH,
    PARSE_REASON_FILTER
  } parse_reason_e;

  // ===========================================================================
  // Ingress buffer entry
  // ===========================================================================

  localparam int unsigned BOUNDARY_COPIES = 4;

  // sop, eop, the model slot and the end status are stored five times, so a
  // double-bit error that the code cannot correct still leaves the packet
  // boundary, the slot count of the model store and the abort causes right by
  // majority. The word holds no packet ID: the buffer numbers the packets again
  // from the starts it keeps. The decoder passes an uncorrectable word through
  // unchanged, and the packet goes on with it as read. The beat bytes sit at
  // the bottom of the word.
  typedef struct packed {
    logic [BOUNDARY_COPIES-1:0] overrun_copy;
    logic [BOUNDARY_COPIES-1:0] length_error_copy;
    logic [BOUNDARY_COPIES-1:0] tuser_error_copy;
    logic [BOUNDARY_COPIES-1:0] slot_copy;
    logic [BOUNDARY_COPIES-1:0] eop_copy;
    logic [BOUNDARY_COPIES-1:0] sop_copy;
    logic [KEEP_W-1:0]          keep;
    logic                       sop;
    logic                       eop;
    logic                       model_slot;
    logic [PAY_LEN_W-1:0]       length;
    logic                       tuser_error;
    logic                       length_error;
    logic                       overrun;
    logic [DATA_W-1:0]          data;
  } ingress_entry_t;

  // ===========================================================================
  // Framer
  // ===========================================================================

  typedef enum logic [2:0] {
    FRAMER_SEL_NONE,
    FRAMER_SEL_BEAT,
    FRAMER_SEL_TAIL,
    FRAMER_SEL_CLOSE,
    FRAMER_SEL_TOKEN,
    FRAMER_SEL_HOST
  } framer_sel_e;

  // Message count and index within a packet, from the header COUNT field
  localparam int unsigned MSG_COUNT_W = 16;

  typedef logic [MSG_COUNT_W-1:0] msg_count_t;

  typedef struct packed {
    logic [PART_W-1:0] partition;
    pkt_id_t           pkt_id;
  } declared_gap_t;

endpackage
