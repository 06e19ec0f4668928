# =============================================================================
# constraints.sdc : one 320 MHz core clock, port delays
# =============================================================================

set clock_period  3125
set uncertainty   50
set input_max     [expr {$clock_period * 0.30}]
set output_max    [expr {$clock_period * 0.30}]

# Hold across a port is shared by the two units. The driving unit must not change
# an output earlier than 40 ps after the reference clock edge, and the receiving
# unit pads its inputs for the rest of the uncertainty and its registers' hold time.
set input_min     40
set output_min    [expr {$uncertainty - $input_min}]

create_clock -name core_clock -period $clock_period [get_ports clk_i]
set_clock_uncertainty $uncertainty [get_clocks core_clock]

# =============================================================================
# Reference register
# =============================================================================

# A unit's inputs are launched, and its outputs captured, by registers of the
# neighbouring units, which sit on the same balanced clock tree. Every port delay
# is therefore taken from the clock arrival at one register of the unit itself,
# so that each corner sees that corner's insertion delay once the clock is
# propagated. The register is the first clock pin in name order, because any
# balanced sink stands for the tree and a fixed order keeps the same pin through
# the flow's SDC rewrites.
set reference_pin  ""
set reference_name ""
foreach pin [all_registers -edge_triggered -clock_pins] {
  set name [get_full_name $pin]
  if {$reference_pin eq "" || [string compare $name $reference_name] < 0} {
    set reference_pin  $pin
    set reference_name $name
  }
}
if {$reference_pin eq ""} {
  error "constraints.sdc: no register clock pin to reference the port delays to"
}

# =============================================================================
# Split path budgets
# =============================================================================

# A layout piece has ports where its unit has none, and a register-to-register
# path of the unit that crosses such a port is split in two. Each side gets the
# external delay that leaves it its own part of the period, so that the two
# parts of the path add up to the period less the uncertainty. The key is the
# piece, UNIT.rest for a unit with submodules cut out, and each row gives a port
# pattern, input or output, and the maximum external delay in ps.
set budgets [dict create]
set usable  [expr {$clock_period - $uncertainty}]

proc split_budget {piece pattern direction delay} {
  global budgets
  dict lappend budgets $piece $pattern $direction $delay
}

# Tree level: the compare result leaves on next_position_o and, two levels down,
# becomes read_addr_i at the node bank address, and position_i at a register one
# level down. The bank address part is the address path of the placed level, 252 ps
# from read_addr_i to the macro address pin at WC (make pnr-unit
# UNIT=sgb_tree_level PNR_STAGE=place), plus the macro's 50 ps setup, rounded up to
# 350 ps. The two inputs take the rest of the period.
# feature_i and missing_i come from the tree array's feature registers and keep
# the delay of a unit port. Between the levels the lane passes next_position on
# to both with no logic (21 ps of buffers after synthesis), and that wiring gets
# twice its delay plus the wire allowance below, so the level's compare keeps the
# period less both.
set level_address 350
set lane_wiring   100
split_budget sgb_tree_level     next_position_o    output [expr {$level_address + $lane_wiring}]
split_budget sgb_tree_level     read_addr_i        input  [expr {$usable - $level_address}]
split_budget sgb_tree_level     position_i         input  [expr {$usable - $level_address}]
split_budget sgb_tree_lane.rest next_position      input  [expr {$usable - $level_address - $lane_wiring}]
split_budget sgb_tree_lane.rest eval_addr          output $level_address
split_budget sgb_tree_lane.rest g_level_*_position output $level_address

# Every other split path is shared by the delays of its parts, measured by
# OpenSTA at WC on the netlists of make synth-unit UNIT=piece SYNTH_LANES=4
# SYNTH_INSTRUMENTS=256 (each from a register, a macro or a port of the unit,
# whose 30 % is counted as it stands). A part that is short beside the rest of
# its path gets twice its delay plus 50 ps and is rounded up to 25 ps, and the
# longest part keeps the rest. Twice covers what placement and its buffering
# added to the short paths of the level piece (make pnr-unit UNIT=sgb_tree_level
# after placement, read_addr_i to the bank address 139 to 303 ps and
# writeback_code_i to the bank data 188 to 389 ps, setup included), and the
# 50 ps is for the wire across the cut. Where that would leave the longest part less than 1.5
# times its delay, every part gets the same multiple of its own. A cut port that
# meets only a register or a macro pin on the other side keeps the delay of a
# unit port, unless that leaves the logic behind it less than 1.5 times its
# delay or the port is the start of a path through a further cut. Each row
# gives the time by which the signal must cross the cut, then the parts.
# A row marked placed was set again where a piece missed on the cut: its parts
# are the data delays and the clock skew of both sides on the routed layouts of
# make pnr-unit at WC with extracted parasitics, shared by the same rules.

