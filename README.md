# Sutherlin-GBDT

Sutherlin-GBDT is a decision-tree signal engine for one 10GbE market-data feed, written in
SystemVerilog for one 320 MHz clock on ASAP7. It parses Ethernet, IPv4, UDP and the project's
own binary message format from 64-bit AXI4-Stream beats, keeps 16 FP32 state words and 64
features for each of 1,024 instruments, scores a 128-tree depth-6 gradient-boosted ensemble in
IEEE 754 single precision, and sends signal, confirm and retract records on a 64-bit
AXI4-Stream. A packet is speculative until its last beat, and a signal whose frame fails its
check is retracted. The host configures the block over 32-bit AXI4-Lite.

## Block diagram

```
 s_axis ─► ingress ─► ingress ─► message ─► field ──────► feature ─► eval  ─► tree  ─► leaf and  ─► decision ─► m_axis
 (MAC)     parser     buffer     framer     extractor     unit       queue    array    reduction    unit
                                   │            │           ▲  │                ▲         ▲            ▲
                                   │            └─► context manager             └── model store ───────┘
                                   │                (symbol table, state RAM,
                                   │                 speculative context buffer)
                                   └── packet-end token ───────────────────────────────────────────────► confirm / retract
 s_axil ─► register file ── configuration, commands, counters ──► every unit     error manager ─► irq_o
```

## Features

- Ethernet II with an optional 802.1Q tag, IPv4 (header checksum, no fragments, total length
  up to 1,500 bytes), UDP, and a 16-entry destination address and port filter.
- Messages of 16 to 64 bytes at any byte offset, sequence tracking for 16 partitions with
  duplicate, partial duplicate and gap handling.
- 16 message types of 16 fields, 32- and 64-bit fixed point converted to FP32 with round to
  nearest even, raw FP32 fields, per-field byte order, and a marker field that starts the
  update and the evaluation early.
- 16,384-entry symbol table and 16 FP32 state words per instrument in SECDED-protected RAM,
  with speculative updates committed at a good frame end and discarded at a failed one.
- 64 programmable features (copy, delta, minimum, maximum, imbalance, EWMA by FMA with BF16
  coefficients), and missing-value propagation for stale instruments.
- 128 trees of depth 6 on 16 lanes (4 in the reduced configuration), FP32 thresholds in IEEE
  754 total order, default directions for missing and NaN features, and a fixed-order FP32
  reduction that keeps the IEEE flags.
- Per-instrument thresholds, a 32-record output FIFO with reservations for confirm and retract.
- Two model slots with CRC-32 verification, activation between packets and revert.
- SECDED on the arrays, background scrub, error injection, a 64-entry fault queue and an
  interrupt.

## Repository

| Folder | Content |
|---|---|
| rtl/ | RTL, one folder per group of units, `sgb.f` file list |
| dv/ | unit testbenches (dv/unit), top-level testbench (dv/tb), Python reference model (dv/model), test list (dv/tests), mutants (dv/mutants), proof harnesses (dv/formal), coverage goals and exclusions (dv/coverage), gate-level testbench (dv/gls) |
| doc/ | interface specification, design review, test plan, known issues |
| model/ | Murphi models of the context protocol |
| syn/ | elaboration checks, flow configuration and constraints, synthesis, timing and place-and-route scripts (`make synth`, `make synth-unit`, `make pnr`) |
| sw/include/ | C register header |

## Build and test

The test command is:

```
make lint elab formal coverage
```

`.ci/run` runs it and, beside it, make test-unit and make mutants-ci.

It needs Verilator 5.052 with verilator_coverage, slang, Yosys with read_slang, SymbiYosys
with yosys-abc, yosys-smtbmc, bitwuzla and yices, and Python 3.11 with softfloatpy and scapy
(`.ci/run` installs the Python packages). make synth, make pnr and make gls also need the
OpenROAD flow scripts, named by FLOW_HOME, and make gls needs Icarus Verilog. The targets are
given in the following table.

| Target | What it does | In CI |
|---|---|---|
| make lint | Verilator -Wall and slang on both configurations | yes |
| make elab | Yosys elaboration of both configurations: no latch, loop, undriven or multiply driven net | yes |
| make test | the unit tests and the top-level tests on their recorded seeds | through make coverage |
| make coverage | every test of make test again with line, branch and cover-property coverage, and the check of the goals in the test plan | yes |
| make formal | SymbiYosys proofs of the property modules in dv/formal, most of them at reduced sizes, the cover tasks of the fault queue, map, context manager and leaf unit token harnesses, and the same properties in Verilator | yes |
| make mutants-ci | the deliberate test bugs of dv/mutants against the tests that must catch them, for the units listed in dv/mutants/ci_units.txt (at present all, so make mutants runs the same rows) | yes |
| make synth | synthesis of the full instance (16 lanes, 1,024 instruments) by the OpenROAD flow, then OpenSTA at the slow corner and a report by unit, failing on a negative worst setup slack | no |
| make synth-unit UNIT=name | the same for one unit alone at full size, its ports timed by the same SDC | no |
| make pnr | the OpenROAD flow to routing and the final report, unit by unit at reduced size (4 lanes, 256 instruments), from the one config and SDC in syn/, checked at the slow and fast corners, with every port delay referenced to the clock pin of one register of the unit and every path that a cut splits given its own part of the period (Port delays and split paths, below); the tree array, feature unit, field extractor, context manager and error manager are laid out in pieces (below), and the results are in the Layout table; make pnr-unit UNIT=name lays out one unit or piece, and PNR_STAGE=cts stops it after the clock tree | no |
| make gls | the reduced-size netlist of make synth with its modules kept and its standard cells modelled from their Liberty functions (primitives in Icarus, and in Verilator assignments and flops written in place, with the largest units verilated apart as libraries), in Icarus from unknown state and in Verilator with test_basic, each step under a memory limit that it reports with its peak; make gls-part GLS_PART=name runs one unit's module tree alone in both simulators (results below) | no |
| make model | the two Murphi models of the context protocol (Debian package rumur) | no |

