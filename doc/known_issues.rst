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
| K2     | make pnr runs the units one at a time at reduced size, and   | A layout of 16,000 cells took about an hour on |
|        | only sgb_decision and sgb_model_store have been laid out     | a machine shared with the CI run. One layout   |
|        | with the port delays referenced to the clock tree, and both  | runs at a time, because a layout of about      |
|        | miss hold at BC. sgb_decision (make pnr-unit                 | 60,000 cells takes about 18 GB and the machine |
|        | UNIT=sgb_decision, 64 min) routed with 0 unrouted nets and 0 | has 24 GB. The sgb_decision layout ran with a  |
|        | router DRC violations and met setup at WC (324.4 ps, 16,292  | port clock latency of 125 to 290 ps from the   |
|        | cells, 994 hold buffers, 4,367 with the earlier SDC), but    | earlier layouts at WC. Its own clock arrival,  |
|        | missed hold at BC by 26.6 ps (total -1,880.2 ps). The        | 74 ps earliest at BC and 274 ps latest at WC,  |
|        | violations are register to macro write data paths of the     | is now in the SDC, and sgb_tree_level and      |
|        | output FIFO, which meet the macro's 50 ps hold time plus the | sgb_model_store ran with it. The hold misses,  |
|        | 50 ps uncertainty, and the resizer stopped with them         | the hold repair on the macro inputs and the    |
|        | unrepaired (RSZ-0064, worst -51.1 ps after CTS).             | placement of sgb_tree_level were not           |
|        | sgb_model_store (7,093 cells, 671 hold buffers) routed       | investigated.                                  |
|        | cleanly with setup slack 318.7 ps at WC and missed hold at   |                                                |
|        | BC by 8.9 ps (total -99.0 ps). It passed with the earlier    |                                                |
|        | SDC. The first layout of sgb_tree_level stopped in CTS,      |                                                |
|        | where detailed placement could not place 11 hold buffers     |                                                |
|        | (DPL-0036) in a floorplan that its node bank macros fill to  |                                                |
|        | about 13 % cell utilization, and one setup endpoint was left |                                                |
|        | unrepaired at that stage. sgb_ingress_buffer passed in an    |                                                |
|        | earlier run with the earlier SDC. Layouts of sgb_regfile,    |                                                |
|        | sgb_msg_framer and sgb_ingress_parser with the earlier SDC   |                                                |
|        | were stopped unfinished, and the other units and pieces have |                                                |
|        | not been run: sgb_leaf_reduce, sgb_error_mgr, and the pieces |                                                |
|        | of the four units above about 60,000 cells at reduced size   |                                                |
|        | (sgb_tree_lane.rest, sgb_eval_queue.rest, sgb_ram_1r1w and   |                                                |
|        | sgb_tree_array.rest for the tree array, sgb_feature_lane,    |                                                |
|        | sgb_fp_fma_bf16, sgb_fp_mul_bf16, sgb_feature_tables and     |                                                |
|        | sgb_feature_unit.rest for the feature unit, sgb_field_lane   |                                                |
|        | and sgb_field_extractor.rest for the extractor,              |                                                |
|        | sgb_context_ring and sgb_context_mgr.rest for the context    |                                                |
|        | manager). sgb_feature_unit.rest is still 108,384 cells in    |                                                |
|        | make synth-unit, too large for one layout, because the       |                                                |
|        | feature unit's own logic (front registers, update, back      |                                                |
|        | registers and the evaluation output with its copies of state |                                                |
|        | words into 64 features) is a single module. It needs an RTL  |                                                |
|        | split, for example of the evaluation output into a module of |                                                |
|        | its own. A path that crosses a cut, such as a level's        |                                                |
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
| K13    | make gls completes neither gate-level run of the reduced     | The flat netlist is estimated at 3.6 million   |
|        | netlist. make synth at reduced size (4 lanes, 256            | gates, and Yosys holds all of them with their  |
|        | instruments) now finishes: 1,345,068 cells, 131,155 flops    | hierarchical names at once. The tree array     |
|        | and 165 macros in 1 h 54 min, worst setup slack 323.7 ps at  | (570,439 cells) and the feature unit (447,613  |
|        | the slow corner before placement, with the port delays of    | cells) are three quarters of the netlist.      |
|        | the earlier SDC. The next step of make gls, which flattens   | Flattening each unit module in its own         |
|        | that netlist into one module of gate primitives in one Yosys | process, and keeping the units as modules of   |
|        | process, crashed at the 12 GB step limit after about 4       | the simulated netlist, would bound one step by |
|        | minutes in the flatten pass. A second run with a 20 GB limit | the largest unit. That was not tried. The      |
|        | held 16.9 GB after 8 minutes, still in the flatten pass, and | machine has 24 GB.                             |
|        | was stopped before the machine ran out of memory. So no      |                                                |
|        | result exists for test_basic on the netlist or for the reset |                                                |
|        | from unknown state.                                          |                                                |
+--------+--------------------------------------------------------------+------------------------------------------------+
| K38    | The reference model treats every armed double flip as        | Found by reading the model and by a first      |
|        | uncorrectable, while section 14.6 of the specification says  | draft of test_cross_state_error_abort, whose   |
|        | that a bit position at or beyond the width of the codeword   | bit 40 lies beyond the codeword of state word  |
|        | flips nothing.                                               | 0 and gave a correctable word in the RTL, as   |
|        |                                                              | specified. The tests keep both positions below |
|        |                                                              | 32.                                            |
+--------+--------------------------------------------------------------+------------------------------------------------+
| K41    | The last .ci/run took 60 minutes on 8 cores shared with one  | The slowdown came with this revision's changes |
|        | small layout, twice the half-hour aim, and failed only       | (the tree level modules, the context manager   |
|        | because test_scrub_full_rate under coverage ran past the     | properties bound into every top-level test,    |
|        | runner's simulation limit of 30 minutes, which is now an     | the SCRUB_BUBBLES checks), and which of them   |
|        | hour. Its full and full_lanes coverage builds took about 35  | costs the time was not measured.               |
|        | minutes each. The last landed run took 36 minutes, with the  | test_scrub_full_rate has not yet passed under  |
|        | scrub tests at 13 to 19 minutes.                             | coverage with the hour limit.                  |
+--------+--------------------------------------------------------------+------------------------------------------------+
