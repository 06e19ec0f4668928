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
| K2     | make pnr has laid out few units with the current SDC and     | A layout of 16,000 to 24,000 cells takes about |
|        | flow (port clock latency, 50 ps hold repair margin, macros 5 | 1.5 to 2 hours on this machine shared with     |
|        | um apart horizontally). sgb_decision passes (make pnr-unit   | other work, most of it in detailed routing,    |
|        | UNIT=sgb_decision: 23,523 cells, setup slack 116.6 ps at WC, | and one layout runs at a time, because a       |
|        | hold slack 11.3 ps at BC, 0 DRC violations, 0 unrouted       | layout of about 60,000 cells takes about 18 GB |
|        | nets), from the RTL before its scrub pass and count outputs  | and the machine has 24 GB. The remaining units |
|        | were registered. sgb_model_store, laid out again at the      | are laid out in the order of PNR_UNITS.        |
|        | revision of the release read, met setup and hold at both     |                                                |
|        | corners with 0 DRC violations and 0 unrouted nets (8,939     |                                                |
|        | cells, setup slack 236.3 ps at WC, hold slack 31.7 ps at BC, |                                                |
|        | 1,115 hold buffers), but its earliest register clock         |                                                |
|        | arrival, 66.4 ps, lies below the 74 ps that the SDC then     |                                                |
|        | gave, so make pnr-unit fails it; the SDC now gives 66 ps and |                                                |
|        | the unit has not been run with it. sgb_ingress_buffer passed |                                                |
|        | with the earlier SDC and has not been rerun. The first       |                                                |
|        | layout of sgb_tree_level stopped in CTS (DPL-0036, hold      |                                                |
|        | buffers on the pins behind its node-bank macros found no     |                                                |
|        | site) with one setup endpoint unrepaired, the path from      |                                                |
|        | position_i to next_position_o, 521 ps short after placement. |                                                |
|        | Its second attempt, with the macros 5 um apart and that path |                                                |
|        | registered in the level, passed CTS with worst setup slack   |                                                |
|        | -66.4 ps on the compare loop from feature_i to               |                                                |
|        | next_position_o, which crosses the cut, and 4,057 hold       |                                                |
|        | buffers after CTS, and passed global routing without         |                                                |
|        | overflow. It had not finished detailed routing at this       |                                                |
|        | revision (K43). Not laid out with the current flow:          |                                                |
|        | sgb_regfile, sgb_msg_framer, sgb_ingress_parser,             |                                                |
|        | sgb_leaf_reduce, sgb_error_mgr, and the pieces of the four   |                                                |
|        | units above about 60,000 cells at reduced size               |                                                |
|        | (sgb_tree_lane.rest, sgb_eval_queue.rest, sgb_ram_1r1w,      |                                                |
|        | sgb_tree_array.rest; sgb_feature_lane, sgb_fp_fma_bf16,      |                                                |
|        | sgb_fp_mul_bf16, sgb_feature_tables,                         |                                                |
|        | sgb_feature_update.rest, sgb_feature_results,                |                                                |
|        | sgb_feature_unit.rest; sgb_field_lane,                       |                                                |
|        | sgb_field_extractor.rest; sgb_context_ring,                  |                                                |
|        | sgb_context_mgr.rest). The three feature unit pieces made by |                                                |
|        | its split are estimated at 31,000, 3,400 and 19,000 cells    |                                                |
|        | from their registers and selects and have not been           |                                                |
|        | synthesized. A path that crosses a cut, such as a level's    |                                                |
|        | compare into the read address of the level two below, is     |                                                |
|        | timed in each piece against the port delays of the SDC       |                                                |
|        | rather than against the part of the cycle that the other     |                                                |
|        | piece leaves, so no layout times it whole. Only make synth   |                                                |
|        | does.                                                        |                                                |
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
| K43    | sgb_tree_level misses setup in layout after two attempts     | The failing path runs from the feature vector  |
|        | (make pnr-unit UNIT=sgb_tree_level). The second attempt      | inputs through the 64-to-1 feature select and  |
|        | passed CTS and global routing without overflow, and the      | the compare to next_position_o. In the lane it |
|        | worst setup slack at WC was -66.4 ps after CTS and -201.1 ps | is one register-to-register cycle that ends in |
|        | after global routing (total -4,505.2 ps), on                 | the read address of the level two below. Cut   |
|        | next_position_o, with 4,752 hold buffers. Detailed routing   | out alone, the level gives that path both port |
|        | had not finished at this revision. The first attempt stopped | budgets of the SDC, 30 % of the period at each |
|        | in CTS (DPL-0036).                                           | end, and about 4,800 pins around a die that    |
|        |                                                              | its four node-bank macros fill, so it has      |
|        |                                                              | about 1,000 ps for the select, the compare and |
|        |                                                              | the wires. The whole lane times it only in     |
|        |                                                              | make synth.                                    |
+--------+--------------------------------------------------------------+------------------------------------------------+
