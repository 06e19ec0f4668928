# =============================================================================
# fault_queue.sby : bounded proof of the error manager fault queue
# =============================================================================

# Paths are relative to the repository root, where make formal runs sby.

# Bounded at 12 cycles from reset. The cover task shows what the bound reaches
# (a drop, a removal from a full queue, the write pointer wrap). It takes 6 to
# 15 minutes, so make formal runs the bmc task alone.

[tasks]
bmc
cover

[options]
bmc: mode bmc
cover: mode cover
depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL -I rtl -I dv/formal --top sgb_error_mgr rtl/sgb_pkg.sv rtl/common/sgb_secded_enc.sv rtl/common/sgb_secded_dec.sv rtl/common/sgb_ecc_inject.sv rtl/common/sgb_ram_1r1w.sv rtl/common/sgb_ram_1r1w_macro.sv rtl/common/sgb_ram_1r1w_tile.sv rtl/host/sgb_error_mgr.sv dv/formal/sgb_fault_queue_props.sv
prep -top sgb_error_mgr

# ECC counts and scrub wraps feed only the counters, so they are tied to 0 to
# keep the counter adders out of the proof
delete -port sgb_error_mgr/ecc_count_i sgb_error_mgr/scrub_wrap_i
connect -set ecc_count_i 0
connect -set scrub_wrap_i 0
opt -fast

[files]
rtl/sgb_assert.svh                   rtl/sgb_assert.svh
rtl/sgb_pkg.sv                       rtl/sgb_pkg.sv
rtl/common/sgb_secded_enc.sv         rtl/common/sgb_secded_enc.sv
rtl/common/sgb_secded_dec.sv         rtl/common/sgb_secded_dec.sv
rtl/common/sgb_ecc_inject.sv         rtl/common/sgb_ecc_inject.sv
rtl/common/sgb_ram_1r1w.sv           rtl/common/sgb_ram_1r1w.sv
rtl/common/sgb_ram_1r1w_macro.sv     rtl/common/sgb_ram_1r1w_macro.sv
rtl/common/sgb_ram_1r1w_tile.sv      rtl/common/sgb_ram_1r1w_tile.sv
rtl/host/sgb_error_mgr.sv            rtl/host/sgb_error_mgr.sv
dv/formal/sgb_formal.svh             dv/formal/sgb_formal.svh
dv/formal/sgb_fault_queue_props.sv   dv/formal/sgb_fault_queue_props.sv
