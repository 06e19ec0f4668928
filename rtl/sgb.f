rtl/sgb_pkg.sv
rtl/feature/sgb_feature_pkg.sv
rtl/host/sgb_host_pkg.sv
rtl/context/sgb_context_pkg.sv
rtl/tree/sgb_tree_pkg.sv
rtl/ingress/sgb_ingress_pkg.sv
rtl/extract/sgb_extract_pkg.sv
rtl/common/sgb_ram_pkg.sv
rtl/common/sgb_reset_sync.sv
rtl/common/sgb_fifo.sv
rtl/common/sgb_ram_read_hold.sv
rtl/common/sgb_ram_1rw.sv
rtl/common/sgb_ram_1rw_tile.sv
rtl/common/sgb_ram_1rw_macro.sv
rtl/common/sgb_ram_1r1w.sv
rtl/common/sgb_ram_1r1w_tile.sv
rtl/common/sgb_ram_1r1w_macro.sv
rtl/common/sgb_secded_enc.sv
rtl/common/sgb_secded_dec.sv
rtl/common/sgb_ecc_inject.sv
rtl/common/sgb_scrub_walker.sv
rtl/fp/sgb_fp_lzc.sv
rtl/fp/sgb_fp_round.sv
rtl/fp/sgb_fp_add.sv
rtl/fp/sgb_fp_mul_bf16.sv
rtl/fp/sgb_fp_fma_bf16.sv
rtl/fp/sgb_fp_lt_total.sv
rtl/fp/sgb_fp_from_fixed.sv
rtl/ingress/sgb_ingress_filter.sv
rtl/ingress/sgb_ingress_parser.sv
rtl/ingress/sgb_ingress_buffer.sv
rtl/ingress/sgb_msg_sequence.sv
rtl/ingress/sgb_msg_tracker.sv
rtl/ingress/sgb_msg_stage.sv
rtl/ingress/sgb_msg_framer.sv
rtl/extract/sgb_field_tables.sv
rtl/extract/sgb_field_lane.sv
rtl/extract/sgb_field_extractor.sv
rtl/context/sgb_context_row_enc.sv
rtl/context/sgb_context_row_dec.sv
rtl/context/sgb_context_init.sv
rtl/context/sgb_context_symtab.sv
rtl/context/sgb_context_state.sv
rtl/context/sgb_context_drain.sv
rtl/context/sgb_context_regs.sv
rtl/context/sgb_context_faults.sv
rtl/context/sgb_context_map.sv
rtl/context/sgb_context_ring.sv
rtl/context/sgb_context_lookup.sv
rtl/context/sgb_context_mgr.sv
rtl/feature/sgb_feature_update_ram.sv
rtl/feature/sgb_feature_tables.sv
rtl/feature/sgb_feature_scale.sv
rtl/feature/sgb_feature_lane.sv
rtl/feature/sgb_feature_update.sv
rtl/feature/sgb_feature_results.sv
rtl/feature/sgb_feature_unit.sv
rtl/tree/sgb_eval_queue.sv
rtl/tree/sgb_tree_level.sv
rtl/tree/sgb_tree_lane.sv
rtl/tree/sgb_tree_maint.sv
rtl/tree/sgb_tree_faults.sv
rtl/tree/sgb_tree_array.sv
rtl/score/sgb_leaf_banks.sv
rtl/score/sgb_reduce_add.sv
rtl/score/sgb_leaf_reduce.sv
rtl/score/sgb_output_fifo.sv
rtl/score/sgb_decision.sv
rtl/model/sgb_crc32.sv
rtl/model/sgb_model_store.sv
rtl/host/sgb_regfile.sv
rtl/host/sgb_error_mgr.sv
rtl/sgb_top.sv
