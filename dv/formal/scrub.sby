# =============================================================================
# scrub.sby : unbounded proof of the scrub walker at depths 5 and 4
# =============================================================================

# Paths are relative to the repository root, where make formal runs sby.

[tasks]
depth5
depth4

[options]
mode prove

[engines]
abc pdr

[script]
depth5: read_slang -D SYNTHESIS -D FORMAL -I rtl -I dv/formal --top sgb_scrub_walker -G DEPTH=5 rtl/sgb_pkg.sv rtl/common/sgb_scrub_walker.sv dv/formal/sgb_scrub_props.sv
depth4: read_slang -D SYNTHESIS -D FORMAL -I rtl -I dv/formal --top sgb_scrub_walker -G DEPTH=4 rtl/sgb_pkg.sv rtl/common/sgb_scrub_walker.sv dv/formal/sgb_scrub_props.sv
prep -top sgb_scrub_walker

[files]
rtl/sgb_assert.svh                rtl/sgb_assert.svh
rtl/sgb_pkg.sv                    rtl/sgb_pkg.sv
rtl/common/sgb_scrub_walker.sv    rtl/common/sgb_scrub_walker.sv
dv/formal/sgb_formal.svh          dv/formal/sgb_formal.svh
dv/formal/sgb_scrub_props.sv      dv/formal/sgb_scrub_props.sv
