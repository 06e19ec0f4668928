rtl/sgb_pkg.sv
rtl/common/sgb_ram_pkg.sv
rtl/common/sgb_fifo.sv
rtl/common/sgb_ram_1rw.sv
rtl/common/sgb_ram_1r1w.sv
rtl/common/sgb_secded_enc.sv
rtl/common/sgb_secded_dec.sv
rtl/common/sgb_ecc_inject.sv
rtl/common/sgb_scrub_walker.sv
rtl/score/sgb_output_fifo.sv
rtl/score/sgb_decision.sv
+incdir+dv/unit
dv/unit/decision/tb_decision.sv
