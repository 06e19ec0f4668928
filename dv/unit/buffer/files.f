rtl/sgb_pkg.sv
rtl/common/sgb_ram_pkg.sv
rtl/ingress/sgb_ingress_pkg.sv
rtl/common/sgb_secded_enc.sv
rtl/common/sgb_secded_dec.sv
rtl/common/sgb_ecc_inject.sv
rtl/common/sgb_ram_1r1w.sv
rtl/ingress/sgb_ingress_buffer.sv
dv/unit/tb_unit_pkg.sv
dv/unit/buffer/tb_buffer.sv
