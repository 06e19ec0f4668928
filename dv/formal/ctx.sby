# =============================================================================
# ctx.sby : proofs of the context manager's speculation
# =============================================================================

# Paths are relative to the repository root, where make formal runs sby.

# Four instruments, four symbol table words and four ring entries. The map
# RAM is kept as built, and the symbol table, state and SCB RAMs answer with
# free data, so every symbol resolves to any slot and no property reads a
# version's words. The decoders of those RAMs are cut, so their outputs are
# free too. No error is injected and the host register port is idle. The
# prove task is the k-induction. The cover task shows that a run from reset
# reaches lookups, forwards, commits, aborts, drains and a ring wrap within
# its depth. It writes no VCD, because each one takes minutes.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 30
cover: vcd off

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL -I rtl -I dv/formal --top sgb_context_mgr -G INSTRUMENTS=4 -G SYMTAB_DEPTH=4 -G RING_ENTRIES=4 rtl/sgb_pkg.sv rtl/context/sgb_context_pkg.sv rtl/common/sgb_secded_enc.sv rtl/common/sgb_secded_dec.sv rtl/common/sgb_ecc_inject.sv rtl/common/sgb_scrub_walker.sv dv/formal/sgb_ram_1r1w_small.sv dv/formal/sgb_ram_1rw_free.sv rtl/context/sgb_context_row_enc.sv rtl/context/sgb_context_row_dec.sv rtl/context/sgb_context_init.sv rtl/context/sgb_context_symtab.sv rtl/context/sgb_context_state.sv rtl/context/sgb_context_drain.sv rtl/context/sgb_context_regs.sv rtl/context/sgb_context_faults.sv rtl/context/sgb_context_map.sv rtl/context/sgb_context_ring.sv rtl/context/sgb_context_lookup.sv rtl/context/sgb_context_mgr.sv dv/formal/sgb_context_props.sv
prep -top sgb_context_mgr
cutpoint w:u_symtab.u_dec.*_o w:u_state.u_dec.*_o w:u_ring.u_dec.*_o w:u_ring.u_drain.u_dec.*_o

# No property reads the outputs, so the logic that only drives them goes
delete -output o:*
opt_clean

[files]
rtl/sgb_assert.svh                   rtl/sgb_assert.svh
rtl/sgb_pkg.sv                       rtl/sgb_pkg.sv
rtl/context/sgb_context_pkg.sv       rtl/context/sgb_context_pkg.sv
rtl/common/sgb_secded_enc.sv         rtl/common/sgb_secded_enc.sv
rtl/common/sgb_secded_dec.sv         rtl/common/sgb_secded_dec.sv
rtl/common/sgb_ecc_inject.sv         rtl/common/sgb_ecc_inject.sv
rtl/common/sgb_scrub_walker.sv       rtl/common/sgb_scrub_walker.sv
rtl/context/sgb_context_row_enc.sv   rtl/context/sgb_context_row_enc.sv
rtl/context/sgb_context_row_dec.sv   rtl/context/sgb_context_row_dec.sv
rtl/context/sgb_context_init.sv      rtl/context/sgb_context_init.sv
rtl/context/sgb_context_symtab.sv    rtl/context/sgb_context_symtab.sv
rtl/context/sgb_context_state.sv     rtl/context/sgb_context_state.sv
rtl/context/sgb_context_drain.sv     rtl/context/sgb_context_drain.sv
rtl/context/sgb_context_regs.sv      rtl/context/sgb_context_regs.sv
rtl/context/sgb_context_faults.sv    rtl/context/sgb_context_faults.sv
rtl/context/sgb_context_map.sv       rtl/context/sgb_context_map.sv
rtl/context/sgb_context_ring.sv      rtl/context/sgb_context_ring.sv
rtl/context/sgb_context_lookup.sv    rtl/context/sgb_context_lookup.sv
rtl/context/sgb_context_mgr.sv       rtl/context/sgb_context_mgr.sv
dv/formal/sgb_formal.svh             dv/formal/sgb_formal.svh
dv/formal/sgb_ram_1r1w_small.sv      dv/formal/sgb_ram_1r1w_small.sv
dv/formal/sgb_ram_1rw_free.sv        dv/formal/sgb_ram_1rw_free.sv
dv/formal/sgb_context_props.sv       dv/formal/sgb_context_props.sv