# Tree array, evaluation queue and queue storage
split_budget sgb_eval_queue.rest head_valid_o       output 2200 ;# by 875: queue 428, then array 140 to head_pop
split_budget sgb_eval_queue.rest head_after_token_o output 2175 ;# by 900: queue 457, then array 142 to head_pop
split_budget sgb_eval_queue.rest token_valid_o      output 2225 ;# by 850: queue 418, then array 142 to head_pop
split_budget sgb_eval_queue.rest head_pop_i         input  1200 ;# by 1200: array 142 after the queue head, then queue 504 to the stored word
split_budget sgb_eval_queue.rest token_pop_i        input  2550 ;# by 2550: array 31 after the queue head, queue 232
split_budget sgb_eval_queue.rest busy_o             output 1150 ;# by 1925: queue 302, array 71 to busy_o
split_budget sgb_eval_queue.rest ram_write          output  600 ;# by 2475: queue 216 after head_pop_i, RAM 268 to the word enables
split_budget sgb_eval_queue.rest ram_read           output  550 ;# by 2525: queue 189 after head_pop_i, RAM 247 to the read register enables
split_budget sgb_tree_array.rest head_valid        input   875 ;# by 875: queue 428, then array 140 to head_pop
split_budget sgb_tree_array.rest head_after_token  input   900 ;# by 900: queue 457, then array 142 to head_pop
split_budget sgb_tree_array.rest queue_token_valid input   850 ;# by 850: queue 418, then array 142 to head_pop
split_budget sgb_tree_array.rest head_pop          output 1875 ;# by 1200: array 142 after the queue head, then queue 504 to the stored word
split_budget sgb_tree_array.rest token_pop         output  525 ;# by 2550: array 31 after the queue head, queue 232
split_budget sgb_tree_array.rest queue_busy        input  1925 ;# by 1925: queue 302, array 71 to busy_o
split_budget sgb_tree_array.rest maint_lane_req    output  600 ;# by 2475: array 585 after node_req_i, level 272
split_budget sgb_tree_array.rest maint_we          output  450 ;# by 2625: array 507 after node_req_i, level 190
split_budget sgb_tree_array.rest maint_writeback   output  750 ;# by 2325: array 475 after node_req_i, level 344
split_budget sgb_tree_array.rest maint_slot        output  750 ;# by 2325: array 640 after node_req_i, level 338
split_budget sgb_tree_array.rest maint_level       output  750 ;# by 2325: array 640 after node_req_i, level 340
split_budget sgb_tree_array.rest maint_addr        output  400 ;# by 2675: array 642 after node_req_i, level 169
split_budget sgb_tree_array.rest maint_wdata       output  450 ;# by 2625: array 796 after node_req_i, level 190
split_budget sgb_tree_array.rest maint_flip        output  450 ;# by 2625: array 879 after node_req_i, level 188
split_budget sgb_tree_array.rest writeback_load    output  600 ;# by 2475: array 568 after node_req_i, lane 268
split_budget sgb_tree_array.rest eval_ce           input  1625 ;# by 1625: level 895 from the bank, array 598, lane 199 (shared 1.78 times each)
split_budget sgb_tree_array.rest eval_ue           input  1625 ;# by 1625: level 917 from the bank, array 610, lane 199 (shared 1.78 times each)
split_budget sgb_tree_array.rest writeback_eval    output  350 ;# by 2725: array 610 after eval_ue, lane 199
split_budget sgb_tree_array.rest eval_fault_level  output  725 ;# by 2350: array 396 after eval_ce, lane 251
split_budget sgb_ram_1r1w we_i    input  2475 ;# by 2475: queue 216 after head_pop_i, RAM 268 to the word enables
split_budget sgb_ram_1r1w re_i    input  2525 ;# by 2525: queue 189 after head_pop_i, RAM 247 to the read register enables
split_budget sgb_ram_1r1w waddr_i input  2475 ;# by 2475: error manager 488, RAM 273 (the queue drives it from a register)

