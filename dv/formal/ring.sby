# =============================================================================
# ring.sby : unbounded proof of SCB entry ownership
# =============================================================================

# Paths are relative to the repository root, where make formal runs sby.

# The ring has its 128 entries as built. Its SCB RAM is the one-word
# abstraction with the tracked word left free, because no property reads the
# rows. INSTRUMENTS is 2, which only narrows the state row index.

[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL -I rtl -I dv/formal --top sgb_context_ring -G INSTRUMENTS=2 rtl/sgb_pkg.sv rtl/context/sgb_context_pkg.sv rtl/common/sgb_secded_enc.sv rtl/common/sgb_secded_dec.sv rtl/common/sgb_ecc_inject.sv rtl/context/sgb_context_row_enc.sv rtl/context/sgb_context_row_dec.sv rtl/context/sgb_context_drain.sv dv/formal/sgb_ram_1r1w_tracked.sv rtl/context/sgb_context_ring.sv dv/formal/sgb_context_ring_props.sv
prep -top sgb_context_ring

[files]
rtl/sgb_assert.svh                     rtl/sgb_assert.svh
rtl/sgb_pkg.sv                         rtl/sgb_pkg.sv
rtl/context/sgb_context_pkg.sv         rtl/context/sgb_context_pkg.sv
rtl/common/sgb_secded_enc.sv           rtl/common/sgb_secded_enc.sv
rtl/common/sgb_secded_dec.sv           rtl/common/sgb_secded_dec.sv
rtl/common/sgb_ecc_inject.sv           rtl/common/sgb_ecc_inject.sv
rtl/context/sgb_context_row_enc.sv     rtl/context/sgb_context_row_enc.sv
rtl/context/sgb_context_row_dec.sv     rtl/context/sgb_context_row_dec.sv
rtl/context/sgb_context_drain.sv       rtl/context/sgb_context_drain.sv
rtl/context/sgb_context_ring.sv        rtl/context/sgb_context_ring.sv
dv/formal/sgb_formal.svh               dv/formal/sgb_formal.svh
dv/formal/sgb_ram_1r1w_tracked.sv      dv/formal/sgb_ram_1r1w_tracked.sv
dv/formal/sgb_context_ring_props.sv    dv/formal/sgb_context_ring_props.sv
