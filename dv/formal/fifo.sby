# =============================================================================
# fifo.sby : unbounded proof of sgb_fifo at depths 4 and 3
# =============================================================================

# Paths are relative to the repository root, where make formal runs sby.

[tasks]
depth4
depth3

[options]
mode prove

[engines]
abc pdr

[script]
depth4: read_slang -D SYNTHESIS -D FORMAL -I rtl -I dv/formal --top sgb_fifo -G WIDTH=4 -G DEPTH=4 rtl/common/sgb_fifo.sv dv/formal/sgb_fifo_props.sv
depth3: read_slang -D SYNTHESIS -D FORMAL -I rtl -I dv/formal --top sgb_fifo -G WIDTH=4 -G DEPTH=3 rtl/common/sgb_fifo.sv dv/formal/sgb_fifo_props.sv
prep -top sgb_fifo

[files]
rtl/sgb_assert.svh           rtl/sgb_assert.svh
rtl/common/sgb_fifo.sv       rtl/common/sgb_fifo.sv
dv/formal/sgb_formal.svh     dv/formal/sgb_formal.svh
dv/formal/sgb_fifo_props.sv  dv/formal/sgb_fifo_props.sv
