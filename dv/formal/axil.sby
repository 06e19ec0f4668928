# =============================================================================
# axil.sby : unbounded proof of the register file AXI4-Lite slave
# =============================================================================

# Paths are relative to the repository root, where make formal runs sby.

# k-induction does not close here, because the copies of the open addresses in
# the property module are not tied to the slave's own registers. PDR finds
# that invariant itself.

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -D FORMAL -I rtl -I dv/formal --top sgb_regfile rtl/sgb_pkg.sv rtl/host/sgb_host_pkg.sv rtl/host/sgb_regfile.sv dv/formal/sgb_axil_props.sv
prep -top sgb_regfile

[files]
rtl/sgb_assert.svh             rtl/sgb_assert.svh
rtl/sgb_pkg.sv                 rtl/sgb_pkg.sv
rtl/host/sgb_host_pkg.sv       rtl/host/sgb_host_pkg.sv
rtl/host/sgb_regfile.sv        rtl/host/sgb_regfile.sv
dv/formal/sgb_formal.svh       dv/formal/sgb_formal.svh
dv/formal/sgb_axil_props.sv    dv/formal/sgb_axil_props.sv
