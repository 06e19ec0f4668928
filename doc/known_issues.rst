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
|        | (test_latency_32b), 61 cycles for A, B, A in frames of six   | this limit and the target is unchanged.        |
|        | 16-byte messages, three of them evaluating                   |                                                |
|        | (test_aba_min_spacing), and 83 cycles for six full           |                                                |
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
| K3     | proof:ctx, the context manager proof of make formal, does    | The induction still fails on an invariant of   |
|        | not close. Its k-induction ends UNKNOWN, so its speculation  | the extractor model (Test Plan, section 5.4),  |
|        | properties are checked only in its Verilator run and in      | and no bounded run from reset reaches a        |
|        | every top-level test. It also leaves out the words a lookup  | lookup, because the symbol table takes 16,384  |
|        | returns, the lost map word path and any bound on the cycles  | cycles to initialize. make formal reports the  |
|        | of a lookup, commit or drain. The instrument map is proved.  | proof as a known failure, not as a pass.       |
+--------+--------------------------------------------------------------+------------------------------------------------+
| K13    | make gls completes neither gate-level run of the reduced     | The build machine is shared and had 11 to 14   |
|        | netlist (1,503,420 cells and 146,480 flops). Icarus and      | GB free. The tree array (570,015 cells) and    |
|        | Verilator were each stopped at 7 to 15 GB while still        | the feature unit (547,343 cells) make up three |
|        | reading it, with the cells given either as the ASAP7 cell    | quarters of the netlist, and the simulators    |
|        | models or as their Liberty functions, so no result exists    | had taken up to 10 KB for each cell when       |
|        | for test_basic on the netlist or for the reset from unknown  | stopped. The runs need a machine with more     |
|        | state.                                                       | memory or a smaller netlist.                   |
+--------+--------------------------------------------------------------+------------------------------------------------+