# Tree lane and level
split_budget sgb_tree_lane.rest maint_req_i       input  2475 ;# by 2475: array 585 after node_req_i, level 272
split_budget sgb_tree_lane.rest maint_we_i        input  2625 ;# by 2625: array 507 after node_req_i, level 190
split_budget sgb_tree_lane.rest maint_writeback_i input  2325 ;# by 2325: array 475 after node_req_i, level 344
split_budget sgb_tree_lane.rest maint_slot_i      input  2325 ;# by 2325: array 640 after node_req_i, level 338
split_budget sgb_tree_lane.rest maint_level_i     input  2325 ;# by 2325: array 640 after node_req_i, level 340
split_budget sgb_tree_lane.rest writeback_load_i  input  2475 ;# by 2475: array 568 after node_req_i, lane 268
split_budget sgb_tree_lane.rest writeback_eval_i  input  2725 ;# by 2725: array 610 after eval_ue, lane 199
split_budget sgb_tree_lane.rest writeback_level_i input  2350 ;# by 2350: array 396 after eval_ce, lane 251
split_budget sgb_tree_lane.rest bank_rdata        input   700 ;# by 700: level 314 from the bank, lane 701 to the maintenance read
split_budget sgb_tree_lane.rest eval_corrected    input  2750 ;# by 2750: level 927 from the bank, lane 136
split_budget sgb_tree_lane.rest writeback_code    output  450 ;# by 2625: lane 484 from the write-back register, level 188 to the bank data
split_budget sgb_tree_level maint_req_i       input  2475 ;# by 2475: array 585 after node_req_i, level 272
split_budget sgb_tree_level maint_we_i        input  2625 ;# by 2625: array 507 after node_req_i, level 190
split_budget sgb_tree_level maint_writeback_i input  2325 ;# by 2325: array 475 after node_req_i, level 344
split_budget sgb_tree_level maint_slot_i      input  2325 ;# by 2325: array 640 after node_req_i, level 338
split_budget sgb_tree_level maint_level_i     input  2325 ;# by 2325: array 640 after node_req_i, level 340
split_budget sgb_tree_level maint_addr_i      input  2675 ;# by 2675: array 642 after node_req_i, level 169
split_budget sgb_tree_level maint_wdata_i     input  2625 ;# by 2625: array 796 after node_req_i, level 190
split_budget sgb_tree_level maint_flip_i      input  2625 ;# by 2625: array 879 after node_req_i, level 188
split_budget sgb_tree_level eval_ce_o         output 1450 ;# by 1625: level 895 from the bank, array 598, lane 199 (shared 1.78 times each)
split_budget sgb_tree_level eval_ue_o         output 1450 ;# by 1625: level 917 from the bank, array 610, lane 199 (shared 1.78 times each)
split_budget sgb_tree_level bank_rdata_o      output 2375 ;# by 700: level 314 from the bank, lane 701 to the maintenance read
split_budget sgb_tree_level eval_corrected_o  output  325 ;# by 2750: level 927 from the bank, lane 136
split_budget sgb_tree_level writeback_code_i  input  2625 ;# by 2625: lane 484 from the write-back register, level 188 to the bank data

# Error manager
split_budget sgb_error_mgr.rest bank_write     output  600 ;# by 2475: error manager 484, RAM 268
split_budget sgb_error_mgr.rest bank_write_row output  600 ;# by 2475: error manager 488, RAM 273 (the queue drives it from a register)
split_budget sgb_error_mgr.rest bank_read      output  550 ;# by 2525: error manager 557 after reg_req_i, RAM 247

