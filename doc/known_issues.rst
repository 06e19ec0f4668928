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
| K2     | make pnr runs the units one at a time at reduced size. Three | Hold repair put 18 buffers on the failing      |
|        | of the twelve are routed. sgb_model_store and                | path. The macros' clock pins are reached up to |
|        | sgb_ingress_buffer pass. sgb_decision has no DRC violation   | 200 ps after the registers', and the 50 ps     |
|        | or unrouted net but misses setup by 23.6 ps at WC on one     | clock uncertainty also applies to hold, so     |
|        | path, from score_i through the output FIFO's SECDED encoder  | hold repair added 5,786 buffers to the         |
|        | and error injection to its RAM macro. The other nine units   | decision unit. Detailed routing took 17 to 45  |
|        | have not been run.                                           | minutes for each of the three smallest units   |
|        |                                                              | on a shared machine, so the larger units did   |
|        |                                                              | not fit in the run.                            |
+--------+--------------------------------------------------------------+------------------------------------------------+
| K3     | make formal proves the fault queue of the error manager only | An unbounded proof of the fault queue's        |
|        | to a depth of 12 cycles from reset, which does not reach the | counting properties ran for more than 8        |
|        | wrap of its read pointer. The context manager is proved only | minutes without closing, and a 200,000-cycle   |
|        | in its ring: at most one speculative version of an           | simulation of the same property module covers  |
|        | instrument is checked by an assertion in simulation, and the | the wrap (Test Plan, section 5.4). A proof of  |
|        | instrument map has no proof.                                 | the whole context manager has not been         |
|        |                                                              | attempted.                                     |
+--------+--------------------------------------------------------------+------------------------------------------------+
| K13    | make gls completes neither gate-level run of the reduced     | The build machine is shared and had 11 to 14   |
|        | netlist (1,503,420 cells and 146,480 flops). Icarus and      | GB free. The tree array (570,015 cells) and    |
|        | Verilator were each stopped at 7 to 15 GB while still        | the feature unit (547,343 cells) make up three |
|        | reading it, with the cells given either as the ASAP7 cell    | quarters of the netlist, and the simulators    |
|        | models or as their Liberty functions, so no result exists    | had taken up to 10 KB for each cell when       |
|        | for test_basic on the netlist or for the reset from unknown  | stopped. The runs need a machine with more     |
|        | state.                                                       | memory or a smaller netlist.                   |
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
| K31    | test:test_no_array_access_timing fails: the accesses that    | The register file of this revision holds these |
|        | reach no array (unused filter and type addresses, refused    | accesses until initialization ends (K29). The  |
|        | SYMBOL_ENTRY, THR_INSTR and MODEL_CMD writes, ACTIVATE and   | test passes once it answers them at once,      |
|        | REVERT) are held until initialization ends, about 16,380     | before INIT_DONE as after it.                  |
|        | cycles, and get the right response only then. The test holds |                                                |
|        | them to the 4 cycles of the registers that answer at once,   |                                                |
|        | which took 1 to 3 cycles in the same run. The reduced and    |                                                |
|        | the full_lanes configuration fail alike.                     |                                                |
+--------+--------------------------------------------------------------+------------------------------------------------+
| K32    | test:test_err_model_write fails: after a MODEL_CMD WRITE of  | The model store of this revision writes the    |
|        | node 9 into a pair word that holds an uncorrectable error,   | pair back with the sibling as read (K27). The  |
|        | node 10 reads back as it was before (threshold 3.5, control  | test passes once the write stores the sibling  |
|        | word 0x10C) where the test expects it stored empty, and the  | empty.                                         |
|        | verify that follows fails its CRC. The ECC count and the     |                                                |
|        | ECC_UNCORRECTED entry of the write matched. The reduced and  |                                                |
|        | the full_lanes configuration fail alike.                     |                                                |
+--------+--------------------------------------------------------------+------------------------------------------------+
| K33    | test:test_host_command_before_init fails: after a reset and  | Found by this test. The word valid bits of     |
|        | a HOST_CLEAR of an unknown symbol, with no HOST_READ since   | STATE_VALID keep their value over a reset, or  |
|        | the reset, STATE_VALID reads 0x000064DC where section 15.8   | are loaded by a host operation that returns no |
|        | gives its reset value 0. The same value was read after the   | result.                                        |
|        | HOST_READ of an unknown symbol before the reset. The holding |                                                |
|        | of both commands until INIT_DONE (about 16,370 cycles),      |                                                |
|        | their OKAY, BUSY and HOST_OPS matched. The reduced and the   |                                                |
|        | full_lanes configuration fail alike.                         |                                                |
+--------+--------------------------------------------------------------+------------------------------------------------+
