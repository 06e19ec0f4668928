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
|        | (22,782 cells) and 152.9 ps for sgb_msg_framer (24,932       | bits).                                         |
|        | cells), with hold slack of about 10 ps. sgb_tree_array,      |                                                |
|        | sgb_leaf_reduce, sgb_context_mgr and sgb_error_mgr have not  |                                                |
|        | been run, nor have sgb_feature_unit and sgb_field_extractor, |                                                |
|        | whose tables were moved into RAM macros in this revision.    |                                                |
|        | Hold repair still adds many buffers after CTS: 4,367 in      |                                                |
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
| K37    | The fault entries OUTPUT_FULL, OVERRUN and EVAL_QUEUE_FULL   | Found by the tests named. No earlier test      |
|        | carry the id of the OUT_FIFO (13), INGRESS_BUF (1) and       | compared the ARRAY field of these three        |
|        | EVAL_QUEUE (9) array in ARRAY, where the Interface           | faults. Records, counters and the other fields |
|        | Specification, section 14.5, gives 0 for every fault that is | of the entries match the model.                |
|        | not a memory fault (test:test_cross_swap_stall_retract,      |                                                |
|        | test:test_cross_flow_fault_entries).                         |                                                |
+--------+--------------------------------------------------------------+------------------------------------------------+
| K38    | The reference model treats every armed double flip as        | Found by reading the model and by a first      |
|        | uncorrectable, while section 14.6 of the specification says  | draft of test_cross_state_error_abort, whose   |
|        | that a bit position at or beyond the width of the codeword   | bit 40 lies beyond the codeword of state word  |
|        | flips nothing.                                               | 0 and gave a correctable word in the RTL, as   |
|        |                                                              | specified. The tests keep both positions below |
|        |                                                              | 32.                                            |
+--------+--------------------------------------------------------------+------------------------------------------------+
| K39    | The testbench's wait for beat k of a frame ends at once when | Found while tracing a first draft of           |
|        | the frame before it has more than k beats and the frame      | test_cross_swap_stall_retract, in which an     |
|        | waits for its idle time, because the MAC model sets the      | ACTIVATE meant for the middle of a packet was  |
|        | frame number before the idle time and keeps the old beat     | performed before its first beat. The new tests |
|        | number.                                                      | keep the frame before a waited one shorter     |
|        |                                                              | than the beat waited for.                      |
+--------+--------------------------------------------------------------+------------------------------------------------+
| K40    | A frame that ends inside the 16-byte packet header, after    | Section 14.5 of the specification gives 0 for  |
|        | its PARTITION byte, gives a FORMAT entry whose INDEX is that | a length error before the packet header, which |
|        | byte, and the reference model expects 0                      | can mean before its first byte or before its   |
|        | (test:test_cross_format_fault_fields).                       | end. A frame that ends before the first        |
|        |                                                              | payload byte gives 0 in both. The              |
|        |                                                              | specification must say which is meant.         |
+--------+--------------------------------------------------------------+------------------------------------------------+
