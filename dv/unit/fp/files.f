rtl/sgb_pkg.sv
rtl/fp/sgb_fp_lzc.sv
rtl/fp/sgb_fp_round.sv
rtl/fp/sgb_fp_add.sv
rtl/fp/sgb_fp_mul_bf16.sv
rtl/fp/sgb_fp_fma_bf16.sv
rtl/fp/sgb_fp_lt_total.sv
rtl/fp/sgb_fp_from_fixed.sv
dv/unit/fp/tb_fp.sv
