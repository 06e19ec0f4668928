// =============================================================================
// sgb_host_pkg.sv : register file decode and engine types
// =============================================================================

package sgb_host_pkg;

  import sgb_pkg::*;

  localparam int unsigned CLIENT_W = $clog2(REG_CLIENTS);

  typedef enum logic [1:0] {
    TARGET_GLOBAL,
    TARGET_COUNTER,
    TARGET_CLIENT,
    TARGET_NONE
  } target_e;

  typedef struct packed {
    target_e             target;
    logic [CLIENT_W-1:0] client;
  } decode_t;

  typedef enum logic [1:0] {
    ENG_IDLE,
    ENG_CLIENT
  } engine_e;

endpackage
