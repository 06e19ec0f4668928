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
|        | exceed the 56-cycle latency target (16-byte stream 60        | cycles, which 8 trees per lane fix, so shorter |
|        | cycles, 24-byte stream 57 cycles, A, B, A at 16-byte spacing | evaluating messages queue. The specification   |
|        | 59 cycles, measured by test_latency_32b and                  | states this limit and the target is unchanged. |
|        | test_aba_min_spacing).                                       |                                                |
+--------+--------------------------------------------------------------+------------------------------------------------+
| K2     | make synth and make pnr have not been run. No cell count,    | Not reached yet. Pipeline depths follow the    |
|        | timing or layout result exists, and syn/ holds only the      | latency budget, but no path has been timed at  |
|        | configuration, the constraints and the elaboration script.   | 320 MHz on ASAP7.                              |
+--------+--------------------------------------------------------------+------------------------------------------------+
| K3     | The coverage and formal targets do not exist yet, so CI runs | Not built yet. Every unit now runs at the top  |
|        | lint, test, elab and the mutants of the units listed in      | level, so these targets are due.               |
|        | dv/mutants/ci_units.txt.                                     |                                                |
+--------+--------------------------------------------------------------+------------------------------------------------+
| K4     | A packet processed while a program table word is             | The framer commits the sequence state before   |
|        | uncorrectable aborts its state updates, but its sequence     | the corrupt word is found downstream. The      |
|        | number and epoch still advance, so those updates are lost    | specification (section 14.4) tells software to |
|        | without a declared gap.                                      | refresh the instruments after TABLE_CORRUPT. A |
|        |                                                              | design fix (all partitions stale) is open.     |
+--------+--------------------------------------------------------------+------------------------------------------------+
| K5     | A unit that sees several ECC events in one cycle reports one | Each unit has one fault port. The              |
|        | fault (tree array, leaf banks, decision unit, extractor      | specification does not yet state the merging   |
|        | tables), so the per-array ECC counters can undercount when   | rule.                                          |
|        | several lanes fail together.                                 |                                                |
+--------+--------------------------------------------------------------+------------------------------------------------+
| K6     | The error manager drops a fault whose source still has a     | Each source has a one-entry holding stage. The |
|        | fault held from the previous cycle, and sets OVERFLOW, even  | specification drops faults only on a full      |
|        | when the queue is not full.                                  | queue.                                         |
+--------+--------------------------------------------------------------+------------------------------------------------+
| K7     | The field extractor accepts a field with OFFSET below 4 (it  | Found by reading the extractor against the     |
|        | reads message header bytes) and looks up a symbol field of   | specification. No test configures such a type  |
|        | any KIND, where the specification makes such a field         | yet.                                           |
|        | unusable and a symbol field of a KIND other than 3 a         |                                                |
|        | MSG_FORMAT skip.                                             |                                                |
+--------+--------------------------------------------------------------+------------------------------------------------+
| K8     | The context manager's instrument-to-buffer map carries       | The map was added by the protocol model's      |
|        | SECDED but is not scrubbed and has no array id for error     | findings after the array list was fixed.       |
|        | injection. An uncorrectable map word can lose the            |                                                |
|        | instrument's earlier updates in the same packet.             |                                                |
+--------+--------------------------------------------------------------+------------------------------------------------+
| K9     | The context manager's retry after a full speculative context | A planted fault in that path survived the      |
|        | buffer (re-read of the map and the state row) is not         | context unit test and the pipeline model.      |
|        | exercised by any test.                                       |                                                |
+--------+--------------------------------------------------------------+------------------------------------------------+
| K10    | Node array initialization writes do not take an armed error  | Only reachable by arming ECC_INJECT during     |
|        | injection, although the specification lists initialization   | initialization. Not tested.                    |
|        | among the writers.                                           |                                                |
+--------+--------------------------------------------------------------+------------------------------------------------+
| K11    | The model store and the error manager have no unit testbench | Not written yet.                               |
|        | in the repository. They are exercised only by the top-level  |                                                |
|        | tests.                                                       |                                                |
+--------+--------------------------------------------------------------+------------------------------------------------+
| K12    | The scrub target (every array word scrubbed within 10 ms at  | Not written yet. Scrub passes are visible in   |
|        | line rate) is not measured by any test.                      | the error manager's SCRUB_PASSES registers.    |
+--------+--------------------------------------------------------------+------------------------------------------------+
| K13    | No gate-level simulation of a synthesized netlist has been   | Depends on make pnr (K2).                      |
|        | run.                                                         |                                                |
+--------+--------------------------------------------------------------+------------------------------------------------+
| K15    | The context manager (about 640 lines of logic) is past the   | Four submodules were split out. A further      |
|        | guide of about 600 lines per module.                         | split is open.                                 |
+--------+--------------------------------------------------------------+------------------------------------------------+
