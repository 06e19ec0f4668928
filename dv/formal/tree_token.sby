# =============================================================================
# tree_token.sby : unbounded proof of the tree array token credit
# =============================================================================

# Paths are relative to the repository root, where make formal runs sby.

# LANES is 16, which gives the fewest issue slots (8) per evaluation. The
# array is kept as built, with an evaluation queue RAM and node banks that
# read free data, and the logic that drives only the outputs is removed. Evaluation items, host requests, scrub
# settings and injections are free, and only the leaf unit's credit rule is
# assumed. There is no cover task, because node bank initialization takes 128
# cycles at this size before the first token can leave.

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL -I rtl -I dv/formal --top sgb_tree_array -G LANES=16 rtl/sgb_pkg.sv rtl/common/sgb_ram_pkg.sv rtl/tree/sgb_tree_pkg.sv rtl/common/sgb_secded_enc.sv rtl/common/sgb_secded_dec.sv rtl/common/sgb_fifo.sv rtl/common/sgb_ecc_inject.sv rtl/common/sgb_scrub_walker.sv dv/formal/sgb_ram_1rw_free.sv dv/formal/sgb_ram_1r1w_small.sv rtl/fp/sgb_fp_lt_total.sv rtl/tree/sgb_eval_queue.sv rtl/tree/sgb_tree_level.sv rtl/tree/sgb_tree_lane.sv rtl/tree/sgb_tree_maint.sv rtl/tree/sgb_tree_faults.sv rtl/tree/sgb_tree_array.sv dv/formal/sgb_tree_token_props.sv
prep -top sgb_tree_array

# No property reads the outputs, so the logic that only drives them goes
delete -output o:*
opt_clean

[files]
rtl/sgb_assert.svh                     rtl/sgb_assert.svh
rtl/sgb_pkg.sv                         rtl/sgb_pkg.sv
rtl/common/sgb_ram_pkg.sv              rtl/common/sgb_ram_pkg.sv
rtl/tree/sgb_tree_pkg.sv               rtl/tree/sgb_tree_pkg.sv
rtl/common/sgb_secded_enc.sv           rtl/common/sgb_secded_enc.sv
rtl/common/sgb_secded_dec.sv           rtl/common/sgb_secded_dec.sv
rtl/common/sgb_fifo.sv                 rtl/common/sgb_fifo.sv
rtl/common/sgb_ecc_inject.sv           rtl/common/sgb_ecc_inject.sv
rtl/common/sgb_scrub_walker.sv         rtl/common/sgb_scrub_walker.sv
rtl/fp/sgb_fp_lt_total.sv              rtl/fp/sgb_fp_lt_total.sv
rtl/tree/sgb_eval_queue.sv             rtl/tree/sgb_eval_queue.sv
rtl/tree/sgb_tree_level.sv             rtl/tree/sgb_tree_level.sv
rtl/tree/sgb_tree_lane.sv              rtl/tree/sgb_tree_lane.sv
rtl/tree/sgb_tree_maint.sv             rtl/tree/sgb_tree_maint.sv
rtl/tree/sgb_tree_faults.sv            rtl/tree/sgb_tree_faults.sv
rtl/tree/sgb_tree_array.sv             rtl/tree/sgb_tree_array.sv
dv/formal/sgb_formal.svh               dv/formal/sgb_formal.svh
dv/formal/sgb_ram_1rw_free.sv          dv/formal/sgb_ram_1rw_free.sv
dv/formal/sgb_ram_1r1w_small.sv        dv/formal/sgb_ram_1r1w_small.sv
dv/formal/sgb_tree_token_props.sv      dv/formal/sgb_tree_token_props.sv