The whole block is far past 40,000 cells even at reduced size, so make pnr takes each unit on
its own. A layout of about 60,000 cells needs about 18 GB, so a unit above that size at reduced
size is laid out in pieces. A piece named after a module is that module alone, and a piece
named UNIT.rest is the unit with every instance of some of its modules cut out during synthesis
by syn/cut.tcl. A net that fed a cut instance leaves the piece on an output port, and a net that
one drove enters on an input port, so both are timed by the port delays of the SDC. The flow
does not rebuild a piece when only its list of cut modules changes, so its build folder must be
removed first. The pieces are given in the following table.

| Unit | Pieces in make pnr |
|---|---|
| sgb_tree_array | sgb_tree_level (the deepest node level), sgb_tree_lane.rest (the lane without its six levels), sgb_eval_queue.rest (the evaluation queue without its storage), sgb_ram_1r1w (that storage, 4 words of 2,190 bits), sgb_tree_array.rest (issue, maintenance and faults) |
| sgb_feature_unit | sgb_feature_lane, sgb_fp_fma_bf16, sgb_fp_mul_bf16, sgb_feature_tables, sgb_feature_update.rest (the state word update and write-back without its 16 FMAs), sgb_feature_results (the four feature registers of one lane), sgb_feature_unit.rest (intake, item registers, the operand select of the multipliers and the evaluation output, without its 16 lanes, 16 multipliers, program tables, update and 16 feature register groups) |
| sgb_field_extractor | sgb_field_lane, sgb_field_extractor.rest (the extractor without its 16 field lanes) |
| sgb_context_mgr | sgb_context_ring, sgb_context_mgr.rest (the manager without its ring) |
| sgb_error_mgr | sgb_error_mgr.rest (acceptance, write stage, read side, counters and register window, without the 16 fault queue banks), the banks as sgb_ram_1r1w (4 words of 72 bits, the same module as the evaluation queue's storage, whose wider piece stands for them) |

Every simulation starts from random initial state on a fixed seed (the seed lists are
named in the test plan). `.ci/run` starts make coverage at once, beside lint, elaboration and
the proofs, because the top-level builds and the longest simulations set the length of the run.
At eight jobs the full_lanes build, which test_scrub_full_rate waits for, runs three compiler
jobs and the other two builds two each. The plain unit tests and then the CI mutants run at a lower priority on the cores left idle,
and the mutants' equivalence proofs start before their tests. make formal runs three of its
proofs, cover tasks and simulations at a time, the longest first. Verilator builds go through
ccache (Debian package ccache), so a mutant build recompiles only what its fault changes, and
the harness builds of make formal compile the Verilator run-time library once. The last run of `.ci/run` on a clean clone, at revision 60c386f with JOBS=8 on the otherwise idle 8-core machine, passed in 1,524 s: lint, elaboration, 15 unit tests, 239 coverage runs (the 224 top-level runs and the unit tests, all passing), all eleven proofs, the four cover runs and eleven Verilator runs of make formal (the context manager and fault queue proofs are reported as unbounded, and the two token credit harnesses are unbounded proofs by k-induction at depth 2, which a run of make formal alone reported; a cover run is reported as reached, not as a proof; 659 s) and 41 of 41 mutant rows (38 caught, M06 and M12 proved equivalent, M09 waived; done 408 s after the start). The run before, at revision ae65ff5 with JOBS=3 beside a layout, passed in 3,664 s. The run at revision ef5d93f on the idle machine with one job per core took 655 s. The coverage report passed with line coverage 99.9%, branch coverage 99.4% and all 174 required cover points of the test plan hit, six of them RTL cover properties, and 31 of 31 RTL cover properties in all (Test Plan, section 3.4). The two Murphi models passed in their latest run of make model, on two threads beside other work (load average about 12): the message model explored 10,864,140 states in 185 s and the pipeline model 4,660,419 states in 254 s (the same states in 102 s and 142 s in an earlier run).

## Port delays and split paths

The SDC gives every input and output of a unit or piece 30 % of the period as its maximum
delay, with 50 ps of clock uncertainty for setup and hold. Hold across a port is shared by
the two units. An output has a minimum delay of 10 ps, so the driving unit must hold it for
40 ps after the edge. An input has a minimum delay of 40 ps, which leaves the receiving unit
to pad its own paths for the rest of the 50 ps and its registers' hold time. The two minimum
delays add up to the uncertainty, and the two units of a joined path make no assumption of
each other that neither checks. A register and one gate give about 34 ps at BC (the two-unit
case of the design review, D28), so the driving side pads a few ps on such an output and most
of the padding falls on the receiving side.
A unit's rst_ni is the block's synchronized reset and is timed like a data input, so the
layouts check its recovery and removal at both corners. Only sgb_top's rst_ni, which enters
the reset synchronizer, is a false path. make synth times data pins only, because before
placement the reset nets are not buffered. The delays
are referenced to the clock pin of one register of the unit itself (set_input_delay and
set_output_delay with -reference_pin, the first register clock pin in name order), so that
after the clock tree each corner times a port against that corner's own insertion delay, as
the neighbouring unit's register would be clocked in the chip. The flow's SDC rewrites keep
the reference pin, and the SDC holds no measured latency.

A cut splits every register-to-register path of its unit that crosses it. Each piece times
its side of such a path to the cut with the budget of its own part, given by piece and port
in the split path section of syn/constraints.sdc, so that the parts add up to the period
less the uncertainty (3,075 ps). The parts are shared by the delays that OpenSTA measured at
the slow corner on the netlists of make synth-unit at reduced size. A short part gets twice
its delay plus 50 ps, and the longest part keeps the rest. Where that would leave the
longest part less than 1.5 times its delay, every part gets the same multiple of its own.
Where a piece missed on a cut port, the rows of that path were set again by the same rules
from the delays and clock skew of both sides on their routed layouts at WC (rows marked
placed in the SDC; so far the context ring's drain_done_o and state_write_ctx_o).
A connection made by an expression (the operand select of the multipliers, for example) is
cut on a net named after the instance pin, such as g_product_0_u_mul_a_i. The split paths
are given in the following table, in which a unit port counts as a part of 937.5 ps where a
path starts or ends there.

| Path (ports at the cuts) | Parts in ps | Sum |
|---|---|---|
| Tree level compare to the read address two levels down and to the position register of the next level (next_position_o, next_position, eval_addr and g_level_*_position, read_addr_i and position_i) | level 2,625, lane 100, level 350 (the level address figure of the SDC) | 3,075 |
| Evaluation queue head to the issue of the tree array and back into the queue (head_valid_o, head_after_token_o, token_valid_o, head_pop, then ram_read, ram_write, or token_pop) | queue 850 to 900, array 300 to 350, queue 1,275 to 1,325, then the RAM's read or word enables 550 or 600, or queue 850, array 1,700 and queue 525 by token_pop | 3,075 |
| Fault queue writes and reads (bank_write, bank_write_row, bank_read) | error manager 2,475, RAM 600, or unit port 937.5, error manager 1,587.5 and RAM 550 | 3,075 |
| Queue busy (busy_o) | queue 1,925, array 212.5, unit port 937.5 | 3,075 |
| Node bank check of a level to the write-back register of its lane (eval_ce_o and eval_ue_o, then writeback_eval or eval_fault_level) | level 1,625, array 1,100 or 725, lane 350 or 725 | 3,075 |
| Host, scrub and write-back requests to the node banks and the lanes (maint_lane_req, maint_we, maint_writeback, maint_slot, maint_level, maint_addr, maint_wdata, maint_flip, writeback_load) | unit port 937.5 (node_req_i), array 1,387.5 to 1,737.5, level or lane 400 to 750 | 3,075 |
| Node bank words between a level and its lane (bank_rdata_o, eval_corrected_o, writeback_code) | level 700, lane 2,375, or level 2,750, lane 325, or lane 2,625, level 450 | 3,075 |
| Stage and front registers of the feature unit, the FMA results and the stage copies of the update, through the update to a lane's word input, and the stage register to the update, FMAs and feature registers (stage_q, front_same_q, front_ctx_q, blend, take_i, lane_word_o) | unit 250 or FMA 250, then update 450, lane 2,375, or update 700 from its own registers, lane 2,375, or unit 2,450 and update, FMA or feature registers 625 by stage_q, or unit port 937.5, unit 1,200 and update 937.5 by take_i | 3,075 |
| Front registers of the feature unit and the update to the lanes and FMAs (front_value_q, front_coef_q, before_q) | register side 250 or 275, lane or FMA 2,800 or 2,825 | 3,075 |
| Program select of a feature lane (g_lane_*_u_lane_program_i) | unit 500, lane 2,575 | 3,075 |
| Program table rows to the multipliers (update_ctrl_o, g_product_*_u_mul_a_i, update_coef_o) | tables 1,125, unit 475, multiplier 1,475, or unit port 937.5, unit 662.5, multiplier 1,475, or tables 1,500, multiplier 1,575 | 3,075 |
| Program table use and its check (use_tables, use_ue_o) | unit port 937.5 (rsp_valid_i), unit 462.5, tables 1,675, or tables 575 after use_i and unit 1,100 | 3,075 |
| Program table fault and lane result (bad_o, value_o of the lane) | tables 2,650, unit 425, or lane 2,800, results 275 | 3,075 |
| Message plan through a field lane and back (the plan bits of the lanes, raw_o, launch, value_o of the lane) | extractor 1,375, lane 975, extractor 725, or extractor 2,875, lane 200, or lane 1,950, extractor 187.5, unit port 937.5 | 3,075 |
| Context probe through the ring (probe, probe_slot, newest_spec_o, newest_com_o, older_com_o, alloc) | manager 1,175, ring 850 or 975, manager 1,050 or 925, or manager 325 to alloc and ring 725 | 3,075 |
| State write grant through the ring (state_write_grant, drain_fault_o, drain_ce_count_o, drain_ue_count_o, host_clear_done_o, drain_done_o, tokens_done_o) | unit port 937.5 (wb_i), manager 1,087.5, ring 450, manager 600, or ring 375 and manager 675 by drain_done_o (from the routed layouts), or ring 300, manager 1,725, ring 1,050 | 3,075 |
| Epoch select (epoch_partition, epoch_o) | manager 375, ring 700, manager 2,000 | 3,075 |
| Other ring and manager signals (init_done, alloc_clear, alloc_lost, alloc_pkt_id, scb_read, full_o, drained_o, read_ctx_o, read_poison_o, read_ce_o, read_ue_o, read_ce_count_o, read_ue_count_o, state_write_index_o, state_write_poison_o, busy_o) | cut at 425 to 2,775 by the same rule | 3,075 |
| State write word from the ring's drain to the state RAM (state_write_ctx_o) | ring 1,700, manager 1,375, from the routed layouts (ring 1,368 ps, manager 1,108 ps with its macro clock skew, each 1.24 times) | 3,075 |

The other cut ports meet only a register or a macro pin on the other side and keep the
30 % of a unit port. In the tree array these are the head entry and token of the
evaluation queue, its drop reports, injection done and write and read pointers, the queue
word written to the RAM and read from it, the feature vectors, read enables, slots, issue
numbers, compare vector and initialization flag sent to the levels, the lane's maintenance
read and check, and the level's evaluation address. In the error manager they are the
fault queue write data, read pointer and read words. In the feature unit they are the
other front registers, the pass number and valid, the missing flags of the lanes, the
feature programs of the result registers, take_item toward the tables and the multipliers, the tables' row ready and feature
programs, the update's after words and instrument, the results, the lane's valid, pass and
missing flag, and the products. In the field extractor they are the two-beat window and
the fraction width of a field lane, and in the context manager the allocated slot, read
entry, tail index, clear pending, state write and injection done. The split
paths with the least room are the context probe through the ring (1.32 times the
synthesized delay of each part), the program select of a feature lane (1.42 times) and the
registers of the update through to a lane (1.43 times).

The pieces were synthesized again with these budgets (make synth-unit UNIT=name
SYNTH_LANES=4 SYNTH_INSTRUMENTS=256), with the results in the following table. The error
manager's 16 banks are the same module as the evaluation queue's storage, and one bank was
synthesized alone at its own size for the table (SGB_DESIGN=sgb_ram_1r1w SGB_PARAMS="WIDTH
72 DEPTH 4" bash syn/synth.sh).

| Piece | Cells | Flops | Macros | Worst setup slack |
|---|---|---|---|---|
| sgb_tree_level | 10,393 | 270 | 4 | 231.1 ps |
| sgb_tree_lane.rest | 4,231 | 169 | 0 | 78.6 ps |
| sgb_eval_queue.rest | 28,578 | 2,357 | 0 | 292.8 ps |
| sgb_ram_1r1w (evaluation queue storage, 4 words of 2,190 bits) | 44,296 | 10,950 | 0 | 303.1 ps |
| sgb_ram_1r1w (one fault queue bank, 4 words of 72 bits) | 1,463 | 360 | 0 | 355.7 ps |
| sgb_tree_array.rest | 22,817 | 5,281 | 0 | 141.3 ps |
| sgb_feature_lane | 8,933 | 298 | 0 | 335.3 ps |
| sgb_fp_fma_bf16 | 5,582 | 298 | 0 | 152.0 ps |
| sgb_fp_mul_bf16 | 2,440 | 98 | 0 | 589.7 ps |
| sgb_feature_tables | 50,064 | 4,573 | 18 | 284.8 ps |
| sgb_feature_update.rest | 29,290 | 2,362 | 0 | 152.6 ps |
| sgb_feature_results | 4,808 | 152 | 0 | 168.7 ps |
| sgb_feature_unit.rest | 25,017 | 2,853 | 0 | 140.3 ps |
| sgb_field_lane | 3,402 | 210 | 0 | 133.3 ps |
| sgb_field_extractor.rest | 39,690 | 4,848 | 8 | 127.5 ps |
| sgb_context_ring | 39,095 | 4,783 | 11 | 65.4 ps |
| sgb_context_mgr.rest | 26,614 | 3,280 | 13 | 84.2 ps |
| sgb_error_mgr.rest | 39,508 | 2,991 | 0 | 1,030.1 ps |

The slacks are smaller than with 30 % on both sides of a cut, because a short part now
gets only its own budget, and the slack is the room that part keeps for wires and
buffers. sgb_feature_unit.rest now contains the operand select of the multipliers and the
program select and missing flags of the lanes, which the cut had removed with the
instances before the nets were named.

## Measured results

The following figures come from simulation, synthesis and place and route of the full
configuration (16 lanes, 1,024 instruments), except where a row names the reduced size. Each
names the make target and, for simulation, the test that measured it. The figures of make test
come from the last CI run, whose make coverage ran every test of make test on the current RTL.
Every synthesis and gate-level figure comes from an earlier revision of the RTL, which its
row names. The reduced synthesis and the gate-level runs are of the revision before the
release read, whose changes (shared type packages, a shared RAM package, unused fields
removed) change no behaviour at the ports. Synthesis figures are before placement, so they
contain no wire delay.

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| Latency, 32-byte evaluating messages at line rate with mixed marker positions (six full frames of 45), and twelve isolated messages, no backpressure | 56 cycles | 52 cycles worst, 48 mean (282 signals) | make test, test_latency_32b |
| Latency, 32-byte evaluating messages at line rate in six full frames of 45 in which every second handover point is one beat after the one before, and twelve isolated pairs, no backpressure | 56 cycles | 53 cycles worst, 48 mean (294 signals) | make test, test_latency_adjacent_markers |
| Latency, 16-byte evaluating messages at line rate in ten frames of four | 56 cycles, exceeded by queueing (stated limit) | 62 cycles worst | make test, test_latency_32b |
| Latency, 24-byte evaluating messages at line rate in ten frames of six | 56 cycles, exceeded by queueing (stated limit) | 58 cycles worst | make test, test_latency_32b |
| Latency and dropped evaluations, 16-byte evaluating messages back to back at line rate in six full 1,500-byte frames of 91 | 56 cycles, exceeded by queueing (stated limit) | 83 cycles worst, 78 mean (296 signals), EVAL_DROPPED 250 of 546 | make test, test_latency_16b_frames |
| Back-to-back 32-byte messages at line rate, every one evaluated, and the issue cycles the scrub took (SCRUB_BUBBLES) | 20,000, none dropped | 20,000, none dropped, SCRUB_BUBBLES 0 | make test, test_throughput_20000 |
| Scrub of every array word, SCRUB_INTERVAL 64, 32-byte evaluating messages at line rate, full tree array (16 lanes, 256 instruments, instrument arrays scaled to 1,024) | 10 ms | 3.28 ms (1,050,948 cycles, the symbol table pass), every evaluation made (235,966, none dropped), SCRUB_BUBBLES 0 | make test, test_scrub_full_rate |
| Scrub of every array word, SCRUB_INTERVAL 64, 32-byte evaluating messages at line rate (reduced size, scaled) | 10 ms | 3.28 ms (1,050,948 cycles, the symbol table pass), the node and leaf arrays in 344,088 and 688,770 cycles (2.15 ms) with the tree array saturated, SCRUB_BUBBLES 3,358 | make test, test_scrub_line_rate |
| Clock on ASAP7, full instance (16 lanes, 1,024 instruments) after synthesis, slow corner, no wire load, earlier revision (program tables in flops) | 320 MHz (3,125 ps, 50 ps uncertainty) | met: worst setup slack 378.8 ps, total negative slack 0 (extractor output FIFO to the feature unit's coefficient multipliers) | make synth |
| Cells, flops, SRAM macros and area of the full instance after synthesis, earlier revision (program tables in flops) | none stated | 2,918,639 cells, 302,941 flops, 277 macros, 515,072 um2 (cells and macros by the Liberty areas); tree array 1,944,905 cells and 192 macros, feature unit 546,593 cells, extractor 153,454 cells, context manager 68,734 cells and 39 macros | make synth |
| Reduced instance (4 lanes, 256 instruments) after synthesis, slow corner, no wire load, revision of the gate-level run (after the RAM wrapper reset and the fixes of the FORMAT index, the fault queue entry, the injection refusal, the verify walk fault and the cut message; before the shared RAM package, the split token type and the shared node type, which change no behaviour at the ports) | 320 MHz | 1,369,164 cells, 131,518 flops, 165 macros, 297,664 um2, worst setup slack 256.1 ps, total negative slack 0 (s_axis_tvalid_i to the frame filter's code registers); tree array 576,917 cells, feature unit 455,926, extractor 94,909, context manager 66,729, error manager 62,914; 1 h 29 min, peak 2.9 GB | make synth SYNTH_LANES=4 SYNTH_INSTRUMENTS=256 (the first step of make gls) |
| Feature unit alone at full size after synthesis, slow corner, no wire load | 320 MHz | 446,361 cells, 23,145 flops, 18 macros, 51,520 um2, worst setup slack 330.7 ps (552,753 cells and -70.2 ps with the update program in flops) | make synth-unit UNIT=sgb_feature_unit |
| Field extractor alone at full size after synthesis, slow corner, no wire load | 320 MHz | 92,794 cells, 8,232 flops, 8 macros, 12,003 um2, worst setup slack 348.3 ps from a host read of a TYPE word to its write-back (151,965 cells and 398.8 ps with the field table in flops) | make synth-unit UNIT=sgb_field_extractor |
| Other units, each alone at full size after synthesis, slow corner, no wire load | 320 MHz | worst setup slack: sgb_regfile 1,177.9 ps (13,203 cells), sgb_model_store 622.7 ps (3,704 cells), sgb_leaf_reduce 110.7 ps (32 macros), sgb_context_mgr 180.4 ps; sgb_tree_array not run to the end | make synth-unit UNIT=name |
| Place and route, unit by unit and piece by piece at reduced size (4 lanes, 256 instruments), slow (WC) and fast (BC) corners | 320 MHz, every net routed, no router DRC violation, no negative setup or hold slack | With the current constraints (revisions 5afec35, 4207d82, e695031, 3f54223, b5570a0, 083cb68, b4c6fbf, 5d8f0fb, ae65ff5, 06b3e6c and 984a17f), all 24 units and pieces have been laid out. Thirteen pass (sgb_tree_array.rest, sgb_feature_lane, sgb_tree_lane.rest, sgb_fp_fma_bf16, sgb_model_store, sgb_feature_results, sgb_field_lane, sgb_fp_mul_bf16, sgb_regfile, sgb_msg_framer, sgb_ingress_parser, sgb_feature_update.rest, sgb_error_mgr.rest). sgb_ingress_buffer, sgb_decision, sgb_context_ring, sgb_field_extractor.rest, sgb_feature_tables and sgb_leaf_reduce route every net with no violation and no negative slack and fail only the clock arrival check (K50). sgb_tree_level fails on 4 router violations at the die edge pins and a setup slack of -16.7 ps (K43). sgb_eval_queue.rest routes every net with no negative slack and fails on 3 shorts at the die edge pins (K51). sgb_feature_unit.rest fails after two attempts, the second stopped in detailed routing with 120 violations at the die edge pins (K49). sgb_ram_1r1w routes every net and fails setup by 36.6 ps after two attempts (K61). sgb_context_mgr.rest routes every net and fails setup by 93.2 ps (K47) (Layout, below, and Known Issues, K2) | make pnr-unit UNIT=name |
| Gate-level reset from unknown state in Icarus, reduced netlist of make synth (4 lanes, 256 instruments, 1,369,164 cells, 131,518 flops, 165 macros) from the revision before the release read (the shared RAM package, the split token type, the unit type packages and the shared node type came after it and change no behaviour at the ports) | every control output known after reset | passed: no X or Z on s_axis_tready_o, m_axis_tvalid_o, m_axis_tlast_o, the AXI4-Lite ready and valid outputs or irq_o in 1,025 cycles after reset; cell models 95 s, Icarus compile 82 s at 4.3 GB, run 203 s at 1.2 GB | make gls |
| Gate-level test_basic in Verilator, same netlist | test_basic passes with the expected records of RTL simulation | passed: 73,398 cycles, 2 records, 0 errors, latency 70 cycles as in RTL simulation; 43 unit blocks built apart as libraries in 1,732 s (largest process 1.8 GB, three at a time), top build and simulation 671 s at 1.4 GB (about 188 cycles/s), about 47 min in all on a shared machine | make gls |

The scrub figure is measured in the configuration full_lanes (16 lanes, 256 instruments),
which has the tree array of the full instance, so 32-byte evaluating messages at line rate
load it as at full size, and the reduced instrument arrays. The testbench times the cycles
between two increments of SCRUB_PASSES_ARRAY for every scrubbed array. Each array's pass is
scaled to full size by its number of words: STATE, THRESHOLD and MAP hold four times as many
words at full size, and every other array holds the same number (the node and leaf arrays
hold 128 trees in every configuration). The testbench converts the longest scaled pass at
320 MHz and fails the test above 10 ms. In test_scrub_full_rate the passes were 1,050,948
cycles for SYMBOL, 38,556 for LEAF, 19,272 for NODE, 16,638 for STATE (66,552 scaled),
16,416 for THRESHOLD and 16,422 for MAP (65,664 and 65,688 scaled) and at most 33,234 for
the tables. Messages 32 bytes long arrive about 8.2 cycles apart and the tree array issues
one evaluation every 8 cycles, so the node and leaf steps of the active slot found free
issue cycles and no bubble was taken (SCRUB_BUBBLES 0).

In the reduced configuration the tree array issues one evaluation every 32 cycles, so the
same traffic overloads it four times (172,160 of 235,966 evaluations were dropped in
test_scrub_line_rate). The active slot's node and leaf banks are then free only in the empty
issue cycles that the tree array leaves after a scrub step has waited 512 cycles
(Sutherlin-GBDT Interface Specification, section 14.2), and their passes took 344,088 and
688,770 cycles, within the bound of 706,560 cycles that the specification gives for this
size. test_scrub_issue_load keeps the reduced tree array as busy as at full size with 11
evaluating messages of 80 per frame, and its longest scaled pass was 1,053,936 cycles (3.29
ms, the symbol table).

`make test` runs 15 unit tests and 224 top-level simulations (202 tests in three
configurations, nineteen of them both full and reduced and three both reduced and full_lanes), and `make elab` and `make lint` check the full and the reduced configuration. The mutant table in dv/mutants holds 41 deliberate test bugs,
30 drawn at random across the units, nine chosen for modules that the draw missed and two for
corner cases that no test reached before (Test Plan, section 6). Two of them (M06, M12) change no behaviour, which dv/mutants/equiv.sh proves and
dv/mutants/survivors.tsv records, and one (M09) is waived (Sutherlin-GBDT Known Issues, K42).
The Known Issues list every other open point too.

## Layout

make pnr lays out every unit and piece in the order of PNR_UNITS, riskiest first, and
syn/pnr_report.py reads the reports of each one (cells and utilization after global routing,
area, slack at both corners, hold buffers, router DRC violations, unrouted nets, and the
clock arrivals of the register and the macro clock pins after CTS and after detailed
routing). It fails a unit whose report is missing or cannot be read, that has unrouted nets, router
DRC violations or negative setup or hold slack at either corner, and a unit whose macro
clock pins are clocked before the earliest or after the latest register clock pin at either
corner.

Every unit and piece is laid out with the settings of syn/config.mk: a core utilization of
40 %, pins on M4 and M6 and on M5 and M7 on every track, CTS with sink
clustering and the tool's balancing of the macro clock tree against the register tree, and
a hold repair target (HOLD_SLACK_MARGIN) of 10 ps. Detailed routing stops after 40 iterations, from
revision 1b4b217 on. The layouts from revision 6f558cc on that routed without violations did
so within ten iterations, so for them the limit changes nothing; the iteration counts of the
two earlier passes with the current settings, sgb_regfile and sgb_tree_array.rest, were not
kept. Nine units and pieces take settings of their own from the Makefile: sgb_tree_level and sgb_tree_array.rest a global routing derate of 5 % and 10 %
instead of 25 %, because with a pin on every track their global routing overflowed beside
the pins of the feature vectors;
sgb_feature_tables a core utilization of 30 %, because at 40 % the macro placer found no
place for its 18 program table macros; sgb_feature_unit.rest a core utilization of 30 %,
because at 40 % its global routing still overflowed along the die edge after 25 extra
iterations; sgb_ingress_buffer a core utilization of 20 %, because
at 40 % the cluster of its four queue RAM macros, 75.2 um wide, did not fit the die with its
halos (MPL-0004); sgb_regfile a hold buffer limit of 40 % of the
instances instead of 20 %, because most of its registers are counter and snapshot words with
an enable, which the cell library builds as a mux from the register's own output, and that
loop is shorter than the 50 ps hold uncertainty; sgb_ingress_buffer a hold repair target of
30 ps, because 20 ps left -2.3 ps at BC after detailed routing; sgb_leaf_reduce a hold
repair target of 30 ps, because 10 ps left -9.1 ps at BC after detailed routing at revision
ae65ff5; and sgb_ingress_buffer,
sgb_tree_array.rest, sgb_eval_queue.rest, sgb_feature_unit.rest and sgb_ram_1r1w a hold
buffer limit of 40 %, because they load wide registers straight from their input ports and
each such bit takes hold buffers. The CTS
repair of sgb_tree_array.rest placed 9,192 hold buffers, 29 % of its instances, that of
sgb_feature_unit.rest stopped at the limit of 20 % with 5,747 at revision b5570a0 (RSZ-0060)
and placed 9,376 with the limit of 40 % at revision b4c6fbf, that of sgb_ram_1r1w stopped
at the limit of 20 % with 9,757 at revision ae65ff5 (RSZ-0060) and placed 12,593 with the
limit of 40 % at revision 06b3e6c, and the other two keep the limit that they needed with the minimum delays of revision 8dc074b.

These settings hold from revision 8f1cfe1 on. The earlier settings placed the pins on M4 and
M5 two tracks apart, ran CTS without the balancing step and repaired hold to 20 ps.

The constraints changed at revision 8dc074b, which timed a unit's rst_ni (a false path
before) and left hold across a port to the receiving side (input minimum delay 0, output
50 ps), and again at revision 5afec35, which shares it (input 40 ps, output 10 ps), as Port delays
and split paths gives above. Every row of the following table was laid out with the current
constraints, at revisions 5afec35, 4207d82, e695031, 3f54223, b5570a0, 083cb68, b4c6fbf,
5d8f0fb, ae65ff5, 06b3e6c and 984a17f. The RTL of
their units is that of the current revision, and the revisions differ otherwise in the core
utilization of sgb_tree_level (25 % at 4207d82) and sgb_ingress_buffer (20 % from 3f54223
on), in the hold buffer limit and core utilization of sgb_feature_unit.rest, in the hold
buffer limit of sgb_ram_1r1w (40 % from 06b3e6c) and the hold repair target of
sgb_leaf_reduce (30 ps from 984a17f), in the RTL of
other units (sgb_decision changed at 5d8f0fb), and in documents and tests. The following table gives the latest layout of each unit and
piece by make pnr-unit UNIT=name at the revision named, every one of them with the current
settings unless its row says otherwise. Cells include the buffers of timing repair, hold buffers those of both hold repairs.

| Unit or piece | Cells | Area um2 | Setup slack WC | Hold slack BC | Hold buffers | DRC | Unrouted | Revision | Result |
|---|---|---|---|---|---|---|---|---|---|
| sgb_tree_level | 19,684 | 7,265.5 | -16.7 ps | 2.7 ps | 630 | 4 | 0 | e695031 | fails after three attempts with the current constraints, the last at 40 % after 40 detailed routing iterations with 3 shorts on M7 between feature_i pins at the bottom die edge and a spacing violation on M2 between feature_i[3519] and a bank macro, and setup at WC by 16.7 ps from writeback_code_i[66] to a bank macro, in 3 h 25 min on four threads at 11.0 GB; macro clocks outside the register arrivals (K43, K50) |
| sgb_leaf_reduce | 81,421 | 51,904.4 | 109.4 ps | 14.6 ps | 5,815 | 0 | 0 | 984a17f | every net routed with no negative slack, at the second attempt with the current constraints, with a hold repair target of 30 ps, in 65 minutes on six threads at a peak of 23.7 GB; the first, at revision ae65ff5 with 10 ps, kept -9.1 ps of hold slack at BC; macro clocks outside the register arrivals (K50) |
| sgb_context_mgr.rest | 57,079 | 41,102.0 | -93.2 ps | 7.0 ps | 994 | 0 | 0 | 984a17f | fails setup by 93.2 ps at WC (total -130.3 ps on 4 endpoints) from wb_valid_i through twelve hold buffers and the epoch ECC encoder to a state RAM macro, in 68 minutes on six threads at a peak of 21.6 GB; with the constraints before revision 8dc074b it failed twice, the better by 58.4 ps at 6f558cc; macro clocks outside the register arrivals (K47, K50) |
| sgb_feature_lane | 9,835 | 968.5 | 230.6 ps | 5.9 ps | 160 | 0 | 0 | 5afec35 | pass |
| sgb_fp_fma_bf16 | 5,963 | 665.8 | 112.7 ps | 8.4 ps | 166 | 0 | 0 | 4207d82 | pass |
| sgb_field_extractor.rest | 48,694 | 6,512.7 | 17.3 ps | 7.1 ps | 4,628 | 0 | 0 | ae65ff5 | every net routed with no negative slack, in 38 minutes on eight threads at a peak of 15.6 GB; macro clocks outside the register arrivals (K50) |
| sgb_eval_queue.rest | 39,114 | 4,834.0 | 113.8 ps | 9.2 ps | 824 | 3 | 0 | 4207d82 | fails on 3 shorts at the die edge pins after 40 detailed routing iterations, on eight threads in 104 minutes; with the minimum delays of revision 8dc074b it stopped twice before detailed routing on its hold buffers, and with the constraints before that revision it failed twice on shorts at the die edge pins (K51) |
| sgb_tree_array.rest | 41,183 | 5,045.2 | 59.1 ps | 3.5 ps | 9,230 | 0 | 0 | 5afec35 | pass, with a hold buffer limit of 40 % of the instances |
| sgb_tree_lane.rest | 5,975 | 571.3 | 49.3 ps | 10.3 ps | 152 | 0 | 0 | 4207d82 | pass |
| sgb_ram_1r1w | 61,457 | 8,610.7 | -36.6 ps | 6.2 ps | 12,645 | 0 | 0 | 06b3e6c | fails setup after two attempts with the current constraints, the second with a hold buffer limit of 40 % of the instances, by 36.6 ps at WC (total -1,405.8 ps on 99 endpoints) from waddr_i to the word registers, in 46 minutes on eight threads at a peak of 19.6 GB; the first, at revision ae65ff5, stopped in the hold repair of CTS at the limit of 20 % (RSZ-0060); it passed with the constraints before revision 8dc074b (K61) |
| sgb_feature_tables | 58,308 | 8,176.4 | 26.5 ps | 7.7 ps | 2,174 | 0 | 0 | ae65ff5 | every net routed with no negative slack, with a core utilization of 30 %, in 47 minutes on eight threads at a peak of 21.4 GB; macro clocks outside the register arrivals (K50) |
| sgb_feature_update.rest | 34,007 | 3,707.9 | 17.8 ps | 7.6 ps | 1,976 | 0 | 0 | b5570a0 | pass |
| sgb_feature_results | 5,405 | 497.5 | 135.0 ps | 7.4 ps | 34 | 0 | 0 | 4207d82 | pass |
| sgb_feature_unit.rest | 37,032 after global routing | | 0.4 ps after global routing | 10.1 ps after global routing | 9,377 | 120 when stopped | | b4c6fbf | fails after two attempts with the current constraints: the first, at b5570a0, stopped in the hold repair of CTS at the limit of 20 % of the instances, and the second, at 30 % utilization, was stopped in the 14th detailed routing iteration with 120 violations at the die edge pins; the best figure, at 6f558cc with the constraints before revision 8dc074b, is one short left at the die edge pins (K49) |
| sgb_field_lane | 3,790 | 412.3 | 37.5 ps | 7.4 ps | 148 | 0 | 0 | 4207d82 | pass |
| sgb_context_ring | 52,794 | 9,212.1 | 0.3 ps | 3.3 ps | 4,568 | 0 | 0 | ae65ff5 | every net routed with no negative slack, in 62 minutes on eight threads at a peak of 17.0 GB; the two attempts with the constraints before revision 8dc074b failed setup by 0.5 ps and 39.5 ps; macro clocks outside the register arrivals (K50) |
| sgb_fp_mul_bf16 | 2,696 | 297.4 | 560.9 ps | 11.5 ps | 15 | 0 | 0 | 4207d82 | pass |
| sgb_error_mgr.rest | 47,936 | 5,896.3 | 707.1 ps | 5.3 ps | 1,834 | 0 | 0 | b4c6fbf | pass, in 2 h 14 min on eight threads at a peak of 17.1 GB |
| sgb_regfile | 20,848 | 2,620.8 | 965.9 ps | 4.8 ps | 4,483 | 0 | 0 | 4207d82 | pass, with a hold buffer limit of 40 % of the instances |
| sgb_msg_framer | 23,860 | 2,826.4 | 177.7 ps | 5.8 ps | 1,953 | 0 | 0 | e695031 | pass |
| sgb_ingress_parser | 23,531 | 2,993.8 | 72.9 ps | 4.8 ps | 1,794 | 0 | 0 | 083cb68 | pass |
| sgb_ingress_buffer | 9,619 | 2,028.2 | 849.8 ps | 11.0 ps | 1,352 | 0 | 0 | 3f54223 | every net routed with no negative slack, at a core utilization of 20 %, with a hold buffer limit of 40 % of the instances and a hold repair target of 30 ps (the first attempt, at 40 %, stopped in macro placement with MPL-0004); macro clocks outside the register arrivals (K50) |
| sgb_model_store | 5,105 | 583.0 | 366.6 ps | 5.3 ps | 270 | 0 | 0 | 4207d82 | pass |
| sgb_decision | 15,472 | 3,598.8 | 970.4 ps | 1.9 ps | 1,774 | 0 | 0 | 5d8f0fb | every net routed with no negative slack; macro clocks outside the register arrivals (K50) |

The clock arrivals of the units and pieces with macros, laid out with the current settings,
are given in the following table, earliest to latest in ps, after CTS and after detailed
routing. The rows of sgb_tree_level, sgb_ingress_buffer and sgb_decision come from their layouts at
revisions e695031, 3f54223 and 5d8f0fb, those of sgb_context_ring,
sgb_field_extractor.rest and sgb_feature_tables from their layouts at revision ae65ff5, and those of
sgb_leaf_reduce and sgb_context_mgr.rest from their layouts at revision 984a17f.

| Unit or piece | Stage | Registers WC | Macros WC | Registers BC | Macros BC |
|---|---|---|---|---|---|
| sgb_tree_level | CTS | 239.5 to 283.8 | 234.5 to 274.6 | 162.4 to 200.1 | 186.3 to 223.4 |
| sgb_tree_level | detailed routing | 176.5 to 200.0 | 132.5 to 197.8 | 107.7 to 125.1 | 92.2 to 158.2 |
| sgb_context_mgr.rest | CTS | 530.2 to 697.2 | 603.6 to 725.3 | 353.9 to 497.1 | 437.1 to 563.5 |
| sgb_context_mgr.rest | detailed routing | 394.5 to 463.4 | 329.3 to 438.8 | 232.3 to 287.0 | 206.9 to 325.5 |
| sgb_ingress_buffer | CTS | 204.5 to 240.6 | 193.6 to 203.2 | 132.9 to 164.8 | 141.2 to 149.5 |
| sgb_ingress_buffer | detailed routing | 158.1 to 181.8 | 168.1 to 175.7 | 92.3 to 111.1 | 116.7 to 123.6 |
| sgb_context_ring | CTS | 391.1 to 441.1 | 338.3 to 396.1 | 259.0 to 300.6 | 235.6 to 284.2 |
| sgb_context_ring | detailed routing | 291.9 to 326.9 | 236.8 to 291.1 | 174.2 to 197.6 | 143.7 to 192.8 |
| sgb_decision | CTS | 232.7 to 276.3 | 197.8 to 257.7 | 147.7 to 181.1 | 141.7 to 193.4 |
| sgb_decision | detailed routing | 192.8 to 222.7 | 156.7 to 199.3 | 111.3 to 131.0 | 104.3 to 139.8 |
| sgb_feature_tables | CTS | 397.6 to 456.5 | 363.6 to 435.3 | 263.1 to 316.0 | 254.9 to 312.9 |
| sgb_feature_tables | detailed routing | 291.9 to 338.0 | 255.3 to 298.9 | 172.7 to 203.9 | 159.8 to 195.8 |
| sgb_leaf_reduce | CTS | 637.2 to 911.7 | 583.1 to 770.2 | 445.1 to 674.6 | 421.6 to 589.9 |
| sgb_leaf_reduce | detailed routing | 399.2 to 542.5 | 321.2 to 434.0 | 242.4 to 351.5 | 207.2 to 301.8 |
| sgb_field_extractor.rest | CTS | 330.1 to 381.3 | 292.1 to 345.5 | 220.7 to 259.4 | 206.7 to 246.3 |
| sgb_field_extractor.rest | detailed routing | 245.9 to 282.9 | 194.3 to 232.6 | 145.5 to 170.2 | 116.9 to 149.6 |

The stock options of clock_tree_synthesis did not put the macros inside the register
arrivals of any of them (Known Issues, K50); sgb_ingress_buffer misses by at most 12.4 ps (BC,
after CTS). Without the balancing step the tree level's
macros fell inside only because its register arrivals spread over 124.5 ps, and the context
manager piece's macros came up to 177.5 ps after its latest register.
