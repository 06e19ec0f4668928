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
| K3     | proof:ctx, the context manager proof of make formal, does    | The induction still fails on an invariant of   |
|        | not close. Its k-induction ends UNKNOWN, so its speculation  | the extractor model (Test Plan, section 5.4),  |
|        | properties are checked only in its Verilator run and in      | and no bounded run from reset reaches a        |
|        | every top-level test. It also leaves out the words a lookup  | lookup, because the symbol table takes 16,384  |
|        | returns, the lost map word path and any bound on the cycles  | cycles to initialize. make formal reports the  |
|        | of a lookup, commit or drain. The instrument map is proved.  | proof as a known failure, not as a pass.       |
+--------+--------------------------------------------------------------+------------------------------------------------+
| K13    | make gls completes neither gate-level run of the reduced     | Earlier runs, with a module per cell, were     |
|        | netlist (1,503,420 cells and 146,480 flops in the earlier    | stopped at 7 to 15 GB while the simulators     |
|        | make synth). The runs now take the netlist flattened into    | were still reading the netlist. The tree array |
|        | one module of gate primitives. On the register file's        | (570,015 cells) and the feature unit (547,343  |
|        | netlist (13,377 cells) this gave 32,406 gates, which Icarus  | cells) make up three quarters of it. In this   |
|        | compiled in 27 s with 65 MB above its base, so about 3.6     | revision the shared machine had no free memory |
|        | million gates, 7 GB and an hour of compiling are expected    | for about an hour, and the synthesis was held  |
|        | for the whole netlist. That is an estimate, not a            | for that time. Each step of make gls is        |
|        | measurement. The synthesis of the reduced netlist for make   | limited to 12 GB (SGB_GLS_LIMIT_GB).           |
|        | gls was started in this revision and was stopped before it   |                                                |
|        | finished, so no result exists for test_basic on the netlist  |                                                |
|        | or for the reset from unknown state.                         |                                                |
+--------+--------------------------------------------------------------+------------------------------------------------+
| K34    | Error injection into the TYPE and FIELD arrays flips bits    | The behaviour was kept when the field table    |
|        | only in host writes. Section 14.6 of the specification says  | moved into a RAM row, and the reference model  |
|        | that an armed flip lands in the next codeword written by any | and the tests follow it. Found by reading the  |
|        | writer, and initialization writes and corrected write-backs  | extractor, not by a test.                      |
|        | of these arrays never take it.                               |                                                |
+--------+--------------------------------------------------------------+------------------------------------------------+
| K35    | SCRUB_BUBBLES is reported by the top-level tests but         | The counter depends on issue timing, so the    |
|        | compared with nothing. In the last run it was 3,358 in       | reference model reports it instead of          |
|        | test_scrub_line_rate and 4 in test_latency_16b_frames, and 0 | comparing it. Its increment is checked only in |
|        | in test_scrub_full_rate and test_throughput_20000, where     | the tree lane unit test.                       |
|        | 32-byte messages leave the full tree array free issue        |                                                |
|        | cycles.                                                      |                                                |
+--------+--------------------------------------------------------------+------------------------------------------------+
| K36    | When dv/run_tests.py stops a build at its time limit, the    | The runner ends the make process but not its   |
|        | C++ compiler processes of that build keep running.           | process group. Seen while several builds       |
|        |                                                              | shared one machine.                            |
+--------+--------------------------------------------------------------+------------------------------------------------+