# Feature unit
split_budget sgb_feature_unit.rest stage_q                   output  625 ;# by 2450: unit 301, then results 287 from copy_i, update 241 or FMA 30 to a register
split_budget sgb_feature_unit.rest front_same_q              output 2825 ;# by 250: register 93, then update 297 to lane_word_o
split_budget sgb_feature_unit.rest front_ctx_q               output 2825 ;# by 250: register 99, then update 86 to lane_word_o
split_budget sgb_feature_unit.rest front_value_q             output 2825 ;# by 250: register 99, lane 1,648
split_budget sgb_feature_unit.rest front_coef_q              output 2825 ;# by 250: register 99, FMA 1,613
split_budget sgb_feature_unit.rest g_lane_*_u_lane_program_i output 2575 ;# by 500: unit 360, lane 1,807 (shared 1.42 times each)
split_budget sgb_feature_unit.rest g_product_*_u_mul_a_i     output 1475 ;# by 1600: tables 684, unit 287, multiplier 885 (shared 1.66 times each)
split_budget sgb_feature_unit.rest update_ctrl               input  1125 ;# by 1125: tables 684 from the program RAM, then unit 287 and multiplier 885
split_budget sgb_feature_unit.rest update_coef               input  1500 ;# by 1500: tables 813, multiplier 839 (shared 1.86 times each)
split_budget sgb_feature_unit.rest use_tables                output 1675 ;# by 1400: unit 243 after rsp_valid_i, tables 854 (shared 1.95 times each)
split_budget sgb_feature_unit.rest use_ue                    input  1975 ;# by 1975: tables 290 after use_i, unit 171
split_budget sgb_feature_unit.rest table_bad                 input  2650 ;# by 2650: tables 386, unit 176
split_budget sgb_feature_tables update_ctrl_o output 1950 ;# by 1125: tables 684 from the program RAM, then unit 287 and multiplier 885
split_budget sgb_feature_tables update_coef_o output 1575 ;# by 1500: tables 813, multiplier 839 (shared 1.86 times each)
split_budget sgb_feature_tables use_i         input  1400 ;# by 1400: unit 243 after rsp_valid_i, tables 854 (shared 1.95 times each)
split_budget sgb_feature_tables use_ue_o      output 1100 ;# by 1975: tables 290 after use_i, unit 171
split_budget sgb_feature_tables bad_o         output  425 ;# by 2650: tables 386, unit 176
# take_item keeps the 30 % of a unit port toward the tables and the multipliers,
# which take it at a register, so the stage copies of the update get the rest.
split_budget sgb_feature_update.rest stage_i             input    2450 ;# by 2450: unit 301, then results 287 from copy_i, update 241 or FMA 30 to a register
split_budget sgb_feature_update.rest take_i              input  2137.5 ;# by 2137.5: unit port 937.5, unit 243 after row_ready, update 30 to the stage copies
split_budget sgb_feature_update.rest same_i              input     250 ;# by 250: register 93, then update 297 to lane_word_o
split_budget sgb_feature_update.rest ctx_i               input     250 ;# by 250: register 99, then update 86 to lane_word_o
split_budget sgb_feature_update.rest value_i             input     250 ;# by 250: register 99, lane 1,648
split_budget sgb_feature_update.rest before_q            output   2800 ;# by 275: register 109, FMA 1,699
split_budget sgb_feature_update.rest blend               input     250 ;# by 250: register 98, then update 195 to lane_word_o
split_budget sgb_feature_update.rest lane_word_o         output   2375 ;# by 700: update 483 from back_keep_q, or 376 from a stage copy, lane 1,673 (shared 1.43 times each)
split_budget sgb_feature_update.rest lane_word_missing_o output    600 ;# by 2475: update 589, lane 265
split_budget sgb_fp_mul_bf16 a_i input  1600 ;# by 1600: tables 684, unit 287, multiplier 885 (shared 1.66 times each)
split_budget sgb_fp_mul_bf16 b_i input  1500 ;# by 1500: tables 813, multiplier 839 (shared 1.86 times each)
split_budget sgb_fp_fma_bf16 valid_i  input  2450 ;# by 2450: unit 301, then results 287 from copy_i, update 241 or FMA 30 to a register
split_budget sgb_fp_fma_bf16 a_i      input   250 ;# by 250: register 99, FMA 1,613
split_budget sgb_fp_fma_bf16 b_i      input   275 ;# by 275: register 109, FMA 1,699
split_budget sgb_fp_fma_bf16 result_o output 2825 ;# by 250: register 98, then update 195 to lane_word_o
split_budget sgb_feature_lane field_i        input   250 ;# by 250: register 99, lane 1,648
split_budget sgb_feature_lane word_i         input   700 ;# by 700: update 483 from back_keep_q, or 376 from a stage copy, lane 1,673 (shared 1.43 times each)
split_budget sgb_feature_lane word_missing_i input  2475 ;# by 2475: update 589, lane 265
split_budget sgb_feature_lane program_i      input   500 ;# by 500: unit 360, lane 1,807 (shared 1.42 times each)
split_budget sgb_feature_lane value_o        output  275 ;# by 2800: lane 873, results 106
split_budget sgb_feature_results load_i       input  2450 ;# by 2450: unit 301, then results 287 from copy_i, update 241 or FMA 30 to a register
split_budget sgb_feature_results copy_i       input  2450 ;# by 2450: unit 301, then results 287 from copy_i, update 241 or FMA 30 to a register
split_budget sgb_feature_results lane_value_i input  2800 ;# by 2800: lane 873, results 106

