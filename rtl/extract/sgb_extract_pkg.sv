// =============================================================================
// sgb_extract_pkg.sv : field extractor and field table types
// =============================================================================

package sgb_extract_pkg;

  import sgb_pkg::*;

  // ===========================================================================
  // Table entries
  // ===========================================================================

  typedef struct packed {
    logic [FIELD_W-1:0] marker;
    logic [FIELD_W-1:0] symbol;
    logic               snapshot;
    logic               evaluate;
    logic               enable;
  } type_entry_t;

  typedef struct packed {
    logic [5:0]  frac;
    logic        big_endian;
    field_kind_e kind;
    logic        size8;
    logic [5:0]  offset;
    logic        valid;
  } field_entry_t;

  localparam int unsigned TYPE_DATA_W = $bits(type_entry_t);
  localparam int unsigned FIELD_DATA_W = $bits(field_entry_t);

  // ===========================================================================
  // Message plan
  // ===========================================================================

  // Per-field layout of the current message
  typedef struct packed {
    logic                  present;
    logic [MSG_BEAT_W-1:0] beat;        // beat that holds the last byte
    logic [3:0]            start;       // first byte in the two-beat window
    logic                  size8;
    logic                  big_endian;
    field_kind_e           kind;
    logic [5:0]            frac;
  } field_plan_t;

  typedef struct packed {
    logic                     skip_unknown;
    logic                     skip_format;
    logic [TYPE_W-1:0]        msg_type;
    logic                     evaluate;
    logic                     snapshot;
    logic [FIELD_W-1:0]       symbol_field;
    logic [MSG_BEAT_W-1:0]    symbol_beat;
    logic [MSG_BEAT_W-1:0]    handover_beat;
    field_plan_t [FIELDS-1:0] field;
  } msg_plan_t;

  // ===========================================================================
  // Field item metadata
  // ===========================================================================

  typedef struct packed {
    fld_kind_e         kind;
    msg_tag_t          tag;
    logic [TYPE_W-1:0] msg_type;
    logic              evaluate;
    logic              snapshot;
    host_op_e          host_op;
    logic              commit;
    logic              lost;
    logic              suppress;
    logic [FIELDS-1:0] present;
  } fld_meta_t;

  // ===========================================================================
  // Table faults
  // ===========================================================================

  localparam int unsigned FIELD_IDX_W = TYPE_W + FIELD_W;

  typedef struct packed {
    logic              lookup_ce;
    logic              lookup_ue;
    logic              lookup_new_ue;
    logic [TYPE_W-1:0] lookup_idx;
    logic              side_ce;
    logic              side_ue;
    logic              side_new_ue;
    logic [TYPE_W-1:0] side_idx;
  } type_events_t;

  typedef struct packed {
    logic                   valid;
    logic                   lookup;
    logic [FIELD_IDX_W-1:0] index;
  } table_pick_t;

endpackage
