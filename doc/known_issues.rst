.. =============================================================================
.. known_issues.rst : open defects, missed targets and unbuilt features
.. =============================================================================

=============================
Sutherlin-GBDT Known Issues
=============================

This is the one list of what does not work yet. Each row gives the item and its reason.
A test named here as ``test:<name>`` is run by ``make test`` and reported as a known
failure, so it does not fail the run.

+--------+--------------------------------------------------------------+------------------------------------------------+
| ID     | Item                                                         | Reason                                         |
+========+==============================================================+================================================+
| K1     | Evaluating messages shorter than 32 bytes at line rate       | The tree array issues one evaluation every 8   |
|        | exceed the 56-cycle latency target. The worst latency is 62  | cycles, which 8 trees per lane fix, so shorter |
|        | cycles for 16-byte messages in ten frames of four and 58     | evaluating messages queue, and a full queue    |
|        | cycles for 24-byte messages in ten frames of six             | drops the evaluation. The specification states |
|        | (test_latency_32b), 60 cycles for A, B, A in frames of six   | this limit and the target is unchanged.        |
|        | 16-byte messages, three of them evaluating                   |                                                |
|        | (test_aba_min_spacing), and 83 cycles for six full           |                                                |
|        | 1,500-byte frames of 91 16-byte evaluating messages back to  |                                                |
|        | back, where 250 of the 546 evaluations are dropped           |                                                |
|        | (EVAL_DROPPED, test_latency_16b_frames).                     |                                                |
+--------+--------------------------------------------------------------+------------------------------------------------+
| K2     | Not every unit and piece passes make pnr with the current    | Each failure has its own item. The layouts ran |
|        | constraints, which time a unit's rst_ni from revision        | one or two at a time through make pnr-unit,    |
|        | 8dc074b on and share hold across a port from revision        | not as one make pnr run, and a layout takes 5  |
|        | 5afec35 on (input minimum delay 40 ps, output 10 ps). Laid   | minutes to over three hours here               |
|        | out with them at revisions 5afec35, 4207d82, e695031,        | (sgb_tree_level took 3 h 25 min on four        |
|        | 3f54223, b5570a0, 083cb68, b4c6fbf, 5d8f0fb, ae65ff5,        | threads, sgb_error_mgr.rest 2 h 14 min on      |
|        | 06b3e6c and 984a17f (make pnr-unit, current flow settings),  | eight). Two run side by side only when their   |
|        | sgb_tree_array.rest, sgb_feature_lane, sgb_tree_lane.rest,   | synthesized cells add up to under 40,000,      |
|        | sgb_fp_fma_bf16, sgb_model_store, sgb_feature_results,       | because a layout of about 60,000 cells takes   |
|        | sgb_field_lane, sgb_fp_mul_bf16, sgb_regfile,                | about 18 GB of the machine's 24.               |
|        | sgb_msg_framer, sgb_ingress_parser, sgb_feature_update.rest  | sgb_leaf_reduce peaked at 23.7 GB on six       |
|        | and sgb_error_mgr.rest pass. sgb_ingress_buffer,             | threads, sgb_context_mgr.rest at 21.6 GB on    |
|        | sgb_decision, sgb_context_ring, sgb_field_extractor.rest,    | six threads, and sgb_feature_tables at 21.4 GB |
|        | sgb_feature_tables and sgb_leaf_reduce route every net with  | on eight, each alone.                          |
|        | no violation and no negative slack and fail only the clock   |                                                |
|        | arrival check (K50). sgb_tree_level fails (K43).             |                                                |
|        | sgb_eval_queue.rest routes every net with no negative slack  |                                                |
|        | and fails on 3 shorts at the die edge pins (K51).            |                                                |
|        | sgb_feature_unit.rest fails after two attempts (K49).        |                                                |
|        | sgb_ram_1r1w routes every net and fails setup after two      |                                                |
|        | attempts (K61). sgb_context_mgr.rest routes every net and    |                                                |
|        | fails setup (K47).                                           |                                                |
+--------+--------------------------------------------------------------+------------------------------------------------+
| K3     | The context manager proof (make formal, ctx harness) checks  | The symbol table, state and SCB RAMs answer    |
|        | which version a lookup resolves, not the words it returns,   | with free data in the proof. Checking the      |
|        | and it injects no ECC error, so the lost map word path,      | words needs an exact SCB and a model of the    |
|        | where a second speculative version is allowed, is checked    | data that the feature unit writes back, which  |
|        | only in simulation. It runs at four ring entries, not the    | were not built. The ring is reduced so that a  |
|        | 128 of the shipped ring.                                     | run from reset reaches its wrap, and the ring  |
|        |                                                              | harness proves the 128-entry ring alone (Test  |
|        |                                                              | Plan, section 5.4).                            |
+--------+--------------------------------------------------------------+------------------------------------------------+
| K42    | Mutant M09 (an extra pass of the extractor's field loop) is  | The extra pass reads and writes element FIELDS |
|        | waived, not caught or proved equivalent, so make mutants     | of arrays indexed 0 to FIELDS-1, which         |
|        | counts it as good without running a test or a proof.         | SystemVerilog ignores on a write, so no port   |
|        |                                                              | can differ. The Yosys equivalence proof did    |
|        |                                                              | not finish within 10 minutes                   |
|        |                                                              | (dv/mutants/survivors.tsv).                    |
+--------+--------------------------------------------------------------+------------------------------------------------+
| K43    | sgb_tree_level fails after three attempts with the current   | The 4,096 feature_i bits and the bank read     |
|        | constraints (make pnr-unit UNIT=sgb_tree_level). Its best    | data give the level about 4,800 pins. At 40 %  |
|        | layout, at revision e695031 and a core utilization of 40 %,  | they take every track of M4 and M6 along part  |
|        | routes every net with 630 hold buffers and 2.7 ps of hold    | of the die edge, and global routing reaches    |
|        | slack at BC, and ends detailed routing after 40 iterations   | them only with a small derate. A larger die    |
|        | with 4 violations: 3 shorts on M7 between feature_i pins at  | spread the pins, and global routing then       |
|        | the bottom die edge and one spacing violation on M2 between  | overflowed beside them at another edge. The    |
|        | feature_i[3519] and a bank macro. Its setup slack at WC is   | pin order and layers were left to the flow's   |
|        | -16.7 ps (total -62.6 ps), on the path from                  | pin placer, and a split of the level into      |
|        | writeback_code_i[66] to a bank macro. At revision 4207d82,   | smaller pieces has not been tried.             |
|        | at 25 % to lengthen the die edge, hold was met after CTS     |                                                |
|        | with 291 buffers at a setup slack of 0.4 ps, and global      |                                                |
|        | routing then ended with 114 overflowing edges (40 on M4, 51  |                                                |
|        | on M6 and 23 on the other layers) beside the feature_i and   |                                                |
|        | bank_rdata_o pins at the right die edge. With the minimum    |                                                |
|        | delays of revision 8dc074b (input 0, output 50 ps), at 40 %  |                                                |
|        | and revision 127cd63, the hold repair after CTS stopped at   |                                                |
|        | -56.2 ps, and the run was stopped by hand in its 21st        |                                                |
|        | detailed routing iteration with 4 shorts on M7 at the bottom |                                                |
|        | die edge, three between feature_i pins and one between       |                                                |
|        | feature_i[30] and eval_corrected_o[25]. With the constraints |                                                |
|        | before revision 8dc074b it failed twice. The first attempt   |                                                |
|        | stopped in global routing with 23 overflowing edges at the   |                                                |
|        | die edge beside the feature_i pins at a routing derate of 20 |                                                |
|        | %, and the second, at 5 %, passed global routing with 0.7 ps |                                                |
|        | of setup slack and 9.9 ps of hold slack (19,456 cells, 581   |                                                |
|        | hold buffers) and was stopped at the 23rd iteration of       |                                                |
|        | detailed routing with 2 violations left. Its macro clock     |                                                |
|        | pins lay outside the register clock arrivals at both corners |                                                |
|        | in those layouts (K50).                                      |                                                |
+--------+--------------------------------------------------------------+------------------------------------------------+
| K45    | test_token_credit_limit reaches the limit of 16 tokens out   | A change of timing inside the block could stop |
|        | in the leaf unit only narrowly. In a coverage build the      | the test from reaching the limit while it      |
|        | cover property token_waits_for_credit of sgb_tree_array was  | still passes, because the limit is not visible |
|        | hit once in each of its three bursts of short packets, and   | at the ports. The tree_lane unit test reaches  |
|        | variants with heartbeats or two held quote packets did not   | it 205 times and the proofs leaf_token and     |
|        | reach it.                                                    | tree_token cover the credit rule.              |
+--------+--------------------------------------------------------------+------------------------------------------------+
| K47    | sgb_context_mgr.rest fails setup after three attempts (make  | The hold repair pads the paths into the state  |
|        | pnr-unit UNIT=sgb_context_mgr.rest). With the current        | RAM macros, whose clock pins are not balanced  |
|        | constraints, at revision 984a17f alone on six threads, it    | with the registers (K50), and on the worst     |
|        | routed every net with 0 DRC violations and hold slack 7.0 ps | path the padding is several times the miss.    |
|        | at BC, and kept setup slack -93.2 ps at WC (total -130.3 ps  | The split path row of state_write_ctx was set  |
|        | on 4 endpoints), with 57,079 cells, 41.5 % utilization, 994  | from the routed layouts at revision 119f92d    |
|        | hold buffers, 68 minutes and a peak of 21.6 GB. Its worst    | (ring 1,700 ps, manager 1,375 ps). Macro       |
|        | path runs from the unit port wb_valid_i (input delay 937.5   | clocks balanced with the registers would       |
|        | ps) through the lookup and the state write select, then      | remove the padding; that was not made.         |
|        | twelve hold buffers (about 470 ps) and the epoch ECC         |                                                |
|        | encoder, to wd_in of a state RAM macro. The other three      |                                                |
|        | failing endpoints were not read. With the constraints before |                                                |
|        | revision 8dc074b the first attempt was killed by the         |                                                |
|        | out-of-memory killer in detailed routing beside another      |                                                |
|        | layout, and the second, at revision 6f558cc, kept -58.4 ps   |                                                |
|        | (total -291.3 ps) from the cut port state_write_ctx[20]      |                                                |
|        | through eleven hold buffers to the same encoder and macro.   |                                                |
|        | The macro clock pins lie outside the register clock arrivals |                                                |
|        | after CTS and after detailed routing (K50).                  |                                                |
+--------+--------------------------------------------------------------+------------------------------------------------+
| K49    | sgb_feature_unit.rest fails after two attempts with the      | The pins sit on every track of M4 and of M6,   |
|        | current constraints (make pnr-unit                           | and of M5 and M7, so a wire that cannot leave  |
|        | UNIT=sgb_feature_unit.rest). The first, at revision b5570a0  | on its own track crosses the pin tracks of the |
|        | at 40 % utilization, stopped in the hold repair of CTS at    | other layer. The current constraints give an   |
|        | the limit of 20 % of the instances (RSZ-0060, 5,747 hold     | input port a minimum delay of 40 ps against a  |
|        | buffers, 4,963 endpoints with hold violations). The second,  | hold uncertainty of 50 ps, so every bit loaded |
|        | at revision b4c6fbf with a hold buffer limit of 40 % and a   | from an input port into a register takes hold  |
|        | core utilization of 30 %, on a core of 10,279 um2, placed    | buffers, and these sit beside the pins. Pins   |
|        | 9,376 hold buffers in CTS and passed global routing with     | two tracks apart would size this piece's die   |
|        | setup slack 0.4 ps at WC and hold slack 10.1 ps at BC        | by its pins again, and fewer cut ports would   |
|        | (37,032 cells). It was stopped in detailed routing in its    | need another piece boundary; neither was       |
|        | 14th iteration, after 78 minutes on eight threads at a peak  | tried. The operand select part keeps no room   |
|        | of 13.2 GB, with 120 violations left (151, 137, 132, 124,    | for the wires of detailed routing, and its     |
|        | 122 and 120 after the 8th to 13th), too many to clear within | budget still comes from synthesis.             |
|        | the limit of 40 iterations. Every violation in the report of |                                                |
|        | the 10th iteration (shorts, end-of-line keep-outs, cut and   |                                                |
|        | metal spacing on M2 to M7) lies within 1.7 um of a die edge. |                                                |
|        | A run at 40 % utilization with the limit of 40 % placed      |                                                |
|        | 7,703 hold buffers and still had 125 overflowing global      |                                                |
|        | routing edges, every one within 5 um of a die edge, after 25 |                                                |
|        | extra iterations when it was stopped. The best figure is     |                                                |
|        | that of revision 6f558cc, before the constraints of revision |                                                |
|        | 8dc074b: 40 % utilization, 2,820 hold buffers, setup slack   |                                                |
|        | 0.1 ps at WC and hold slack 10.1 ps at BC after global       |                                                |
|        | routing, and one violation left in the 53rd detailed routing |                                                |
|        | iteration, a short on M6 between the wire of fld_i[470] and  |                                                |
|        | that of a front_coef_q pin 0.2 um from the left die edge.    |                                                |
+--------+--------------------------------------------------------------+------------------------------------------------+
| K50    | CTS does not clock the RAM macros within the clock arrivals  | CTS gives the macros a tree of their own with  |
|        | of the registers with the stock clock_tree_synthesis         | a few sinks spread over the die, and its       |
|        | options, so every unit or piece with macros fails the clock  | balancing step matches the mean arrival of the |
|        | arrival check of make pnr. The flow keeps                    | two trees, not their ranges, so the spread of  |
|        | -sink_clustering_enable -repair_clock_nets, with which CTS   | the macros' own tree (up to 196 ps) reaches    |
|        | balances the macro clock tree against the register tree.     | past the registers' at one end. Clocking each  |
|        | After CTS, sgb_tree_level (revision 4207d82) has its         | macro from a buffer of the register tree, or   |
|        | register clock pins at 246.1 to 396.0 ps at WC and 165.7 to  | counting the macro skew in the split path      |
|        | 297.8 ps at BC and its four node bank macros at 262.8 to     | budgets of the macro inputs, is a design       |
|        | 290.4 ps and 156.8 to 182.4 ps (8.9 ps early at BC). After   | decision that has not been taken. The tree     |
|        | CTS, sgb_context_mgr.rest has its registers at 543.1 to      | level's layouts are described in K43.          |
|        | 705.9 ps and 363.8 to 505.1 ps and its 15 macro clock pins   |                                                |
|        | at 603.5 to 725.1 ps and 437.0 to 563.4 ps (19.2 and 58.3 ps |                                                |
|        | late). Other options were run through CTS on the same        |                                                |
|        | placements. -no_insertion_delay (the earlier setting) put    |                                                |
|        | the tree level's macros inside the register arrivals only    |                                                |
|        | because those spread over 124.5 ps at WC (223.2 to 347.7     |                                                |
|        | ps), and put the context manager piece's macros up to 177.5  |                                                |
|        | ps after its latest register with 7,770 hold buffers.        |                                                |
|        | -balance_levels changed nothing, because this version of the |                                                |
|        | tool ignores it as obsolete (warning CTS-0132).              |                                                |
|        | -macro_clustering_max_diameter 20 brought the context        |                                                |
|        | manager piece closest (macros at 516.4 to 712.3 ps against   |                                                |
|        | registers at 533.7 to 696.8 ps at WC, 388.5 to 518.8 ps      |                                                |
|        | against 363.2 to 504.7 ps at BC) but took 6,153 hold buffers |                                                |
|        | in CTS against 1,784. -macro_clustering_size 2 with a 50 um  |                                                |
|        | diameter put the macros at 511.9 to 815.0 ps at WC with      |                                                |
|        | 6,736 hold buffers, and -macro_clustering_size 1 stopped CTS |                                                |
|        | with a segmentation fault.                                   |                                                |
+--------+--------------------------------------------------------------+------------------------------------------------+
| K51    | sgb_eval_queue.rest fails on router DRC violations alone.    | With a pin on every track of M4 and M6 and of  |
|        | With the current constraints (revision 4207d82, make pnr-    | M5 and M7, a wire that cannot leave a pin on   |
|        | unit UNIT=sgb_eval_queue.rest, eight threads) it met hold in | its own track has to cross the pin tracks of   |
|        | CTS with 824 hold buffers and passed global routing with     | the other layer of the pair, and the router    |
|        | setup slack 88.3 ps and hold slack 12.9 ps (39,114 cells).   | did not resolve this within 40 iterations (in  |
|        | Detailed routing ended at its 40-iteration limit with every  | the DRC reports of every fifth iteration from  |
|        | net routed, setup slack 113.8 ps at WC, hold slack 9.2 ps at | the 15th on, every violation lies within 0.5   |
|        | BC and 3 shorts within 0.25 um of the left and right die     | um of the die edge, and from the 30th on all   |
|        | edges (read_code with stored_code on M4 and M6, and          | are shorts). Pins two tracks apart would size  |
|        | eval_i[2077] with head_etag_o[25] on M6), after 104 minutes  | these pieces' dies by their pins again (about  |
|        | at a peak of 13.6 GB. With the constraints before revision   | four times the core area), and fewer cut ports |
|        | 8dc074b it failed twice the same way. The second of those,   | would need other piece boundaries; neither was |
|        | at revision 1b4b217, ended detailed routing at its           | tried.                                         |
|        | 40-iteration limit with 3 violations, every net routed,      |                                                |
|        | setup slack 101.3 ps at WC and hold slack 8.6 ps at BC       |                                                |
|        | (36,075 cells, 2,352 hold buffers), and all three were       |                                                |
|        | shorts within 0.25 um of the die edge. With the minimum      |                                                |
|        | delays of revision 8dc074b (input 0) it stopped twice before |                                                |
|        | detailed routing, on the 7,660 and 11,971 hold buffers that  |                                                |
|        | its inputs then needed. sgb_feature_unit.rest (K49) ends the |                                                |
|        | same way, and sgb_tree_level (K43) ended at revision e695031 |                                                |
|        | with 3 shorts on M7 at the die edge and a spacing violation  |                                                |
|        | beside a macro.                                              |                                                |
+--------+--------------------------------------------------------------+------------------------------------------------+
| K54    | The MAC model of the testbench spaces frames by 24 byte      | The figures of section 17 hold at the          |
|        | times besides the delivered bytes, while the frames carry no | specified rate by the arithmetic of the issue  |
|        | FCS. Line rate counts 20 byte times and the FCS only when it | interval (8.64 cycles per 32-byte evaluation   |
|        | is delivered (Interface Specification, section 2.3), so the  | against 8), but no test has been run at that   |
|        | tests at line rate run about 4 byte times per frame slower   | pacing.                                        |
|        | than it.                                                     |                                                |
+--------+--------------------------------------------------------------+------------------------------------------------+
| K55    | The layouts do not time the logic of sgb_top itself (the     | make pnr lays out units and pieces alone,      |
|        | reset synchronizer and the glue between units), and a path   | because the block is far past the size of one  |
|        | across a unit port is closed by the two units each against   | layout here (README, Layout).                  |
|        | its own reference register, so clock skew between two units  |                                                |
|        | beyond the 50 ps uncertainty is not checked.                 |                                                |
+--------+--------------------------------------------------------------+------------------------------------------------+
| K57    | make pnr checks no max slew or max capacitance. The finish   | syn/pnr_report.py reads setup and hold slack,  |
|        | report of sgb_tree_level at revision e695031 (make pnr-unit  | router DRC violations, unrouted nets and clock |
|        | UNIT=sgb_tree_level) shows three input buffers above the 320 | arrivals only. A slew and capacitance check    |
|        | ps max slew limit, the worst at 345.9 ps. That of            | has not been added.                            |
|        | sgb_error_mgr.rest at revision b4c6fbf shows 22 cell input   |                                                |
|        | pins above the limit, the worst at 357.8 ps, and no          |                                                |
|        | capacitance or fanout violation. That of sgb_leaf_reduce at  |                                                |
|        | revision 984a17f shows 29 pins above the limit, the worst at |                                                |
|        | 412.9 ps, at output buffers and in the read hold logic of    |                                                |
|        | the leaf banks, and no capacitance or fanout violation. That |                                                |
|        | of sgb_ram_1r1w at revision 06b3e6c shows 32 pins above the  |                                                |
|        | limit, the worst at 364.9 ps, at the inputs of buffers that  |                                                |
|        | placement inserted, among them the write address tree of its |                                                |
|        | worst setup path, and no capacitance or fanout violation.    |                                                |
|        | That of sgb_context_mgr.rest at revision 984a17f shows 8     |                                                |
|        | pins in its state path above the limit, the worst at 338.6   |                                                |
|        | ps, and no capacitance or fanout violation. That of          |                                                |
|        | sgb_field_extractor.rest at revision ae65ff5 shows 4 cell    |                                                |
|        | input pins in its field tables above the limit, the worst at |                                                |
|        | 322.0 ps, and no capacitance or fanout violation. Those of   |                                                |
|        | sgb_msg_framer, sgb_ingress_buffer, sgb_feature_update.rest  |                                                |
|        | and sgb_ingress_parser at revisions e695031, 3f54223,        |                                                |
|        | b5570a0 and 083cb68, and of sgb_context_ring and             |                                                |
|        | sgb_feature_tables at revision ae65ff5, show no slew,        |                                                |
|        | capacitance or fanout violation. The other layouts' finish   |                                                |
|        | reports have not been read for these checks.                 |                                                |
+--------+--------------------------------------------------------------+------------------------------------------------+
| K58    | The reference model counts and queues only the first         | The model stops at the first word, which is    |
|        | uncorrectable node or leaf word on one evaluation's path,    | enough to suppress the evaluation and affect   |
|        | while the Interface Specification (section 14.5) counts      | the slot. A rule for the order of the other    |
|        | every word read. No test places two uncorrectable words on   | words was not written.                         |
|        | one path, so the two have not been compared.                 |                                                |
+--------+--------------------------------------------------------------+------------------------------------------------+
| K61    | sgb_ram_1r1w (the evaluation queue storage, 4 words of 2,190 | The split path rows of we_i and waddr_i give   |
|        | bits) fails setup after two attempts with the current        | the RAM 600 ps to the enables of 8,760 word    |
|        | constraints (make pnr-unit UNIT=sgb_ram_1r1w). The first, at | register bits, and the hold buffers that every |
|        | revision ae65ff5, stopped in the hold repair of CTS at the   | write data bit takes raise the utilization to  |
|        | limit of 20 % of the instances with 9,757 hold buffers       | 47.9 %. The driving part has room (the queue's |
|        | (RSZ-0060). The second, at revision 06b3e6c with a limit of  | 216 ps after head_pop_i at 1,200 ps, the error |
|        | 40 %, placed 12,593 hold buffers, routed every net with 0    | manager's 488 ps), so an earlier split gives   |
|        | DRC violations and hold slack 6.2 ps at BC, and missed setup | the RAM the time it lacks by arithmetic. It    |
|        | at WC by 36.6 ps (total -1,405.8 ps on 99 endpoints), with   | was not made, because it changes the output    |
|        | 61,457 cells, 47.9 % utilization, 46 minutes on eight        | budgets of sgb_eval_queue.rest and             |
|        | threads and 19.6 GB. Its worst path runs from waddr_i[0],    | sgb_error_mgr.rest, whose layouts would have   |
|        | which arrives at 2,475 ps by its split path row, through the | to be run again.                               |
|        | input buffer, three buffers of the address tree and the word |                                                |
|        | enable to mem_q[0][319]. With the constraints before         |                                                |
|        | revision 8dc074b it passed with 18.0 ps and 8,226 hold       |                                                |
|        | buffers (revision 0d2aede).                                  |                                                |
+--------+--------------------------------------------------------------+------------------------------------------------+
