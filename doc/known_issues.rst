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
| K2     | make pnr runs the units one at a time at reduced size, and   | A layout took one to two hours on a machine    |
|        | no unit has been routed since the clock tree change and the  | shared with seven other jobs and at times      |
|        | output FIFO's write stage. sgb_model_store and               | without free memory. The hold buffers come     |
|        | sgb_ingress_buffer passed in an earlier run,                 | from the SDC as written, which is kept. Its 50 |
|        | sgb_ingress_buffer before the clock tree change.             | ps uncertainty also applies to hold, and 2,600 |
|        | sgb_decision missed setup by 23.6 ps in that run on the path | endpoints of the register file, which holds    |
|        | that the write stage now cuts. Layouts of sgb_decision,      | 2,713 flops, violated hold after CTS. A unit's |
|        | sgb_regfile, sgb_msg_framer and sgb_ingress_parser were      | inputs arrive 62.5 ps after the clock edge at  |
|        | started in this revision and were stopped unfinished, in     | its port, while the clock tree reaches the     |
|        | detailed routing or earlier, at the end of the working       | registers 125 to 290 ps after it at WC, so     |
|        | session. After global routing, setup slack at WC was 247.5   | every input bit that feeds a register needs a  |
|        | ps for sgb_decision (16,870 cells), 982.3 ps for sgb_regfile | chain of buffers (sgb_decision has 286 input   |
|        | (22,782 cells) and 152.9 ps for sgb_msg_framer (24,932       | bits). A layout of about 60,000 cells takes    |
|        | cells), with hold slack of about 10 ps. sgb_leaf_reduce      | about 18 GB, and the machine has 24 GB.        |
|        | (34,516 cells at reduced size in make synth-unit) and        |                                                |
|        | sgb_error_mgr have not been run. Nor have the pieces of the  |                                                |
|        | four units above about 60,000 cells at reduced size, which   |                                                |
|        | make pnr lays out as pieces: sgb_tree_level,                 |                                                |
|        | sgb_tree_lane.rest, sgb_eval_queue.rest, sgb_ram_1r1w and    |                                                |
|        | sgb_tree_array.rest for the tree array, sgb_feature_lane,    |                                                |
|        | sgb_fp_fma_bf16, sgb_fp_mul_bf16, sgb_feature_tables and     |                                                |
|        | sgb_feature_unit.rest for the feature unit, sgb_field_lane   |                                                |
|        | and sgb_field_extractor.rest for the extractor, and          |                                                |
|        | sgb_context_ring and sgb_context_mgr.rest for the context    |                                                |
|        | manager (64,946 cells at reduced size in make synth-unit).   |                                                |
|        | sgb_feature_unit.rest is still 108,384 cells in make         |                                                |
|        | synth-unit, too large for one layout, because the feature    |                                                |
|        | unit's own logic (front registers, update, back registers    |                                                |
|        | and the evaluation output with its copies of after words     |                                                |
|        | into 64 features) is a single module. It needs an RTL split, |                                                |
|        | for example of the evaluation output into a module of its    |                                                |
|        | own. A path that crosses a cut, such as a level's compare    |                                                |
|        | into the read address of the level two below, is timed in    |                                                |
|        | each piece against the port delays of the SDC rather than    |                                                |
|        | against the part of the cycle that the other piece leaves,   |                                                |
|        | so no layout times it whole. Only make synth does. Hold      |                                                |
|        | repair still adds many buffers after CTS: 4,367 in           |                                                |
|        | sgb_decision with the write stage (16,863 cells after CTS),  |                                                |
|        | 4,247 without it and 5,786 with the previous clock tree      |                                                |
|        | (make pnr-unit UNIT=sgb_decision PNR_STAGE=cts), 5,421 in    |                                                |
|        | sgb_regfile (13,377 cells from synthesis) and 3,727 in       |                                                |
|        | sgb_msg_framer.                                              |                                                |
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
