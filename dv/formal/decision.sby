# =============================================================================
# decision.sby : unbounded proof of the output FIFO reservation
# =============================================================================

# Paths are relative to the repository root, where make formal runs sby.

# INSTRUMENTS is 2, the smallest the threshold RAM allows. The record RAM is
# the one-word abstraction of the output FIFO proof, and that proof's
# properties run here again. Its room rule, an assumption there, is an
# assertion here, because the decision unit must keep it. Its single-flip rule
# stays an assumption, and prep merges it with the same rule of this harness.

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL -I rtl -I dv/formal --top sgb_decision -G INSTRUMENTS=2 rtl/sgb_pkg.sv rtl/common/sgb_ram_pkg.sv rtl/common/sgb_fifo.sv rtl/common/sgb_scrub_walker.sv rtl/common/sgb_secded_enc.sv rtl/common/sgb_secded_dec.sv rtl/common/sgb_ecc_inject.sv rtl/common/sgb_ram_1rw.sv rtl/common/sgb_ram_read_hold.sv rtl/common/sgb_ram_1rw_macro.sv rtl/common/sgb_ram_1rw_tile.sv dv/formal/sgb_ram_1r1w_tracked.sv rtl/score/sgb_output_fifo.sv rtl/score/sgb_decision.sv dv/formal/sgb_output_fifo_props.sv dv/formal/sgb_decision_props.sv
prep -top sgb_decision
flatten
chformal -assume -assume2assert c:u_output_fifo.u_props.env_room
connect -set u_output_fifo.u_ram.track_i u_output_fifo.u_props.watch_write
connect -set u_output_fifo.u_props.ram_held_i u_output_fifo.u_ram.held_q
connect -set u_output_fifo.u_props.ram_held_addr_i u_output_fifo.u_ram.held_addr_q
connect -set u_output_fifo.u_props.ram_held_word_i u_output_fifo.u_ram.held_word_q
opt_clean

[files]
rtl/sgb_assert.svh                     rtl/sgb_assert.svh
rtl/sgb_pkg.sv                         rtl/sgb_pkg.sv
rtl/common/sgb_ram_pkg.sv              rtl/common/sgb_ram_pkg.sv
rtl/common/sgb_fifo.sv                 rtl/common/sgb_fifo.sv
rtl/common/sgb_scrub_walker.sv         rtl/common/sgb_scrub_walker.sv
rtl/common/sgb_secded_enc.sv           rtl/common/sgb_secded_enc.sv
rtl/common/sgb_secded_dec.sv           rtl/common/sgb_secded_dec.sv
rtl/common/sgb_ecc_inject.sv           rtl/common/sgb_ecc_inject.sv
rtl/common/sgb_ram_1rw.sv              rtl/common/sgb_ram_1rw.sv
rtl/common/sgb_ram_read_hold.sv        rtl/common/sgb_ram_read_hold.sv
rtl/common/sgb_ram_1rw_macro.sv        rtl/common/sgb_ram_1rw_macro.sv
rtl/common/sgb_ram_1rw_tile.sv         rtl/common/sgb_ram_1rw_tile.sv
rtl/score/sgb_output_fifo.sv           rtl/score/sgb_output_fifo.sv
rtl/score/sgb_decision.sv              rtl/score/sgb_decision.sv
dv/formal/sgb_formal.svh               dv/formal/sgb_formal.svh
dv/formal/sgb_ram_1r1w_tracked.sv      dv/formal/sgb_ram_1r1w_tracked.sv
dv/formal/sgb_output_fifo_props.sv     dv/formal/sgb_output_fifo_props.sv
dv/formal/sgb_decision_props.sv        dv/formal/sgb_decision_props.sv
