rtl/sgb_pkg.sv
rtl/feature/sgb_feature_pkg.sv
rtl/common/sgb_ram_pkg.sv
rtl/common/sgb_secded_enc.sv
rtl/common/sgb_secded_dec.sv
rtl/common/sgb_ecc_inject.sv
rtl/common/sgb_scrub_walker.sv
rtl/common/sgb_ram_1rw.sv
rtl/common/sgb_ram_read_hold.sv
rtl/common/sgb_ram_1rw_macro.sv
rtl/common/sgb_ram_1rw_tile.sv
rtl/fp/sgb_fp_lzc.sv
rtl/fp/sgb_fp_round.sv
rtl/fp/sgb_fp_add.sv
rtl/fp/sgb_fp_mul_bf16.sv
rtl/fp/sgb_fp_fma_bf16.sv
rtl/fp/sgb_fp_lt_total.sv
rtl/feature/sgb_feature_scale.sv
rtl/feature/sgb_feature_lane.sv
rtl/feature/sgb_feature_update_ram.sv
rtl/feature/sgb_feature_tables.sv
rtl/feature/sgb_feature_update.sv
rtl/feature/sgb_feature_results.sv
rtl/feature/sgb_feature_unit.sv
+incdir+dv/unit
dv/unit/feature/tb_feature.sv
