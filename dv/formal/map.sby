# =============================================================================
# map.sby : unbounded proof of the instrument map words
# =============================================================================

# Paths are relative to the repository root, where make formal runs sby.

# Four instruments, so the map RAM is four flop words as built. The lookup
# ports, the scrub setting and the error injection are free. The prove task is
# the k-induction. The cover task shows that a run from reset reaches a good
# read of the watched word after a lookup found it bad, and a write-back of
# the watched word that carries its latest allocation.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL -I rtl -I dv/formal --top sgb_context_map -G INSTRUMENTS=4 rtl/sgb_pkg.sv rtl/context/sgb_context_pkg.sv rtl/common/sgb_ram_pkg.sv rtl/common/sgb_secded_enc.sv rtl/common/sgb_secded_dec.sv rtl/common/sgb_ecc_inject.sv rtl/common/sgb_scrub_walker.sv rtl/common/sgb_ram_1r1w.sv rtl/common/sgb_ram_read_hold.sv rtl/common/sgb_ram_1r1w_macro.sv rtl/common/sgb_ram_1r1w_tile.sv rtl/context/sgb_context_init.sv rtl/context/sgb_context_map.sv dv/formal/sgb_context_map_props.sv
prep -top sgb_context_map

[files]
rtl/sgb_assert.svh                    rtl/sgb_assert.svh
rtl/sgb_pkg.sv                        rtl/sgb_pkg.sv
rtl/context/sgb_context_pkg.sv        rtl/context/sgb_context_pkg.sv
rtl/common/sgb_ram_pkg.sv             rtl/common/sgb_ram_pkg.sv
rtl/common/sgb_secded_enc.sv          rtl/common/sgb_secded_enc.sv
rtl/common/sgb_secded_dec.sv          rtl/common/sgb_secded_dec.sv
rtl/common/sgb_ecc_inject.sv          rtl/common/sgb_ecc_inject.sv
rtl/common/sgb_scrub_walker.sv        rtl/common/sgb_scrub_walker.sv
rtl/common/sgb_ram_1r1w.sv            rtl/common/sgb_ram_1r1w.sv
rtl/common/sgb_ram_read_hold.sv       rtl/common/sgb_ram_read_hold.sv
rtl/common/sgb_ram_1r1w_macro.sv      rtl/common/sgb_ram_1r1w_macro.sv
rtl/common/sgb_ram_1r1w_tile.sv       rtl/common/sgb_ram_1r1w_tile.sv
rtl/context/sgb_context_init.sv       rtl/context/sgb_context_init.sv
rtl/context/sgb_context_map.sv        rtl/context/sgb_context_map.sv
dv/formal/sgb_formal.svh              dv/formal/sgb_formal.svh
dv/formal/sgb_context_map_props.sv    dv/formal/sgb_context_map_props.sv
