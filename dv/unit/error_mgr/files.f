rtl/sgb_pkg.sv
rtl/common/sgb_ram_pkg.sv
rtl/common/sgb_secded_enc.sv
rtl/common/sgb_secded_dec.sv
rtl/common/sgb_ecc_inject.sv
rtl/common/sgb_ram_1r1w.sv
rtl/common/sgb_ram_read_hold.sv
rtl/common/sgb_ram_1r1w_macro.sv
rtl/common/sgb_ram_1r1w_tile.sv
rtl/host/sgb_error_mgr.sv
+incdir+dv/unit
dv/unit/error_mgr/tb_error_mgr.sv
