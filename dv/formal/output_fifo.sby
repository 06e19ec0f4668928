# =============================================================================
# output_fifo.sby : unbounded proof of the decision unit output FIFO
# =============================================================================

# Paths are relative to the repository root, where make formal runs sby.

# The record RAM is replaced by a one-word abstraction that keeps the watched
# record, so the proof runs at the full 32 entries.

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL -I rtl -I dv/formal --top sgb_output_fifo rtl/sgb_pkg.sv rtl/common/sgb_secded_enc.sv rtl/common/sgb_secded_dec.sv rtl/common/sgb_ecc_inject.sv dv/formal/sgb_ram_1r1w_tracked.sv rtl/score/sgb_output_fifo.sv dv/formal/sgb_output_fifo_props.sv
prep -top sgb_output_fifo
flatten
connect -set u_ram.track_i u_props.watch_write
connect -set u_props.ram_held_i u_ram.held_q
connect -set u_props.ram_held_addr_i u_ram.held_addr_q
connect -set u_props.ram_held_word_i u_ram.held_word_q
opt_clean

[files]
rtl/sgb_assert.svh                     rtl/sgb_assert.svh
rtl/sgb_pkg.sv                         rtl/sgb_pkg.sv
rtl/common/sgb_secded_enc.sv           rtl/common/sgb_secded_enc.sv
rtl/common/sgb_secded_dec.sv           rtl/common/sgb_secded_dec.sv
rtl/common/sgb_ecc_inject.sv           rtl/common/sgb_ecc_inject.sv
rtl/score/sgb_output_fifo.sv           rtl/score/sgb_output_fifo.sv
dv/formal/sgb_formal.svh               dv/formal/sgb_formal.svh
dv/formal/sgb_ram_1r1w_tracked.sv      dv/formal/sgb_ram_1r1w_tracked.sv
dv/formal/sgb_output_fifo_props.sv     dv/formal/sgb_output_fifo_props.sv
