rtl/sgb_pkg.sv
rtl/host/sgb_host_pkg.sv
rtl/host/sgb_regfile.sv
+incdir+dv/unit
dv/unit/regfile/tb_regfile.sv
