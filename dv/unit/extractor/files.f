rtl/sgb_pkg.sv
rtl/common/sgb_ram_pkg.sv
rtl/extract/sgb_extract_pkg.sv
rtl/common/sgb_fifo.sv
rtl/common/sgb_ram_1r1w.sv
rtl/common/sgb_secded_enc.sv
rtl/common/sgb_secded_dec.sv
rtl/common/sgb_ecc_inject.sv
rtl/common/sgb_scrub_walker.sv
rtl/fp/sgb_fp_lzc.sv
rtl/fp/sgb_fp_from_fixed.sv
rtl/extract/sgb_field_lane.sv
rtl/extract/sgb_field_tables.sv
rtl/extract/sgb_field_extractor.sv
+incdir+dv/unit
dv/unit/extractor/tb_extractor.sv