# Field extractor

# The field lanes read the low 14 of the 18 bits of each field's plan entry
# (frac, kind, byte order, size and start). The other bits stay in the extractor.
set plan_lane_bits {}
for {set field 0} {$field < 16} {incr field} {
  for {set bit 0} {$bit < 14} {incr bit} {
    lappend plan_lane_bits "plan\[[expr {18 * $field + $bit}]\]"
  }
}

split_budget sgb_field_extractor.rest $plan_lane_bits output 1700 ;# by 1375: extractor 943, lane 1,170 from start_i (shared 1.46 times each)
split_budget sgb_field_extractor.rest lane_raw        input  2350 ;# by 2350: lane 441 after start_i, extractor 328
split_budget sgb_field_extractor.rest launch          output  200 ;# by 2875: extractor 1,741, lane 67 to a register
split_budget sgb_field_extractor.rest lane_value      input  1950 ;# by 1950: lane 290, extractor 60 to fld_o
split_budget sgb_field_lane start_i      input  1375 ;# by 1375: extractor 943, lane 1,170 from start_i (shared 1.46 times each)
split_budget sgb_field_lane size8_i      input  1375 ;# by 1375: extractor 943, lane 1,170 from start_i (shared 1.46 times each)
split_budget sgb_field_lane big_endian_i input  1375 ;# by 1375: extractor 943, lane 1,170 from start_i (shared 1.46 times each)
split_budget sgb_field_lane kind_i       input  1375 ;# by 1375: extractor 943, lane 1,170 from start_i (shared 1.46 times each)
split_budget sgb_field_lane raw_o        output  725 ;# by 2350: lane 441 after start_i, extractor 328
split_budget sgb_field_lane launch_i     input  2875 ;# by 2875: extractor 1,741, lane 67 to a register
split_budget sgb_field_lane value_o      output 1125 ;# by 1950: lane 290, extractor 60 to fld_o

