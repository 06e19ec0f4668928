rtl/sgb_pkg.sv
rtl/context/sgb_context_pkg.sv
rtl/common/sgb_ram_pkg.sv
rtl/common/sgb_secded_enc.sv
rtl/common/sgb_secded_dec.sv
rtl/common/sgb_ecc_inject.sv
rtl/common/sgb_scrub_walker.sv
rtl/common/sgb_ram_1rw.sv
rtl/common/sgb_ram_read_hold.sv
rtl/common/sgb_ram_1rw_macro.sv
rtl/common/sgb_ram_1rw_tile.sv
rtl/common/sgb_ram_1r1w.sv
rtl/common/sgb_ram_1r1w_macro.sv
rtl/common/sgb_ram_1r1w_tile.sv
rtl/context/sgb_context_row_enc.sv
rtl/context/sgb_context_row_dec.sv
rtl/context/sgb_context_init.sv
rtl/context/sgb_context_symtab.sv
rtl/context/sgb_context_state.sv
rtl/context/sgb_context_drain.sv
rtl/context/sgb_context_regs.sv
rtl/context/sgb_context_faults.sv
rtl/context/sgb_context_map.sv
rtl/context/sgb_context_ring.sv
rtl/context/sgb_context_lookup.sv
rtl/context/sgb_context_mgr.sv
+incdir+dv/unit
dv/unit/context/tb_context.sv
