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
| K2     | make synth has not completed at full size, so no cell        | With the platform's default hierarchy, ABC's   |
|        | count, area or slow-corner timing figure exists and no path  | mapping of the feature unit's program tables   |
|        | has been fixed from a timing report. make pnr is not built.  | (sgb_feature_tables, about 134,000 cells that  |
|        |                                                              | decode every program word each cycle) ran for  |
|        |                                                              | more than 30 minutes. syn/config.mk now keeps  |
|        |                                                              | every module's hierarchy, which maps the       |
|        |                                                              | tables alone in under ten minutes, but a full  |
|        |                                                              | run with it has not finished yet.              |
+--------+--------------------------------------------------------------+------------------------------------------------+
| K3     | The coverage and formal targets do not exist yet, so CI runs | Not built yet. Every unit now runs at the top  |
|        | lint, test, elab and the mutants of the units listed in      | level, so these targets are due.               |
|        | dv/mutants/ci_units.txt.                                     |                                                |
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
| K13    | No gate-level simulation of a synthesized netlist has been   | Depends on make pnr (K2).                      |
|        | run.                                                         |                                                |
+--------+--------------------------------------------------------------+------------------------------------------------+
| K25    | The reference model's host read does not check a STATE row   | Found while fixing RESULT_VALID in the context |
|        | for ECC errors (section 15.8 gives RESULT_VALID = 0 for an   | manager. The context unit test checks          |
|        | uncorrectable row), and for a poisoned row it returns the    | both rules, and no top-level test reads such a |
|        | epoch saved at poisoning where section 14.4 gives the        | row yet.                                       |
|        | complement of the partition's current epoch.                 |                                                |
+--------+--------------------------------------------------------------+------------------------------------------------+