# Context manager
split_budget sgb_context_mgr.rest probe              output 1900 ;# by 1175: manager 896 from the map RAM, ring 647, manager 793 (shared 1.32 times each)
split_budget sgb_context_mgr.rest probe_slot         output 2750 ;# by 325: register 137, then ring 218
split_budget sgb_context_mgr.rest newest_spec        input  2025 ;# by 2025: ring 647 after probe_i, manager 793 to the map RAM
split_budget sgb_context_mgr.rest newest_com         input  2150 ;# by 2150: ring 640 after probe_i, manager 587
split_budget sgb_context_mgr.rest older_com          input  2150 ;# by 2150: ring 609 after probe_i, manager 578
split_budget sgb_context_mgr.rest alloc              output  725 ;# by 2350: manager 171 after newest_spec, ring 383
split_budget sgb_context_mgr.rest ring_full          input  1575 ;# by 1575: ring 781, manager 736
split_budget sgb_context_mgr.rest ring_drained       input  1575 ;# by 1575: ring 727, manager 696
split_budget sgb_context_mgr.rest state_write_grant  output 1050 ;# by 2025: manager 736 after wb_i, ring 300, manager 395 (shared 1.49 times each)
split_budget sgb_context_mgr.rest tokens_done        input   300 ;# by 300: register 119, then manager 772 to state_write_grant
split_budget sgb_context_mgr.rest drain_fault        input  2475 ;# by 2475: ring 300 after state_write_grant_i, manager 395
split_budget sgb_context_mgr.rest drain_ce_count     input  2475 ;# by 2475: ring 1,057, manager 259
split_budget sgb_context_mgr.rest drain_ue_count     input  2475 ;# by 2475: ring 1,083, manager 240
split_budget sgb_context_mgr.rest host_clear_done    input  2900 ;# by 2900: ring 85 after state_write_grant_i, manager 53
split_budget sgb_context_mgr.rest drain_done         input  2400 ;# by 2400: ring 152 after state_write_grant_i, manager 166 (placed)
split_budget sgb_context_mgr.rest epoch_partition    output 2700 ;# by 375: manager 159, then ring 315 to epoch_o
split_budget sgb_context_mgr.rest epoch              input  1075 ;# by 1075: ring 315 after epoch_partition_i, manager 422
split_budget sgb_context_mgr.rest init_done          output 2575 ;# by 500: manager 213, ring 21 to token_ready_o
split_budget sgb_context_mgr.rest alloc_clear        output 2650 ;# by 425: manager 182, ring 186
split_budget sgb_context_mgr.rest alloc_lost         output  425 ;# by 2650: manager 943, ring 180
split_budget sgb_context_mgr.rest alloc_pkt_id       output  300 ;# by 2775: manager 267, ring 121
split_budget sgb_context_mgr.rest scb_read           output 1750 ;# by 1325: manager 158 after rsp_ready_i, ring 529
split_budget sgb_context_mgr.rest scb_ctx            input  2250 ;# by 2250: ring 731, manager 387
split_budget sgb_context_mgr.rest scb_poison         input  2125 ;# by 2125: ring 676, manager 439
split_budget sgb_context_mgr.rest scb_ce             input  1975 ;# by 1975: ring 882, manager 521
split_budget sgb_context_mgr.rest scb_ue             input  1975 ;# by 1975: ring 818, manager 522
split_budget sgb_context_mgr.rest scb_read_ce_count  input  2500 ;# by 2500: ring 1,257, manager 258
split_budget sgb_context_mgr.rest scb_read_ue_count  input  2525 ;# by 2525: ring 1,318, manager 239
split_budget sgb_context_mgr.rest state_write_index  input  2250 ;# by 2250: ring 756, manager 379
split_budget sgb_context_mgr.rest state_write_ctx    input  1700 ;# by 1700: ring 1,368, manager 1,108 (placed, shared 1.24 times each)
split_budget sgb_context_mgr.rest state_write_poison input  2325 ;# by 2325: ring 659, manager 345
split_budget sgb_context_mgr.rest ring_busy          input  2025 ;# by 2025: ring 721, manager 28 to busy_o
split_budget sgb_context_ring probe_i              input  1175 ;# by 1175: manager 896 from the map RAM, ring 647, manager 793 (shared 1.32 times each)
split_budget sgb_context_ring probe_slot_i         input   325 ;# by 325: register 137, then ring 218
split_budget sgb_context_ring newest_spec_o        output 1050 ;# by 2025: ring 647 after probe_i, manager 793 to the map RAM
split_budget sgb_context_ring newest_com_o         output  925 ;# by 2150: ring 640 after probe_i, manager 587
split_budget sgb_context_ring older_com_o          output  925 ;# by 2150: ring 609 after probe_i, manager 578
split_budget sgb_context_ring alloc_i              input  2350 ;# by 2350: manager 171 after newest_spec, ring 383
split_budget sgb_context_ring full_o               output 1500 ;# by 1575: ring 781, manager 736
split_budget sgb_context_ring drained_o            output 1500 ;# by 1575: ring 727, manager 696
split_budget sgb_context_ring state_write_grant_i  input  2025 ;# by 2025: manager 736 after wb_i, ring 300, manager 395 (shared 1.49 times each)
split_budget sgb_context_ring tokens_done_o        output 2775 ;# by 300: register 119, then manager 772 to state_write_grant
split_budget sgb_context_ring drain_fault_o        output  600 ;# by 2475: ring 300 after state_write_grant_i, manager 395
split_budget sgb_context_ring drain_ce_count_o     output  600 ;# by 2475: ring 1,057, manager 259
split_budget sgb_context_ring drain_ue_count_o     output  600 ;# by 2475: ring 1,083, manager 240
split_budget sgb_context_ring host_clear_done_o    output  175 ;# by 2900: ring 85 after state_write_grant_i, manager 53
split_budget sgb_context_ring drain_done_o         output  675 ;# by 2400: ring 152 after state_write_grant_i, manager 166 (placed)
split_budget sgb_context_ring epoch_partition_i    input   375 ;# by 375: manager 159, then ring 315 to epoch_o
split_budget sgb_context_ring epoch_o              output 2000 ;# by 1075: ring 315 after epoch_partition_i, manager 422
split_budget sgb_context_ring init_done_i          input   500 ;# by 500: manager 213, ring 21 to token_ready_o
split_budget sgb_context_ring alloc_clear_i        input   425 ;# by 425: manager 182, ring 186
split_budget sgb_context_ring alloc_lost_i         input  2650 ;# by 2650: manager 943, ring 180
split_budget sgb_context_ring alloc_pkt_id_i       input  2775 ;# by 2775: manager 267, ring 121
split_budget sgb_context_ring read_i               input  1325 ;# by 1325: manager 158 after rsp_ready_i, ring 529
split_budget sgb_context_ring read_ctx_o           output  825 ;# by 2250: ring 731, manager 387
split_budget sgb_context_ring read_poison_o        output  950 ;# by 2125: ring 676, manager 439
split_budget sgb_context_ring read_ce_o            output 1100 ;# by 1975: ring 882, manager 521
split_budget sgb_context_ring read_ue_o            output 1100 ;# by 1975: ring 818, manager 522
split_budget sgb_context_ring read_ce_count_o      output  575 ;# by 2500: ring 1,257, manager 258
split_budget sgb_context_ring read_ue_count_o      output  550 ;# by 2525: ring 1,318, manager 239
split_budget sgb_context_ring state_write_index_o  output  825 ;# by 2250: ring 756, manager 379
split_budget sgb_context_ring state_write_ctx_o    output 1375 ;# by 1700: ring 1,368, manager 1,108 (placed, shared 1.24 times each)
split_budget sgb_context_ring state_write_poison_o output  750 ;# by 2325: ring 659, manager 345
split_budget sgb_context_ring busy_o               output 1050 ;# by 2025: ring 721, manager 28 to busy_o

