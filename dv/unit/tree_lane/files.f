rtl/sgb_pkg.sv
rtl/common/sgb_ram_pkg.sv
rtl/tree/sgb_tree_pkg.sv
rtl/common/sgb_secded_enc.sv
rtl/common/sgb_secded_dec.sv
rtl/common/sgb_fifo.sv
rtl/common/sgb_ecc_inject.sv
rtl/common/sgb_scrub_walker.sv
rtl/common/sgb_ram_1rw.sv
rtl/common/sgb_ram_read_hold.sv
rtl/common/sgb_ram_1rw_macro.sv
rtl/common/sgb_ram_1rw_tile.sv
rtl/common/sgb_ram_1r1w.sv
rtl/common/sgb_ram_1r1w_macro.sv
rtl/common/sgb_ram_1r1w_tile.sv
rtl/fp/sgb_fp_lt_total.sv
rtl/tree/sgb_eval_queue.sv
rtl/tree/sgb_tree_level.sv
rtl/tree/sgb_tree_lane.sv
rtl/tree/sgb_tree_maint.sv
rtl/tree/sgb_tree_faults.sv
rtl/tree/sgb_tree_array.sv
dv/unit/tree_lane/tb_tree_env.sv
dv/unit/tree_lane/tb_tree_lane.sv
