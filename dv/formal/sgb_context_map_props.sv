// =============================================================================
// sgb_context_map_props.sv : map words name only their latest allocation
// =============================================================================

module sgb_context_map_props
  import sgb_pkg::*;
  import sgb_context_pkg::*;
#(
  parameter  int unsigned INSTRUMENTS = 1024,
  localparam int unsigned ROW_ADDR_W  = (INSTRUMENTS > 1) ? $clog2(INSTRUMENTS) : 1
) (
  input logic clk_i,
  input logic rst_ni,

  input logic                        read_i,
  input logic                        read_check_i,
  input logic       [ROW_ADDR_W-1:0] read_index_i,
  input map_entry_t                  entry_o,
  input logic                        entry_bad_o,

  input logic                        write_i,
  input logic       [ROW_ADDR_W-1:0] write_index_i,
  input map_entry_t                  write_entry_i,

  input logic                          init_done,
  input logic         [ROW_ADDR_W-1:0] init_index,
  input logic                          ram_we,
  input logic         [ROW_ADDR_W-1:0] ram_waddr,
  input map_entry_t                    ram_wentry,
  input read_source_e                  read_source_q,
  input logic                          fix_valid_q,
  input logic         [ROW_ADDR_W-1:0] fix_index_q,
  input map_entry_t                    fix_entry_q,
  input logic         [MAP_CODE_W-1:0] ram_rcode
);

  `include "sgb_formal.svh"

`SGB_FORMAL_START

  localparam map_entry_t DAMAGED = '{damaged: 1'b1, default: '0};

  // ===========================================================================
  // Environment
  // ===========================================================================

  // The lookup reads and allocates only after initialization, and the
  // allocation writes the word it read in the cycle before or later
  `SGB_ENV(env_read_after_init, !read_i || init_done)
  `SGB_ENV(env_write_after_init, !write_i || init_done)
  `SGB_ENV(env_write_not_damaged, !write_i || !write_entry_i.damaged)

  // ===========================================================================
  // Watched word choice
  // ===========================================================================

  // The proof starts the register free and holds it, so every word is watched
  logic [ROW_ADDR_W-1:0] watch_q;

  always_ff @(posedge clk_i) begin
`ifdef FORMAL
    watch_q <= watch_q;
`else
    if (!rst_ni) begin
      watch_q <= ROW_ADDR_W'($urandom_range(0, INSTRUMENTS - 1));
    end
`endif
  end

  // ===========================================================================
  // Shadow of the watched word
  // ===========================================================================

  // known: initialized. expected: entry of the last initialization or
  // allocation write. lost: a checked lookup found the word bad since then, so
  // an empty word is its rewrite.
  logic       known_q;
  map_entry_t expected_q;
  logic       lost_q;
  logic       read_watched_q;
  logic       read_known_q;
  map_entry_t read_expected_q;
  logic       read_lost_q;
  logic       lookup_checked;

  assign lookup_checked = (read_source_q == READ_LOOKUP) && read_watched_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      known_q         <= 1'b0;
      expected_q      <= '0;
      lost_q          <= 1'b0;
      read_watched_q  <= 1'b0;
      read_known_q    <= 1'b0;
      read_expected_q <= '0;
      read_lost_q     <= 1'b0;
    end else begin
      // A read in the cycle of a write returns the word before it
      read_watched_q  <= read_i && (read_index_i == watch_q);
      read_known_q    <= known_q;
      read_expected_q <= expected_q;
      read_lost_q     <= lost_q;

      if (ram_we && !init_done && (ram_waddr == watch_q)) begin
        known_q    <= 1'b1;
        expected_q <= '0;
        lost_q     <= 1'b0;
      end else if (write_i && (write_index_i == watch_q)) begin
        expected_q <= write_entry_i;
        lost_q     <= 1'b0;
      end else if (lookup_checked && entry_bad_o) begin
        lost_q <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic fix_write;
  logic read_sound;
  logic fix_sound;

  assign fix_write = ram_we && init_done && !write_i && (ram_waddr == watch_q);

  // A good read of the watched word returns its latest allocation, or the
  // empty rewrite after a lookup found it bad
  assign read_sound = !(read_watched_q && read_known_q && !entry_bad_o)
                   || (entry_o == read_expected_q) || (read_lost_q && (entry_o == '0));

  // A corrected write-back or rewrite carries the latest allocation, or an
  // entry that names nothing
  assign fix_sound = !(fix_write && known_q) || (ram_wentry == expected_q) || (ram_wentry == '0)
                  || (ram_wentry == DAMAGED);

  `SGB_PROVE(map_read_latest, read_sound)
  `SGB_PROVE(map_fix_never_older, fix_sound)
  `SGB_PROVE(map_known_after_init, !init_done || known_q)
  `SGB_PROVE(map_fix_after_init, !fix_valid_q || init_done)

  // ===========================================================================
  // Inductive strengthening
  // ===========================================================================

  // The stored word, the pending rewrite and the read register each decode to
  // the latest allocation, to nothing, or to an error
  logic fix_watched_sound;

  assign fix_watched_sound = !(fix_valid_q && (fix_index_q == watch_q) && known_q)
                          || (fix_entry_q == expected_q) || (fix_entry_q == DAMAGED)
                          || (lost_q && (fix_entry_q == '0));

  `SGB_PROVE(map_fix_pending_sound, fix_watched_sound)

`ifdef FORMAL
  logic       [MAP_CODE_W-1:0] stored_code;
  map_entry_t                  stored_entry;
  logic                        stored_ce;
  logic                        stored_ue;
  map_entry_t                  register_entry;
  logic                        register_ce;
  logic                        register_ue;

  assign stored_code = u_ram.g_flops.g_slice[0].mem_q[watch_q];

  sgb_secded_dec #(
    .DATA_W(MAP_ENTRY_W)
  ) u_stored_dec (
    .code_i(stored_code),
    .data_o(stored_entry),
    .ce_o  (stored_ce),
    .ue_o  (stored_ue)
  );

  sgb_secded_dec #(
    .DATA_W(MAP_ENTRY_W)
  ) u_register_dec (
    .code_i(ram_rcode),
    .data_o(register_entry),
    .ce_o  (register_ce),
    .ue_o  (register_ue)
  );

  `SGB_PROVE(map_stored_sound,
             !known_q || stored_ue || (stored_entry == expected_q) || (stored_entry == DAMAGED)
             || (lost_q && (stored_entry == '0)))
  `SGB_PROVE(map_register_sound,
             !(read_watched_q && read_known_q) || register_ue
             || (register_entry == read_expected_q) || (register_entry == DAMAGED)
             || (read_lost_q && (register_entry == '0)))
  `SGB_PROVE(map_known_in_init, init_done || (known_q == (init_index > watch_q)))
`endif

  `SGB_REACH(reach_lost_read, read_watched_q && read_lost_q && !entry_bad_o)
  `SGB_REACH(reach_fix_watched, fix_write && (ram_wentry == expected_q) && (fix_index_q == watch_q))

endmodule

bind sgb_context_map sgb_context_map_props #(.INSTRUMENTS(INSTRUMENTS)) u_map_props (.*);