# =============================================================================
# Port delays
# =============================================================================

# A unit's rst_ni is the block's synchronized reset, released at a clock edge, so
# it is timed like data and its recovery and removal are checked.
set_input_delay  -clock core_clock -reference_pin $reference_pin -max $input_max  [all_inputs -no_clocks]
set_input_delay  -clock core_clock -reference_pin $reference_pin -min $input_min  [all_inputs -no_clocks]
set_output_delay -clock core_clock -reference_pin $reference_pin -max $output_max [all_outputs]
set_output_delay -clock core_clock -reference_pin $reference_pin -min $output_min [all_outputs]

set piece [current_design]
if {[info exists ::env(SGB_CUT)] && [string trim $::env(SGB_CUT)] ne ""} {
  append piece .rest
}
if {[dict exists $budgets $piece]} {
  foreach {pattern direction delay} [dict get $budgets $piece] {
    set ports [get_ports $pattern]
    if {[llength $ports] == 0} {
      error "constraints.sdc: no port $pattern in $piece"
    }
    if {$direction eq "input"} {
      set_input_delay -clock core_clock -reference_pin $reference_pin -max $delay $ports
    } else {
      set_output_delay -clock core_clock -reference_pin $reference_pin -max $delay $ports
    }
  }
}

# The top's asynchronous reset enters the reset synchronizer, whose release alone is timed
if {[current_design] eq "sgb_top"} {
  set_false_path -from [get_ports rst_ni]
}
