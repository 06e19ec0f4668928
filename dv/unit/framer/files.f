rtl/sgb_pkg.sv
rtl/ingress/sgb_ingress_pkg.sv
rtl/common/sgb_fifo.sv
rtl/ingress/sgb_msg_sequence.sv
rtl/ingress/sgb_msg_tracker.sv
rtl/ingress/sgb_msg_stage.sv
rtl/ingress/sgb_msg_framer.sv
dv/unit/tb_unit_pkg.sv
+incdir+dv/unit
dv/unit/framer/tb_framer.sv
