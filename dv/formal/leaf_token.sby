# =============================================================================
# leaf_token.sby : unbounded proof of the leaf unit token FIFO room
# =============================================================================

# Paths are relative to the repository root, where make formal runs sby.

# LANES is 4, the smallest that the issue slot index allows. The unit is kept
# as built, with leaf banks that read free data, and the logic that drives
# only the outputs is removed. The leaf slots and tokens are free, and only
# the tree array's credit rule is assumed. The cover task shows that a run
# from reset fills the FIFO within its depth.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 20

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL -I rtl -I dv/formal --top sgb_leaf_reduce -G LANES=4 rtl/sgb_pkg.sv rtl/common/sgb_ram_pkg.sv rtl/common/sgb_fifo.sv rtl/common/sgb_secded_enc.sv rtl/common/sgb_secded_dec.sv rtl/common/sgb_ecc_inject.sv rtl/common/sgb_scrub_walker.sv dv/formal/sgb_ram_1rw_free.sv rtl/fp/sgb_fp_lzc.sv rtl/fp/sgb_fp_round.sv rtl/fp/sgb_fp_add.sv rtl/score/sgb_reduce_add.sv rtl/score/sgb_leaf_banks.sv rtl/score/sgb_leaf_reduce.sv dv/formal/sgb_leaf_token_props.sv
prep -top sgb_leaf_reduce

# The property module keeps token_free_o, the one output that it reads
delete -output o:*
opt_clean

[files]
rtl/sgb_assert.svh                   rtl/sgb_assert.svh
rtl/sgb_pkg.sv                       rtl/sgb_pkg.sv
rtl/common/sgb_ram_pkg.sv            rtl/common/sgb_ram_pkg.sv
rtl/common/sgb_fifo.sv               rtl/common/sgb_fifo.sv
rtl/common/sgb_secded_enc.sv         rtl/common/sgb_secded_enc.sv
rtl/common/sgb_secded_dec.sv         rtl/common/sgb_secded_dec.sv
rtl/common/sgb_ecc_inject.sv         rtl/common/sgb_ecc_inject.sv
rtl/common/sgb_scrub_walker.sv       rtl/common/sgb_scrub_walker.sv
rtl/fp/sgb_fp_lzc.sv                 rtl/fp/sgb_fp_lzc.sv
rtl/fp/sgb_fp_round.sv               rtl/fp/sgb_fp_round.sv
rtl/fp/sgb_fp_add.sv                 rtl/fp/sgb_fp_add.sv
rtl/score/sgb_reduce_add.sv          rtl/score/sgb_reduce_add.sv
rtl/score/sgb_leaf_banks.sv          rtl/score/sgb_leaf_banks.sv
rtl/score/sgb_leaf_reduce.sv         rtl/score/sgb_leaf_reduce.sv
dv/formal/sgb_formal.svh             dv/formal/sgb_formal.svh
dv/formal/sgb_ram_1rw_free.sv        dv/formal/sgb_ram_1rw_free.sv
dv/formal/sgb_leaf_token_props.sv    dv/formal/sgb_leaf_token_props.sv
