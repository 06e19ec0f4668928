rtl/sgb_pkg.sv
rtl/host/sgb_host_pkg.sv
rtl/host/sgb_regfile.sv
dv/unit/regfile/tb_regfile.sv
