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
|        | exceed the 56-cycle latency target. The worst latency is 60  | cycles, which 8 trees per lane fix, so shorter |
|        | cycles for 16-byte messages in ten frames of four and 57     | evaluating messages queue, and a full queue    |
|        | cycles for 24-byte messages in ten frames of six             | drops the evaluation. The specification states |
|        | (test_latency_32b), 59 cycles for A, B, A in frames of six   | this limit and the target is unchanged.        |
|        | 16-byte messages, three of them evaluating                   |                                                |
|        | (test_aba_min_spacing), and 80 cycles for six full           |                                                |
|        | 1,500-byte frames of 91 16-byte evaluating messages back to  |                                                |
|        | back, where 249 of the 546 evaluations are dropped           |                                                |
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
|        | started and were in detailed routing or earlier when this    | its port, while the clock tree reaches the     |
|        | list was written. After global routing, setup slack at WC    | registers 125 to 290 ps after it at WC, so     |
|        | was 247.5 ps for sgb_decision (16,870 cells), 982.3 ps for   | every input bit that feeds a register needs a  |
|        | sgb_regfile (22,782 cells) and 152.9 ps for sgb_msg_framer   | chain of buffers (sgb_decision has 286 input   |
|        | (24,932 cells), with hold slack of about 10 ps.              | bits).                                         |
|        | sgb_tree_array, sgb_leaf_reduce, sgb_context_mgr and         |                                                |
|        | sgb_error_mgr have not been run, nor have sgb_feature_unit   |                                                |
|        | and sgb_field_extractor, whose tables are being moved into   |                                                |
|        | RAM macros. Hold repair still adds many buffers after CTS:   |                                                |
|        | 4,367 in sgb_decision with the write stage (16,863 cells     |                                                |
|        | after CTS), 4,247 without it and 5,786 with the previous     |                                                |
|        | clock tree (make pnr-unit UNIT=sgb_decision PNR_STAGE=cts),  |                                                |
|        | 5,421 in sgb_regfile (13,377 cells from synthesis) and 3,727 |                                                |
|        | in sgb_msg_framer.                                           |                                                |
+--------+--------------------------------------------------------------+------------------------------------------------+
| K3     | make formal proves the fault queue of the error manager only | An unbounded proof of the fault queue's        |
|        | to a depth of 12 cycles from reset, which does not reach the | counting properties ran for more than 8        |
|        | wrap of its read pointer. The context manager is proved only | minutes without closing, and a 200,000-cycle   |
|        | in its ring: at most one speculative version of an           | simulation of the same property module covers  |
|        | instrument is checked by an assertion in simulation, and the | the wrap (Test Plan, section 5.4). A proof of  |
|        | instrument map has no proof.                                 | the whole context manager has not been         |
|        |                                                              | attempted.                                     |
+--------+--------------------------------------------------------------+------------------------------------------------+
| K12    | The scrub target is not met as measured with 32-byte         | The reduced tree array issues one evaluation   |
|        | evaluating messages at line rate in the reduced              | every 32 cycles, so this traffic overloads it  |
|        | configuration: test:test_scrub_line_rate saw no complete     | four times (172,207 of 236,153 evaluations     |
|        | pass of the NODE and LEAF arrays in 2,045,118 cycles (6.39   | dropped) and its active-slot banks are free    |
|        | ms at 320 MHz), so SCRUB_PASSES did not advance. The other   | only in the gaps that a 4,096-cycle wait       |
|        | arrays passed, the longest in 1,050,960 cycles (SYMBOL), and | forces. At full size the same traffic keeps    |
|        | the test ends when they have, after at least 1.2 million     | the tree array busy for about 92% of its issue |
|        | cycles. With the tree array as busy as at full-size line     | cycles. The reduced measurement with that load |
|        | rate (test_scrub_issue_load) every array passed and the      | is therefore taken as the figure, and the      |
|        | scaled round is 1,053,924 cycles (3.29 ms). The scaling is   | line-rate test stays listed until the target   |
|        | stated in the README.                                        | is measured at full size.                      |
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
|        | gls was started in this revision and had not finished when   |                                                |
|        | this list was written, so no result exists for test_basic on |                                                |
|        | the netlist or for the reset from unknown state.             |                                                |
+--------+--------------------------------------------------------------+------------------------------------------------+
| K27    | A MODEL_CMD write of one node into a pair word that holds an | The specification does not say what such a     |
|        | uncorrectable error counts the ECC event and writes the pair | write does. A rule is needed first (for        |
|        | back with the other node as it was read, so that node is     | example, refuse the write or retire the slot,  |
|        | corrupt with no fault of its own until the next read or      | as a read does). test_model_read avoids the    |
|        | scrub of the word finds it.                                  | case.                                          |
+--------+--------------------------------------------------------------+------------------------------------------------+
| K28    | Sections 2.5 and 15.3 do not settle whether a HOST_READ or   | Found while writing the host port tests. Not   |
|        | HOST_CLEAR command written before STATUS.INIT_DONE is held   | settled in the specification yet.              |
|        | at the write or answered at once with BUSY set. The RTL      |                                                |
|        | holds the write, and no test checks either.                  |                                                |
+--------+--------------------------------------------------------------+------------------------------------------------+
| K29    | Accesses to the unused addresses of the filter window        | The register file holds an access by window    |
|        | (0x0280 to 0x02FF) and refusals that a client decides (a     | and offset. These cases were left as they were |
|        | SYMBOL_ENTRY slot or THR_INSTR instrument out of range, an   | when the hold was narrowed to the array        |
|        | unknown MODEL_CMD code) wait for initialization, although    | registers.                                     |
|        | section 2.5 can be read to have them answer at once.         |                                                |
+--------+--------------------------------------------------------------+------------------------------------------------+
| K30    | sgb_feature_unit synthesized alone (make synth-unit          | The SDC gives a unit's inputs 30% of the       |
|        | UNIT=sgb_feature_unit) misses 320 MHz by 70 ps on the cone   | period. In the full instance fld_i leaves a    |
|        | from the message type in fld_i through the table read and    | register of the extractor, and the same cone   |
|        | the update-program decode into the first multiplier stage.   | is the worst path of make synth with 378.8 ps  |
|        | make pnr will see the same path for this unit.               | of slack. Registering fld_i would add a cycle  |
|        |                                                              | of latency.                                    |
+--------+--------------------------------------------------------------+------------------------------------------------+
