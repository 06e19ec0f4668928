rtl/sgb_pkg.sv
rtl/common/sgb_ram_pkg.sv
rtl/common/sgb_fifo.sv
rtl/common/sgb_ram_1rw.sv
rtl/common/sgb_secded_enc.sv
rtl/common/sgb_secded_dec.sv
rtl/common/sgb_ecc_inject.sv
rtl/common/sgb_scrub_walker.sv
rtl/fp/sgb_fp_lzc.sv
rtl/fp/sgb_fp_round.sv
rtl/fp/sgb_fp_add.sv
rtl/score/sgb_reduce_add.sv
rtl/score/sgb_leaf_banks.sv
rtl/score/sgb_leaf_reduce.sv
dv/unit/reduce/tb_reduce_lanes.sv
dv/unit/reduce/tb_reduce.sv
