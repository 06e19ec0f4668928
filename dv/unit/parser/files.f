rtl/sgb_pkg.sv
rtl/ingress/sgb_ingress_pkg.sv
rtl/common/sgb_secded_enc.sv
rtl/common/sgb_secded_dec.sv
rtl/common/sgb_ecc_inject.sv
rtl/common/sgb_scrub_walker.sv
rtl/ingress/sgb_ingress_filter.sv
rtl/ingress/sgb_ingress_parser.sv
dv/unit/tb_unit_pkg.sv
+incdir+dv/unit
dv/unit/parser/tb_parser.sv
