rtl/sgb_pkg.sv
rtl/common/sgb_ram_pkg.sv
rtl/ingress/sgb_ingress_pkg.sv
rtl/common/sgb_secded_enc.sv
rtl/common/sgb_secded_dec.sv
rtl/common/sgb_ecc_inject.sv
rtl/common/sgb_scrub_walker.sv
rtl/common/sgb_ram_1r1w.sv
rtl/ingress/sgb_ingress_filter.sv
rtl/ingress/sgb_ingress_parser.sv
rtl/ingress/sgb_ingress_buffer.sv
rtl/common/sgb_fifo.sv
rtl/ingress/sgb_msg_sequence.sv
rtl/ingress/sgb_msg_tracker.sv
rtl/ingress/sgb_msg_stage.sv
rtl/ingress/sgb_msg_framer.sv
dv/unit/tb_unit_pkg.sv
+incdir+dv/unit
dv/unit/ingress/tb_ingress.sv
