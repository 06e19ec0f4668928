.. =============================================================================
.. design_review.rst : design review findings and their fixes
.. =============================================================================

=============================
Sutherlin-GBDT Design Review
=============================

1. Scope
========

The architecture was reviewed before any design work by reviewers who had no part in it and
saw only the requirements and the plan. They worked concrete cases through the plan step by
step and recomputed its budgets, and each finding below was shown by a failing case. A second
review of the revised plan added the cases S1 to S6. The plan was then fixed, and the fixes
are part of the Sutherlin-GBDT Interface Specification.

Each table gives the failing case, its severity, the fix or the reason for none, and the test
or run that covers it. Top-level tests are named test_<name>, a unit test by its folder in
dv/unit, and a proof by its harness in make formal. Every test named here, unit or top-level,
passed in the latest CI run, whose make coverage runs every test of make test, and the proofs
named passed in its make formal. The synthesis and layout
runs named here were made on earlier revisions of the RTL and have not been repeated since its
latest changes. Where no test or run reaches part of a case, the cell says so.

2. Ordinary operation
=====================

The findings on ordinary operation are listed in the following table.

+-----+-------------------------------+------------+----------------------+----------------------------------------+
| ID  | Failing case                  | Severity   | Fix                  | Test or run                            |
+=====+===============================+============+======================+========================================+
| O1  | A good packet ends with an    | data       | The token follows    | test_marker_last_beat_tuser (passes),  |
|     | evaluating message whose      | corruption | the packet's last    | test_back_to_back_packets_abort        |
|     | marker is in the last beat.   |            | update through the   | (passes), Murphi pipeline model with   |
|     | The packet-end token reaches  |            | feature unit, and    | an update in flight at commit and at   |
|     | the context manager before    |            | the context manager  | abort (make model)                     |
|     | that message's update, so the |            | commits or aborts    |                                        |
|     | commit misses the update,     |            | only when the token  |                                        |
|     | which then becomes part of    |            | leaves the feature   |                                        |
|     | the next packet and is lost   |            | unit.                |                                        |
|     | when that one aborts.         |            |                      |                                        |
+-----+-------------------------------+------------+----------------------+----------------------------------------+
| O2  | Each of 100 packets signals   | wrong      | The token follows    | test_signal_last_in_packet_x100        |
|     | once, from its last message.  | record,    | the packet's last    | (passes)                               |
|     | The token skips the reduction | then hang  | score through the    |                                        |
|     | and overtakes the score, so   |            | evaluation queue,    |                                        |
|     | the signal arrives after the  |            | tree array and       |                                        |
|     | confirm point, opens a        |            | reduction. An        |                                        |
|     | reservation that is never     |            | assertion checks     |                                        |
|     | released, and after about 31  |            | that no score        |                                        |
|     | packets nothing can signal.   |            | arrives for a packet |                                        |
|     |                               |            | whose token has      |                                        |
|     |                               |            | passed.              |                                        |
+-----+-------------------------------+------------+----------------------+----------------------------------------+
| O3  | Messages for A, B, A at       | data       | Every lookup is      | test_aba_min_spacing (passes),         |
|     | minimum spacing in one        | corruption | resolved in message  | test_abca_min_spacing (passes), Murphi |
|     | packet. The third lookup      |            | order against every  | pipeline model (make model)            |
|     | finds A in the active         |            | context in flight,   |                                        |
|     | register just as it leaves,   |            | the youngest first.  |                                        |
|     | and its update and features   |            |                      |                                        |
|     | are computed from B's words.  |            |                      |                                        |
+-----+-------------------------------+------------+----------------------+----------------------------------------+
| O4  | Back-to-back 16-byte messages | data       | The outgoing context | test_alternating_16b_line_rate         |
|     | for alternating instruments   | corruption | retires through a    | (passes)                               |
|     | at line rate. Each context    |            | second register that |                                        |
|     | swap waits for the FMA        |            | collects its update  |                                        |
|     | pipeline, the state path runs |            | results in flight,   |                                        |
|     | at one message per 5 cycles   |            | so the state path    |                                        |
|     | against one arriving every    |            | takes one message    |                                        |
|     | 4.1, and the ingress buffer   |            | every 4 cycles for   |                                        |
|     | overflows after about 10      |            | any instrument       |                                        |
|     | frames.                       |            | sequence.            |                                        |
+-----+-------------------------------+------------+----------------------+----------------------------------------+
| O5  | Two evaluating messages whose | missed     | The budget counts    | test_latency_32b (passes, handover     |
|     | markers are one beat apart.   | target     | the 6-cycle wait,    | points at least 20 bytes apart, 52     |
|     | The second waits up to 6      |            | and the tree array   | cycles worst),                         |
|     | cycles for the first one's    |            | advances one level   | test_latency_adjacent_markers (passes, |
|     | issue slots, which the        |            | per cycle by reading | every second handover point one beat   |
|     | 53-cycle budget left out, and |            | sibling pairs one    | after the one before, 53 cycles worst) |
|     | reaches 57 to 59 cycles.      |            | level ahead.         |                                        |
+-----+-------------------------------+------------+----------------------+----------------------------------------+

3. Limits, errors and mode changes
==================================

The findings on limits, errors and mode changes are listed in the following table.

+-----+------------------------------+------------+------------------------+------------------------------------------+
| ID  | Failing case                 | Severity   | Fix                    | Test or run                              |
+=====+==============================+============+========================+==========================================+
| E1  | The marker field arrives in  | data       | As O1.                 | test_marker_last_beat_tuser (passes),    |
|     | the final beat together with | corruption |                        | followed by a good packet for the same   |
|     | a tuser error. The abort     |            |                        | and for another instrument, committed    |
|     | runs before the update       |            |                        | state checked                            |
|     | lands, and the failed        |            |                        |                                          |
|     | frame's update is later      |            |                        |                                          |
|     | committed with the next      |            |                        |                                          |
|     | packet.                      |            |                        |                                          |
+-----+------------------------------+------------+------------------------+------------------------------------------+
| E2  | A, B, A where the third      | data       | As O3.                 | test_aba_min_spacing (passes), Murphi    |
|     | lookup comes while A's write | corruption |                        | pipeline model (make model)              |
|     | into the speculative context |            |                        |                                          |
|     | buffer is not yet visible.   |            |                        |                                          |
|     | The memory returns A without |            |                        |                                          |
|     | the first update, and at     |            |                        |                                          |
|     | commit this older copy       |            |                        |                                          |
|     | replaces the right one.      |            |                        |                                          |
+-----+------------------------------+------------+------------------------+------------------------------------------+
| E3  | The receiver holds off the   | lost       | A packet's first       | test_sink_stall_failing_packet (passes,  |
|     | output with 31 records       | record     | signal is queued only  | a first signal with exactly two entries  |
|     | queued and nothing reserved. |            | with two entries free  | free),                                   |
|     | A packet's first signal      |            | beyond the             | test_cross_fifo_reservation_bounds       |
|     | takes the last entry, the    |            | reservations. An       | (passes, 31 records queued and nothing   |
|     | packet then fails, and its   |            | assertion checks that  | reserved, so the first signal is         |
|     | retract finds the FIFO full  |            | occupancy plus         | dropped), random backpressure in         |
|     | and is lost.                 |            | reservations never     | test_random_1 to test_random_10 (pass),  |
|     |                              |            | exceeds 32.            | decision proof (make formal,             |
|     |                              |            |                        | reserve_bound and first_signal_room)     |
+-----+------------------------------+------------+------------------------+------------------------------------------+
| E4  | After a gap the host clears  | wrong      | Host state operations  | test_gap_host_clear (passes, a clear of  |
|     | instrument A while A has a   | records    | enter the context      | a stale instrument between packets),     |
|     | committed version still      |            | manager between        | test_cross_host_ops_during_drain         |
|     | draining and a speculative   |            | packets, in order with | (passes, a clear behind a draining       |
|     | copy active. The clear is    |            | the messages, and a    | commit),                                 |
|     | lost or is overwritten by    |            | clear acts as a        | test_cross_host_ops_failing_packet       |
|     | the older versions.          |            | snapshot with no       | (passes, a clear during a failing packet |
|     |                              |            | updates.               | that updates the instrument),            |
|     |                              |            |                        | test_cross_gap_clear_in_flight (passes,  |
|     |                              |            |                        | all three at once after a gap, the clear |
|     |                              |            |                        | written 9 to 40 beats into the failing   |
|     |                              |            |                        | packet), Murphi models with a host clear |
|     |                              |            |                        | under traffic (make model)               |
+-----+------------------------------+------------+------------------------+------------------------------------------+
| E5  | A scrub or lookup reads a    | data       | A write-back or        | test_edge_write_back_races (passes): the |
|     | symbol entry with a          | corruption | rewrite is cancelled   | host rewrites a SYMBOL entry, a          |
|     | single-bit error, the host   |            | when any other write   | THRESHOLD pair and a FILTER word one     |
|     | then remaps the symbol, and  |            | reached the word in    | cycle later in each trial, and the count |
|     | the corrected old entry is   |            | between, on every      | of corrected reads must show trials on   |
|     | written back over the new    |            | array.                 | both sides of the lookup, prefetch or    |
|     | one. Thresholds and model    |            |                        | frame check that corrects the word, so   |
|     | words fail in the same way.  |            |                        | the sweep crosses its read. TYPE, FIELD, |
|     |                              |            |                        | UPDATE and FEATURE words are rewritten   |
|     |                              |            |                        | while the scrub reads with               |
|     |                              |            |                        | SCRUB_INTERVAL at 1. tree_lane unit test |
|     |                              |            |                        | (NODE words, a host write in the cycle   |
|     |                              |            |                        | of the corrected read and one to the     |
|     |                              |            |                        | other slot while its write-back waits),  |
|     |                              |            |                        | reduce unit test (LEAF words, cancelled  |
|     |                              |            |                        | write-backs counted), feature unit test  |
|     |                              |            |                        | (test_host_meets_write_back, an UPDATE   |
|     |                              |            |                        | word). STATE rows and MAP words have no  |
|     |                              |            |                        | host write, and their write-backs        |
|     |                              |            |                        | against the commit drain and the         |
|     |                              |            |                        | rewrites are covered by the ctx proof    |
|     |                              |            |                        | (row_rewrite_current) and the map proof  |
|     |                              |            |                        | (map_fix_never_older) of make formal.    |
|     |                              |            |                        | The cycle of a scrub read is not visible |
|     |                              |            |                        | at the ports, so the extractor and       |
|     |                              |            |                        | feature unit tests take it from inside   |
|     |                              |            |                        | the tables and sweep a host write of a   |
|     |                              |            |                        | flipped TYPE, FIELD or FEATURE word from |
|     |                              |            |                        | three cycles before to three cycles      |
|     |                              |            |                        | after the scrub read (passes, cover      |
|     |                              |            |                        | properties c_type_write_before_scrub,    |
|     |                              |            |                        | c_field_write_meets_write_back and       |
|     |                              |            |                        | feature_write_before_scrub). These       |
|     |                              |            |                        | tables write a scrub correction back in  |
|     |                              |            |                        | its read cycle (FIELD words in the next  |
|     |                              |            |                        | cycle, with the written row forwarded to |
|     |                              |            |                        | a host write that reads it), and the     |
|     |                              |            |                        | scrub waits while a host access is under |
|     |                              |            |                        | way. No host write can fall between a    |
|     |                              |            |                        | scrub read and its write-back, and the   |
|     |                              |            |                        | host value stood in every trial.         |
+-----+------------------------------+------------+------------------------+------------------------------------------+

4. Budgets
==========

The findings on the budgets are listed in the following table.

+-----+--------------------------------+------------+-------------------------------+--------------------------------------+
| ID  | Failing case                   | Severity   | Fix                           | Test or run                          |
+=====+================================+============+===============================+======================================+
| B1  | The reduced instance (4 lanes, | infeasible | make pnr lays out the reduced | make synth (cells per unit), make    |
|     | 256 instruments) is still      | layout     | configuration unit by unit    | pnr-unit of every unit and piece (11 |
|     | about 250,000 cells, because   |            | from one config and SDC, and  | of the 15 laid out with the current  |
|     | the node levels, the level     |            | a unit still above about      | constraints pass, known issue K2)    |
|     | stages and the feature unit's  |            | 60,000 cells as its repeated  |                                      |
|     | arithmetic do not shrink with  |            | slice. The feature unit       |                                      |
|     | lanes or instruments. That is  |            | shares its arithmetic within  |                                      |
|     | more than these machines can   |            | its latency share.            |                                      |
|     | route.                         |            |                               |                                      |
+-----+--------------------------------+------------+-------------------------------+--------------------------------------+
| B2  | Evaluating messages shorter    | missed     | None within the required      | test_latency_32b (passes), which     |
|     | than 32 bytes at line rate     | target     | structure, which would need   | also reports the 16- and 24-byte     |
|     | arrive faster than the 8-cycle |            | 32 lanes or two reads per     | streams, test_latency_16b_frames     |
|     | issue interval that 8 trees    |            | bank per cycle. The           | (passes), known issue K1             |
|     | per lane impose, so queued     |            | specification states the      |                                      |
|     | messages exceed 56 cycles      |            | limit and the target is not   |                                      |
|     | (about 69 cycles by the fifth  |            | changed.                      |                                      |
|     | 16-byte message).              |            |                               |                                      |
+-----+--------------------------------+------------+-------------------------------+--------------------------------------+
| B3  | At reduced size the level-2    | wrong      | Every array word carries      | test_scrub_line_rate,                |
|     | node bank exceeds 4,096 bits,  | figure     | SECDED, in flops or in a      | test_scrub_issue_load (every         |
|     | flop-based banks had no check  |            | macro. The tables and state   | scrubbed array completes passes at   |
|     | bits, and the evaluation queue |            | arrays are scrubbed, the      | reduced size), and the test_err      |
|     | and the feature vectors in     |            | buffers and queues are not    | tests, which inject into every array |
|     | flight were missing from the   |            | (specification, section       | (the four program tables in one      |
|     | storage table.                 |            | 14.1). Small banks may use    | test, NODE and LEAF in               |
|     |                                |            | macros. The storage table     | test_err_node)                       |
|     |                                |            | lists the queue and the       |                                      |
|     |                                |            | vectors in flight.            |                                      |
+-----+--------------------------------+------------+-------------------------------+--------------------------------------+
| B4  | A 2-byte symbol field lets one | wrong      | Every field, the symbol       | test_edge_adjacent_handovers         |
|     | beat complete fields of two    | figure     | included, is 4 or 8 bytes     | (passes): a message whose last       |
|     | messages, which an extractor   |            | long and starts at message    | field, 4 or 8 bytes long, ends in    |
|     | that handles one completion    |            | offset 4 or later.            | its last byte is followed by one     |
|     | per beat gets wrong.           |            |                               | whose symbol field is also its       |
|     |                                |            |                               | marker, so the two handover bytes    |
|     |                                |            |                               | are 8 bytes apart, with the pair in  |
|     |                                |            |                               | every byte lane, at line rate and in |
|     |                                |            |                               | bursts. Extractor unit test (passes, |
|     |                                |            |                               | symbol and marker fields below       |
|     |                                |            |                               | offset 4 and 8-byte symbol fields    |
|     |                                |            |                               | skipped as MSG_FORMAT),              |
|     |                                |            |                               | test_edge_frame_bounds and           |
|     |                                |            |                               | test_edge_fixed_point_fields (pass,  |
|     |                                |            |                               | the same layouts at the top level)   |
+-----+--------------------------------+------------+-------------------------------+--------------------------------------+

The budget review found no fault in the 32-byte throughput figure (45 messages per full frame,
8.19 cycles apart, against an issue interval of 8 cycles), in the scrub time or in the size of
the speculative context buffer.

5. Second review
================

The second review of the revised plan found the cases in the following table.

+-----+------------------+------------+--------------------------------+------------------------------------------+
| ID  | Failing case     | Severity   | Fix                            | Test or run                              |
+=====+==================+============+================================+==========================================+
| S1  | A valid          | hang       | The parser drops a frame whose | test_long_frame_drop (passes),           |
|     | 2,300-byte frame |            | IPv4 total length is above     | test_scb_full_ring (passes, back-to-back |
|     | carries 140      |            | 1,500 (DROP_LENGTH), so a      | packets of 91 instruments)               |
|     | messages for 140 |            | packet carries at most 91      |                                          |
|     | instruments,     |            | messages.                      |                                          |
|     | fills the        |            |                                |                                          |
|     | speculative      |            |                                |                                          |
|     | context buffer   |            |                                |                                          |
|     | and hangs the    |            |                                |                                          |
|     | engine.          |            |                                |                                          |
+-----+------------------+------------+--------------------------------+------------------------------------------+
| S2  | After a backlog, | data       | A packet's first lookup waits  | Murphi pipeline model (make model),      |
|     | the first lookup | corruption | until the previous packet's    | test_back_to_back_packets_abort          |
|     | of packet P2     |            | commit or abort is complete.   | (passes), test_last_context_packet_end   |
|     | reads P1's       |            |                                | (passes, a packet whose last message     |
|     | speculative      |            |                                | updates the instrument aborts and the    |
|     | state before     |            |                                | next packet evaluates it at once, at     |
|     | P1's abort has   |            |                                | line rate and at one beat per cycle)     |
|     | been applied.    |            |                                |                                          |
+-----+------------------+------------+--------------------------------+------------------------------------------+
| S3  | Back-to-back     | data       | The EWMA is computed as        | test_single_instrument_16b_line_rate     |
|     | short messages   | corruption | fma(BETA, s, ALPHA times x),   | (passes)                                 |
|     | for one          |            | with ALPHA times x formed      |                                          |
|     | instrument at    |            | beside the load and a 3-cycle  |                                          |
|     | line rate        |            | FMA, so the state path takes   |                                          |
|     | overrun the      |            | one message every four cycles  |                                          |
|     | ingress buffer   |            | for any instrument sequence.   |                                          |
|     | while the EWMA   |            |                                |                                          |
|     | loop takes six   |            |                                |                                          |
|     | cycles.          |            |                                |                                          |
+-----+------------------+------------+--------------------------------+------------------------------------------+
| S4  | The host         | data       | Table writes are accepted only | test_table_write_while_running (passes,  |
|     | rewrites a       | corruption | while STATUS.IDLE is 1 (ENABLE | SLVERR while ENABLE is set),             |
|     | program table    |            | clear, no frame in progress,   | test_edge_table_write_busy (passes,      |
|     | while an         |            | pipeline empty) and get SLVERR | SLVERR after ENABLE is cleared while a   |
|     | accepted packet  |            | otherwise.                     | frame is in progress and while           |
|     | is still using   |            |                                | evaluations are queued),                 |
|     | it.              |            |                                | test_edge_idle_and_commands (passes, a   |
|     |                  |            |                                | write taken while records wait in a      |
|     |                  |            |                                | stalled output FIFO)                     |
+-----+------------------+------------+--------------------------------+------------------------------------------+
| S5  | A slot is        | data       | Any write or uncorrectable     | test_model_write_during_verify (passes,  |
|     | verified or      | corruption | error in a slot cancels its    | a write fails a running verify),         |
|     | activated after  |            | running verify and its pending | test_cross_swap_after_frame_start        |
|     | its contents     |            | activation, and VERIFIED is    | (passes, a write cancels a pending       |
|     | changed.         |            | checked again at the swap.     | activation), test_err_pending_slot_error |
|     |                  |            |                                | (passes, an uncorrectable word found by  |
|     |                  |            |                                | a READ refuses the pending swap, a walk  |
|     |                  |            |                                | over it fails, and a READ of it during a |
|     |                  |            |                                | later walk ends that walk before the     |
|     |                  |            |                                | walk reaches it, so the word is counted  |
|     |                  |            |                                | once), model_store unit test (passes, a  |
|     |                  |            |                                | READ of a bad node or leaf word, an      |
|     |                  |            |                                | evaluation error and a scrub find, which |
|     |                  |            |                                | carries no packet ID, each end a running |
|     |                  |            |                                | walk, and a walk that fails in the cycle |
|     |                  |            |                                | of a retire still queues VERIFY_FAILED   |
|     |                  |            |                                | after SLOT_RETIRED). Such a word found   |
|     |                  |            |                                | by an evaluation or the scrub during a   |
|     |                  |            |                                | walk is not tested at the top level.     |
+-----+------------------+------------+--------------------------------+------------------------------------------+
| S6  | A double-bit     | data       | A corrupt program table aborts | test_program_table_double_error          |
|     | error in a       | corruption | every packet and suppresses    | (passes), test_err_program_tables,       |
|     | program table,   |            | every evaluation until the     | test_err_filter, test_err_ingress_buf    |
|     | the ingress      |            | host rewrites the word, a      | and test_err_eval_queue (pass)           |
|     | buffer or the    |            | corrupt filter entry misses,   |                                          |
|     | evaluation queue |            | an ingress buffer error aborts |                                          |
|     | has no defined   |            | its packet, and an evaluation  |                                          |
|     | action.          |            | queue error suppresses that    |                                          |
|     |                  |            | evaluation.                    |                                          |
+-----+------------------+------------+--------------------------------+------------------------------------------+

6. Changes to the plan
======================

The design departs from the plan in the ways listed in the following table.

+-----+-----------------------+----------+-----------------------------+------------------------------------------+
| ID  | Case in the plan      | Severity | Change and reason           | Test or run                              |
+=====+=======================+==========+=============================+==========================================+
| D1  | The imbalance feature | missed   | The difference is scaled by | feature unit test (passes, random and    |
|     | (A - B) / (A + B)     | target   | the power of two 2^(127-e), | special operands),                       |
|     | needs a divider,      |          | where e is the biased       | test_edge_update_values (passes,         |
|     | which does not fit    |          | exponent of the sum, and    | imbalance features over special values   |
|     | the feature unit's    |          | the feature is missing when | read by the trees, sums that are zero,   |
|     | 7-cycle latency       |          | the sum is zero, subnormal, | subnormal, infinite or NaN among them),  |
|     | share.                |          | infinite or NaN.            | feature cases in test_random_1 to        |
|     |                       |          |                             | test_random_10 (pass)                    |
+-----+-----------------------+----------+-----------------------------+------------------------------------------+
| D2  | The suggested EWMA    | missed   | The EWMA is fma(BETA, s,    | test_single_instrument_16b_line_rate     |
|     | form fma(ALPHA, x,    | target   | ALPHA times x), so the      | (passes), fp unit test (FMA cases,       |
|     | BETA times s) puts a  |          | loop-carried path is one    | passes)                                  |
|     | multiply and an FMA   |          | FMA and ALPHA times x is    |                                          |
|     | in the loop-carried   |          | formed before it. The       |                                          |
|     | path of one           |          | formula is fixed in the     |                                          |
|     | instrument's state.   |          | specification.              |                                          |
+-----+-----------------------+----------+-----------------------------+------------------------------------------+
| D3  | Frames up to the      | hang     | Frames with an IPv4 total   | test_long_frame_drop (passes),           |
|     | Ethernet maximum      |          | length above 1,500 bytes    | test_drop_reasons (passes)               |
|     | could carry more      |          | are dropped as DROP_LENGTH. |                                          |
|     | messages than the     |          |                             |                                          |
|     | speculative context   |          |                             |                                          |
|     | buffer holds (S1).    |          |                             |                                          |
+-----+-----------------------+----------+-----------------------------+------------------------------------------+
| D4  | Every array over      | area     | The evaluation queue (4     | make synth (macro count by unit)         |
|     | 4,096 bits maps to    |          | entries of 2,190 bits) is   |                                          |
|     | PDK macros, the       |          | stored in flops as column   |                                          |
|     | evaluation queue      |          | slices of at most 4,096     |                                          |
|     | included.             |          | bits, because the smallest  |                                          |
|     |                       |          | macro holds 32 words, and   |                                          |
|     |                       |          | 48 macros would stand 87%   |                                          |
|     |                       |          | empty. Its words keep       |                                          |
|     |                       |          | SECDED.                     |                                          |
+-----+-----------------------+----------+-----------------------------+------------------------------------------+
| D5  | The input ports are   | timing   | The synchronized reset      | make synth, test_reset_first_cycle,      |
|     | ready while the block |          | reaches about 36,000 reset  | test_reset_mid_traffic                   |
|     | is out of reset,      |          | pins, and before placement  |                                          |
|     | taken from the        |          | that net is unbuffered, so  |                                          |
|     | synchronized reset.   |          | its use in the ready logic  |                                          |
|     |                       |          | put a 54 ns net on data     |                                          |
|     |                       |          | paths. The readies now take |                                          |
|     |                       |          | a copy of the               |                                          |
|     |                       |          | synchronizer's last stage,  |                                          |
|     |                       |          | held inverted so that       |                                          |
|     |                       |          | synthesis keeps it apart.   |                                          |
|     |                       |          | The ports behave as before. |                                          |
+-----+-----------------------+----------+-----------------------------+------------------------------------------+
| D6  | The feature unit      | timing   | Decode, pick, re-encode and | make synth, feature unit test            |
|     | corrects the program  |          | write in one cycle missed   | (test_host_meets_write_back),            |
|     | words a message reads |          | 320 MHz by 959 ps. The      | test_err_program_tables                  |
|     | and writes them back  |          | corrected words are written |                                          |
|     | in the same cycle.    |          | back in the next cycle, and |                                          |
|     |                       |          | host accesses and the scrub |                                          |
|     |                       |          | wait for that cycle.        |                                          |
+-----+-----------------------+----------+-----------------------------+------------------------------------------+
| D7  | The update program    | area,    | The update program is one   | feature unit test with                   |
|     | (256 entries of an OP | timing   | RAM row per message type,   | test_same_type_back_to_back and          |
|     | and a COEF word,      |          | its 16 entries side by side | test_port_under_traffic (passes),        |
|     | 13,056 bits) is a     |          | with SECDED per word,       | test_err_program_tables,                 |
|     | flop array outside    |          | behind the single-port      | test_err_corrected_writeback,            |
|     | the RAM wrappers,     |          | wrapper (18 fakeram_32x46   | test_err_same_cycle (pass),              |
|     | with a decoder and an |          | macros, 16 of the 32 rows   | test_latency_32b (passes, 52 cycles      |
|     | encoder beside every  |          | used). The row is read when | worst), make synth-unit                  |
|     | word a message reads, |          | the lookup response names   | UNIT=sgb_feature_unit (worst slack -70.2 |
|     | and its read from the |          | the type and is used from   | ps before and +330.7 ps after, program   |
|     | message type in fld_i |          | the RAM output or a         | tables 151,065 cells before and 47,509   |
|     | into the first        |          | register when the item is   | after)                                   |
|     | multiplier missed 320 |          | taken. Host accesses and    |                                          |
|     | MHz by 70 ps in make  |          | the scrub read and write    |                                          |
|     | synth-unit. A message |          | back a row only while no    |                                          |
|     | that read its row     |          | row is held, and the next   |                                          |
|     | before the previous   |          | message's row is read after |                                          |
|     | message's write-back  |          | the write-back has landed.  |                                          |
|     | landed would count    |          | The feature program (1,280  |                                          |
|     | the corrected words   |          | bits) stays in flops.       |                                          |
|     | again.                |          |                             |                                          |
+-----+-----------------------+----------+-----------------------------+------------------------------------------+
| D8  | The field table (256  | area     | Each type's 16 FIELD words  | extractor unit test (passes), with host  |
|     | words of 23 bits) is  |          | form one 368-bit row of a   | reads just before and after the first    |
|     | a flop array outside  |          | one-read one-write RAM of   | lookup of the row, test_latency_32b      |
|     | the RAM wrappers,     |          | eight 32 by 46 register     | (passes), test_err_same_cycle (passes),  |
|     | with a SECDED decoder |          | file macros, half used,     | make synth-unit UNIT=sgb_field_extractor |
|     | and encoder beside    |          | because the wrapper keeps   |                                          |
|     | each of the 16 words  |          | shallower arrays in flops.  |                                          |
|     | that a message reads. |          | A message reads its row at  |                                          |
|     |                       |          | its first beat, and the row |                                          |
|     |                       |          | serves that beat in the     |                                          |
|     |                       |          | next cycle, so the latency  |                                          |
|     |                       |          | is unchanged. Only a        |                                          |
|     |                       |          | four-byte field at OFFSET 4 |                                          |
|     |                       |          | ends in the first beat, so  |                                          |
|     |                       |          | its byte position is fixed  |                                          |
|     |                       |          | and the byte select does    |                                          |
|     |                       |          | not wait for the RAM. Every |                                          |
|     |                       |          | read is checked and its row |                                          |
|     |                       |          | written back in the next    |                                          |
|     |                       |          | cycle, a host write merging |                                          |
|     |                       |          | its word into the row, and  |                                          |
|     |                       |          | a read of a row being       |                                          |
|     |                       |          | written takes the written   |                                          |
|     |                       |          | row. The TYPE table (16     |                                          |
|     |                       |          | words of 16 bits) stays in  |                                          |
|     |                       |          | flops.                      |                                          |
+-----+-----------------------+----------+-----------------------------+------------------------------------------+
| D9  | The scrub and host    | missed   | A bubble is left after 512  | test_scrub_line_rate (passes),           |
|     | accesses of the       | target   | cycles of waiting. One      | test_scrub_issue_load (passes),          |
|     | active slot's banks   |          | bubble serves a node step,  | test_throughput_20000 (passes),          |
|     | get a bubble after    |          | which reads one word of     | tree_lane unit test (scrub of the active |
|     | waiting 4,096 cycles, |          | every node bank in every    | slot under load, bubble for a waiting    |
|     | and a bubble scrubs   |          | lane and level as it passes | host or leaf access, passes), reduce     |
|     | one word of one bank. |          | down, and a leaf step,      | unit test (passes)                       |
|     | With the reduced tree |          | which reads one word of     |                                          |
|     | array saturated, the  |          | every leaf bank. A pass     |                                          |
|     | node and leaf arrays  |          | under full load takes as    |                                          |
|     | completed no pass in  |          | many bubbles as a leaf bank |                                          |
|     | 6.4 ms.               |          | has words, so it is bounded |                                          |
|     |                       |          | at both sizes.              |                                          |
+-----+-----------------------+----------+-----------------------------+------------------------------------------+
| D10 | The output FIFO       | timing   | The path from score_i       | make pnr-unit UNIT=sgb_decision (at      |
|     | encodes a record for  |          | through the threshold       | revision a599eab every net routed with   |
|     | its RAM in the cycle  |          | compare, the admission, the | +905.8 ps of setup slack at WC, and it   |
|     | the decision unit     |          | SECDED encoder and the      | fails only the clock arrival check of    |
|     | forms it.             |          | error injection to the      | Known Issues, K50), make formal          |
|     |                       |          | macro missed 320 MHz by     | (output_fifo, decision), decision unit   |
|     |                       |          | 23.6 ps after routing. A    | test, test_sink_stall_failing_packet,    |
|     |                       |          | record bound for the RAM is | test_err_out_fifo                        |
|     |                       |          | now held for one cycle in a |                                          |
|     |                       |          | write stage and encoded     |                                          |
|     |                       |          | from there. A record that   |                                          |
|     |                       |          | passes by the RAM is not    |                                          |
|     |                       |          | delayed, and one that goes  |                                          |
|     |                       |          | through it takes one more   |                                          |
|     |                       |          | cycle.                      |                                          |
+-----+-----------------------+----------+-----------------------------+------------------------------------------+
| D11 | A MODEL_CMD WRITE of  | data     | The sibling is stored as    | model_store unit test                    |
|     | one node or leaf into | error    | its empty value with valid  | (test_write_into_uncorrectable, passes), |
|     | a pair word that      |          | check bits, and the read is | test_err_model_write (passes)            |
|     | holds an              |          | counted and enters          |                                          |
|     | uncorrectable error   |          | ECC_UNCORRECTED as a READ's |                                          |
|     | wrote the sibling     |          | does (specification,        |                                          |
|     | back as read, so      |          | section 13.3).              |                                          |
|     | unreadable data was   |          |                             |                                          |
|     | stored as a good      |          |                             |                                          |
|     | word.                 |          |                             |                                          |
+-----+-----------------------+----------+-----------------------------+------------------------------------------+
| D12 | Whether a HOST_CLEAR  | open     | The write is held without a | regfile unit test                        |
|     | or HOST_READ written  | rule     | response until INIT_DONE is | (test_command_before_init, passes),      |
|     | before                |          | 1, then BUSY is set, the    | test_host_command_before_init (passes)   |
|     | STATUS.INIT_DONE is   |          | response follows and the    |                                          |
|     | held or answered at   |          | operation is performed      |                                          |
|     | once with BUSY set    |          | (sections 2.5 and 15.3).    |                                          |
|     | was not settled.      |          |                             |                                          |
+-----+-----------------------+----------+-----------------------------+------------------------------------------+
| D13 | Unused addresses of   | open     | They are answered at once,  | regfile unit test                        |
|     | the filter and type   | rule     | within 4 cycles, before     | (test_at_once_before_init, passes),      |
|     | windows and refusals  |          | INIT_DONE as after it. The  | test_no_array_access_timing (the 4       |
|     | that need no array    |          | register file answers the   | cycles), axil proof (write_once_bound    |
|     | (slot or instrument   |          | unused addresses itself and | and read_once_bound, within 8 cycles,    |
|     | out of range, unknown |          | is told by the model store  | passes)                                  |
|     | or refused model      |          | which commands would reach  |                                          |
|     | commands) waited for  |          | a bank.                     |                                          |
|     | initialization.       |          |                             |                                          |
+-----+-----------------------+----------+-----------------------------+------------------------------------------+
| D14 | The specification     | spec     | A HOST_READ leaves an armed | test_err_host_read_scb (passes)          |
|     | named the version of  |          | SCB flip armed, and the     |                                          |
|     | every host command as |          | next version written takes  |                                          |
|     | a writer of the SCB   |          | it (specification, section  |                                          |
|     | array, but a          |          | 14.6). The reference model  |                                          |
|     | HOST_READ modifies    |          | follows.                    |                                          |
|     | nothing and allocates |          |                             |                                          |
|     | no version.           |          |                             |                                          |
+-----+-----------------------+----------+-----------------------------+------------------------------------------+
| D15 | After a HOST_READ     | data     | Every result register reads | test_err_state_host_read (passes, every  |
|     | that gave             | error    | 0 whenever RESULT_VALID is  | result register after an uncorrectable   |
|     | RESULT_VALID = 0, an  |          | 0 (specification, section   | row), test_edge_host_read_invalid_result |
|     | unknown symbol left   |          | 15.8, which now states it). | (passes, every result register after an  |
|     | the word valid bits,  |          |                             | unmapped symbol, a symbol past the       |
|     | epoch and words of    |          |                             | table, an entry written invalid and an   |
|     | the read before it in |          |                             | uncorrectable row, each following a      |
|     | the result registers, |          |                             | valid result, and the last result kept   |
|     | and an uncorrectable  |          |                             | across host clears)                      |
|     | row left the          |          |                             |                                          |
|     | complement of the     |          |                             |                                          |
|     | effective epoch in    |          |                             |                                          |
|     | STATE_EPOCH.          |          |                             |                                          |
+-----+-----------------------+----------+-----------------------------+------------------------------------------+
| D16 | MODEL_DATA1 kept and  | register | MODEL_DATA1 holds FEATURE   | test_edge_register_fields (passes)       |
|     | read back every bit   |          | and DEFAULT_RIGHT only, and |                                          |
|     | written, reserved     |          | its reserved bits read 0    |                                          |
|     | bits included.        |          | (specification, sections    |                                          |
|     |                       |          | 2.5 and 15.10).             |                                          |
+-----+-----------------------+----------+-----------------------------+------------------------------------------+
| D17 | Hold was repaired to  | timing   | The hold repair keeps its   | make pnr-unit UNIT=sgb_decision (at      |
|     | a 10 ps margin with   |          | own target,                 | revision a599eab hold slack +0.7 ps at   |
|     | global-route          |          | HOLD_SLACK_MARGIN in        | BC after detailed routing, with 1,737    |
|     | parasitics. After     |          | syn/config.mk, now 10 ps.   | hold buffers)                            |
|     | detailed routing the  |          | The checks of make pnr stay |                                          |
|     | registers' clock      |          | those of the SDC.           |                                          |
|     | arrives earlier at BC |          | sgb_decision needed 3,661   |                                          |
|     | than estimated, and   |          | hold buffers, 16 % of its   |                                          |
|     | output ports,         |          | cells, at a 50 ps target.   |                                          |
|     | captured by the       |          |                             |                                          |
|     | virtual port clock,   |          |                             |                                          |
|     | lost 19 to 37 ps, so  |          |                             |                                          |
|     | sgb_model_store and   |          |                             |                                          |
|     | sgb_decision missed   |          |                             |                                          |
|     | hold at BC.           |          |                             |                                          |
+-----+-----------------------+----------+-----------------------------+------------------------------------------+
| D18 | The macro placer kept | layout   | Macros are kept 5 um apart  | make pnr-unit UNIT=sgb_tree_level        |
|     | 2 um between macros   |          | horizontally and 2 um       | (second attempt, which passed CTS and    |
|     | and from the die      |          | vertically (the tall macros | global routing with positive slack and   |
|     | edge, the same as the |          | of sgb_decision do not fit  | stopped in detailed routing with 2       |
|     | standard-cell         |          | 5 um), with the 2 um        | violations left, Known Issues, K43)      |
|     | blockage around each  |          | blockage (syn/config.mk).   |                                          |
|     | macro, so the four    |          |                             |                                          |
|     | node-bank macros of   |          |                             |                                          |
|     | sgb_tree_level left   |          |                             |                                          |
|     | no free column        |          |                             |                                          |
|     | between them and hold |          |                             |                                          |
|     | buffers on the pins   |          |                             |                                          |
|     | behind them found no  |          |                             |                                          |
|     | site (DPL-0036 in     |          |                             |                                          |
|     | CTS).                 |          |                             |                                          |
+-----+-----------------------+----------+-----------------------------+------------------------------------------+
| D19 | The port delays were  | timing   | Every port delay is         | make pnr-unit UNIT=sgb_decision (hold    |
|     | referenced to a       |          | referenced with             | slack +0.7 ps at BC at revision          |
|     | virtual clock with    |          | -reference_pin to the clock | a599eab). On its layout at revision      |
|     | one latency pair, 66  |          | pin of one register of the  | 46c8d20 the earlier SDC gives -110.0 ps  |
|     | ps and 274 ps,        |          | unit, the first in name     | on ecc_count_o[183] and -19.7 ps on      |
|     | measured in two       |          | order, so each corner uses  | prefetch_i[35] at BC, this SDC +65.1 ps  |
|     | units' layouts at BC  |          | the unit's own insertion    | and +13.2 ps                             |
|     | and WC. A BC hold     |          | delay and the SDC holds no  |                                          |
|     | check then took the   |          | measured value. The latency |                                          |
|     | WC arrival at the     |          | check of make pnr is        |                                          |
|     | capture of an output, |          | removed.                    |                                          |
|     | and every layout had  |          |                             |                                          |
|     | to be measured again. |          |                             |                                          |
+-----+-----------------------+----------+-----------------------------+------------------------------------------+
| D20 | A path of a unit that | timing   | Each cut port takes the     | make synth-unit of every piece (every    |
|     | a layout cut splits   |          | budget of its own side of   | port pattern matched, positive slack);   |
|     | was timed in each     |          | the path, and the parts of  | make pnr-unit UNIT=sgb_tree_level, where |
|     | piece with 30 % of    |          | every split path add up to  | the compare to next_position_o keeps     |
|     | the period at the     |          | the period less the         | 174.2 ps after routing, and the level    |
|     | cut, as if both ends  |          | uncertainty (split path     | fails after two attempts on its macro    |
|     | were unit ports. The  |          | section of                  | inputs and in detailed routing (Known    |
|     | tree level's compare  |          | syn/constraints.sdc).       | Issues, K43)                             |
|     | paid both budgets and |          |                             |                                          |
|     | missed setup.         |          |                             |                                          |
+-----+-----------------------+----------+-----------------------------+------------------------------------------+
| D21 | syn/cut.tcl deleted   | timing   | Such a connection is cut on | make synth-unit                          |
|     | the logic of an       |          | a net named after the       | UNIT=sgb_feature_unit.rest (the operand  |
|     | instance port         |          | instance pin, so the        | select is in the netlist)                |
|     | connected to an       |          | expression stays in the     |                                          |
|     | expression rather     |          | piece that holds it.        |                                          |
|     | than a net, so the    |          |                             |                                          |
|     | operand select of the |          |                             |                                          |
|     | multipliers and the   |          |                             |                                          |
|     | program select of the |          |                             |                                          |
|     | lanes were in no      |          |                             |                                          |
|     | piece.                |          |                             |                                          |
+-----+-----------------------+----------+-----------------------------+------------------------------------------+
| D22 | Packet-end tokens     | lost     | The tree array counts the   | test_token_burst_flood and               |
|     | leave the tree array  | record   | tokens that it has launched | test_token_burst_backlog (fail on the    |
|     | one per cycle once    |          | and the leaf unit has not   | previous RTL at the assertion            |
|     | the evaluations ahead |          | yet released, and launches  | token_room, pass),                       |
|     | of them have issued,  |          | a token only while fewer    | test_token_credit_limit (three bursts of |
|     | and the leaf and      |          | than 16 are counted. The    | short packets behind held evaluations    |
|     | reduction unit holds  |          | FIFO holds 16 tokens, which | reach the limit of 16, pass), tree_lane  |
|     | them in a FIFO of 8   |          | covers a token stream       | unit test (a burst of 20 tokens and an   |
|     | without a ready until |          | without a score to wait     | evaluation while the leaf unit releases  |
|     | the last score ahead  |          | for. A token without credit | none: 16 leave, the rest wait, none      |
|     | has left, 16 cycles   |          | waits in the evaluation     | lost, passes), assertions                |
|     | after its last issue  |          | queue and the evaluations   | token_credit_bound, token_free_owed and  |
|     | slot arrived. In the  |          | behind it wait too          | tokens_in_pipe_counted, proofs           |
|     | reduced               |          | (specification, sections    | leaf_token and tree_token of make formal |
|     | configuration, four   |          | 10.3 and 18).               | (the leaf unit's token FIFO is never     |
|     | quote packets and 40  |          |                             | written when full or read when empty,    |
|     | heartbeats at one     |          |                             | and the tree array's credit count        |
|     | beat per cycle, or 40 |          |                             | neither exceeds 16 nor underflows, each  |
|     | packets of one        |          |                             | unit proved against the other's credit   |
|     | 16-byte evaluating    |          |                             | rule, unbounded, pass)                   |
|     | message and 40        |          |                             |                                          |
|     | heartbeats at line    |          |                             |                                          |
|     | rate, whose           |          |                             |                                          |
|     | heartbeats leave the  |          |                             |                                          |
|     | ingress buffer back   |          |                             |                                          |
|     | to back, bring more   |          |                             |                                          |
|     | than 8 tokens, so a   |          |                             |                                          |
|     | token and its confirm |          |                             |                                          |
|     | or retract could be   |          |                             |                                          |
|     | lost.                 |          |                             |                                          |
+-----+-----------------------+----------+-----------------------------+------------------------------------------+
| D23 | A HOST_CLEAR or       | data     | The register file keeps the | regfile unit test (a HOST_READ waits 40  |
|     | HOST_READ written     | error    | symbol of COMMAND_ARG at    | cycles while COMMAND_ARG is rewritten,   |
|     | while a packet is in  |          | the COMMAND write and hands | failed on the previous RTL at the        |
|     | the framer waits for  |          | that copy to the framer     | assertion host_op_held, passes),         |
|     | the packet boundary,  |          | (specification, section     | test_edge_command_arg_rewrite            |
|     | and the host may      |          | 15.3).                      | (HOST_CLEAR and HOST_READ written in a   |
|     | write COMMAND_ARG     |          |                             | long frame at line rate, COMMAND_ARG     |
|     | again while BUSY is   |          |                             | rewritten 0 to 128 cycles later, full    |
|     | 1. The operation took |          |                             | and reduced, fails on the previous RTL,  |
|     | its symbol from       |          |                             | passes)                                  |
|     | COMMAND_ARG when it   |          |                             |                                          |
|     | was performed, so it  |          |                             |                                          |
|     | cleared or read the   |          |                             |                                          |
|     | instrument of the     |          |                             |                                          |
|     | later argument.       |          |                             |                                          |
+-----+-----------------------+----------+-----------------------------+------------------------------------------+
| D24 | A MODEL_CMD WRITE to  | lost     | The model store counts the  | test_model_write_after_swap (fails on    |
|     | the slot that a swap  | signal   | packets of each slot from   | the previous RTL, passes), model_store   |
|     | has just made         |          | the parser's first payload  | unit test (fails on the previous RTL,    |
|     | inactive was accepted |          | beat of a packet until its  | passes), test_slot_release_packet_ends   |
|     | while a packet that   |          | end token leaves the tree   | (every kind of packet end releases its   |
|     | started on it still   |          | array, or until the framer  | slot, passes), assertions on the count   |
|     | had an evaluation     |          | discards it as a duplicate, | in sgb_model_store and sgb_top           |
|     | upstream of the       |          | and refuses WRITE and       |                                          |
|     | evaluation queue,     |          | VERIFY of a slot with       |                                          |
|     | because the slot's    |          | packets in flight           |                                          |
|     | count of evaluations  |          | (specification, sections    |                                          |
|     | in flight started at  |          | 13.3 and 13.4). The count   |                                          |
|     | the queue. The WRITE  |          | of evaluations in the tree  |                                          |
|     | cleared VERIFIED, the |          | array is removed, because a |                                          |
|     | evaluation was        |          | token leaves only behind    |                                          |
|     | suppressed and its    |          | its packet's evaluations.   |                                          |
|     | signal was lost.      |          |                             |                                          |
+-----+-----------------------+----------+-----------------------------+------------------------------------------+
| D25 | A MODEL_CMD VERIFY of | lost     | VERIFY is refused with      | test_model_verify_after_swap (fails on   |
|     | the slot that a swap  | signal   | SLVERR while the inactive   | the previous RTL, passes), model_store   |
|     | has just made         |          | slot has packets in flight, | unit test (fails on the previous RTL,    |
|     | inactive cleared      |          | by the count of D24.        | passes)                                  |
|     | VERIFIED while the    |          |                             |                                          |
|     | previous packet's     |          |                             |                                          |
|     | evaluations still     |          |                             |                                          |
|     | waited, and they were |          |                             |                                          |
|     | suppressed.           |          |                             |                                          |
+-----+-----------------------+----------+-----------------------------+------------------------------------------+
| D26 | While a verify walk   | response | Only a WRITE or READ that   | test_model_command_timing_in_verify      |
|     | ran, a MODEL_CMD      | time     | reaches a bank and a VERIFY | (fails on the previous RTL, passes),     |
|     | write that needs no   |          | that starts a walk wait for | model_store unit test (fails on the      |
|     | bank (ACTIVATE,       |          | the engine. A walk starts   | previous RTL, passes)                    |
|     | REVERT, a refused     |          | only on an idle engine, so  |                                          |
|     | command or an unknown |          | a read of a cancelled walk  |                                          |
|     | code) waited for the  |          | never enters the next one.  |                                          |
|     | walk's reads and was  |          |                             |                                          |
|     | answered up to 11     |          |                             |                                          |
|     | cycles after its      |          |                             |                                          |
|     | handshake, against 4  |          |                             |                                          |
|     | (specification,       |          |                             |                                          |
|     | section 2.5).         |          |                             |                                          |
+-----+-----------------------+----------+-----------------------------+------------------------------------------+
| D27 | An uncorrectable      | hang     | The slot is stored five     | test_slot_buffer_double_error (fails on  |
|     | ingress buffer word   |          | times in the buffer word    | the previous RTL, passes)                |
|     | could flip the model  |          | and taken by majority, as   |                                          |
|     | slot of a packet's    |          | the packet boundary is      |                                          |
|     | first beat. The       |          | (specification, section     |                                          |
|     | packet's evaluations  |          | 14.4).                      |                                          |
|     | then used the other   |          |                             |                                          |
|     | slot, and its end     |          |                             |                                          |
|     | token released the    |          |                             |                                          |
|     | count of D24 on the   |          |                             |                                          |
|     | wrong slot, so the    |          |                             |                                          |
|     | slot it had taken     |          |                             |                                          |
|     | stayed in flight.     |          |                             |                                          |
+-----+-----------------------+----------+-----------------------------+------------------------------------------+
| D28 | Hold across a unit    | timing   | An output has a minimum     | OpenSTA on the two-unit case with the    |
|     | port was assumed on   |          | delay of 10 ps and an input | ASAP7 BC libraries (joined -18.1 ps with |
|     | both sides and        |          | of 40 ps. The two add up to | the SDC before revision 8dc074b, and     |
|     | checked on neither.   |          | the 50 ps uncertainty, so   | with the current one the driving unit    |
|     | An input's minimum    |          | the driving unit holds its  | alone -5.7 ps and the receiving unit     |
|     | delay of 62.5 ps was  |          | output for 40 ps after the  | alone -15.7 ps, which their layouts      |
|     | not asked of the      |          | edge and the receiving unit | repair), make pnr-unit (README, Layout)  |
|     | driving unit, so two  |          | closes the rest (README,    |                                          |
|     | units that each met   |          | Port delays and split       |                                          |
|     | hold failed it when   |          | paths).                     |                                          |
|     | joined (18.1 ps at BC |          |                             |                                          |
|     | for a flop and an     |          |                             |                                          |
|     | inverter on each      |          |                             |                                          |
|     | side).                |          |                             |                                          |
+-----+-----------------------+----------+-----------------------------+------------------------------------------+
| D29 | The units' rst_ni was | timing   | A unit's rst_ni is timed    | OpenSTA on a one-flop unit (recovery and |
|     | a false path, so no   |          | like a data input, and only | removal reported at both corners with    |
|     | layout timed the      |          | sgb_top's rst_ni, which     | the current SDC, none with the SDC       |
|     | recovery and removal  |          | enters the synchronizer, is | before revision 8dc074b), make pnr-unit  |
|     | of the synchronized   |          | a false path.               | (README, Layout)                         |
|     | reset, and a flop     |          |                             |                                          |
|     | behind the            |          |                             |                                          |
|     | synchronizer could    |          |                             |                                          |
|     | miss removal (27.3 ps |          |                             |                                          |
|     | at BC in a small      |          |                             |                                          |
|     | case).                |          |                             |                                          |
+-----+-----------------------+----------+-----------------------------+------------------------------------------+
| D30 | make synth printed a  | sign-off | syn/report.py fails on a    | syn/report.py on a timing folder with a  |
|     | negative worst setup  |          | negative worst setup slack  | worst slack of -120.0 ps (exits 1) and   |
|     | slack and exited 0.   |          | after printing its report.  | one of +35.5 ps (exits 0)                |
+-----+-----------------------+----------+-----------------------------+------------------------------------------+
| D31 | An uncorrectable      | data     | The word holds no packet    | test_packet_id_buffer_double_error       |
|     | ingress buffer word   |          | ID. The buffer numbers the  | (fails on the previous RTL, passes), the |
|     | could change the      |          | packets again from the      | buffer unit test                         |
|     | packet ID, which the  |          | packet starts that it keeps |                                          |
|     | word held once. The   |          | by majority: a beat that    |                                          |
|     | packet's signal and   |          | lands from the array takes  |                                          |
|     | retract records then  |          | the ID of the packet before |                                          |
|     | named another packet  |          | it, one more when it starts |                                          |
|     | or none, its          |          | a packet (specification,    |                                          |
|     | ECC_UNCORRECTED fault |          | section 14.4).              |                                          |
|     | carried that ID, and  |          |                             |                                          |
|     | the decision unit's   |          |                             |                                          |
|     | assertion             |          |                             |                                          |
|     | no_score_after_token  |          |                             |                                          |
|     | failed.               |          |                             |                                          |
+-----+-----------------------+----------+-----------------------------+------------------------------------------+
| D32 | An uncorrectable      | wrong    | The three marks are stored  | the buffer unit test, with double flips  |
|     | ingress buffer word   |          | five times in the buffer    | of two marks of a last beat, which now   |
|     | could flip the tuser  |          | word and taken by majority, | checks the marks, the slot and the       |
|     | error, length error   |          | as the packet boundary is   | packet ID of an uncorrectable word too   |
|     | or overrun mark of a  |          | (specification, section     | (fails on the previous RTL, passes)      |
|     | packet's last beat,   |          | 14.4).                      |                                          |
|     | each stored once. The |          |                             |                                          |
|     | packet then counted   |          |                             |                                          |
|     | PKT_TUSER_ERROR or    |          |                             |                                          |
|     | PKT_FORMAT_ERROR for  |          |                             |                                          |
|     | a cause that did not  |          |                             |                                          |
|     | occur, or missed it,  |          |                             |                                          |
|     | or was cut as an      |          |                             |                                          |
|     | overrun.              |          |                             |                                          |
+-----+-----------------------+----------+-----------------------------+------------------------------------------+
| D33 | STATUS.IDLE was 1     | wrong    | The parser reports a frame  | test_host_enable_toggle (fails on the    |
|     | while a frame that    |          | in progress as busy whether | previous RTL, passes)                    |
|     | was being dropped     |          | it is accepted or dropped   |                                          |
|     | (ENABLE 0 at its      |          | (specification, section     |                                          |
|     | first beat, or        |          | 3.2).                       |                                          |
|     | dropped by the        |          |                             |                                          |
|     | filter) still         |          |                             |                                          |
|     | arrived, so a table   |          |                             |                                          |
|     | write inside it was   |          |                             |                                          |
|     | accepted.             |          |                             |                                          |
+-----+-----------------------+----------+-----------------------------+------------------------------------------+
| D34 | An evaluation that    | wrong    | The decision unit marks the | test_retire_in_flight in the reduced and |
|     | had started in the    |          | slot when a score carries   | full_lanes configurations (fail on the   |
|     | tree array before an  |          | an uncorrectable word and   | previous RTL, pass), unit test decision  |
|     | earlier evaluation of |          | suppresses every later      |                                          |
|     | its slot found an     |          | score of that slot          |                                          |
|     | uncorrectable node or |          | (EVAL_SUPPRESSED_MODEL)     |                                          |
|     | leaf word was scored  |          | until the slot is verified  |                                          |
|     | and could signal,     |          | again (specification,       |                                          |
|     | because the slot was  |          | section 13.5). It also      |                                          |
|     | checked only at       |          | counts the tree array's     |                                          |
|     | issue.                |          | suppressions at issue, so   |                                          |
|     |                       |          | that two in one cycle are   |                                          |
|     |                       |          | both counted.               |                                          |
+-----+-----------------------+----------+-----------------------------+------------------------------------------+

7. Port-to-port paths of the layout pieces
==========================================

make pnr lays out every unit or piece alone, and the SDC gives each input port 30 % of the
period as input delay and each output port 30 % as output delay. A combinational path from an
input port to an output port of a piece therefore has about 1,000 ps for its logic and wires,
while a path that starts or ends at a register has about 2,000 ps. The path from position_i to
next_position_o of sgb_tree_level missed setup by 521 ps after placement (make pnr-unit
UNIT=sgb_tree_level), and the scrub pass outputs of sgb_decision and sgb_context_mgr were among
the port-to-port paths of earlier runs.

Every entry of PNR_UNITS was read with Yosys at the size of make pnr (4 lanes, 256 instruments)
as the flow reads it, with the macros and the cut modules as black boxes, and then elaborated
with proc, flatten and opt, without mapping to cells. Each output bit was traced back through
combinational cells to the input ports, and the trace stopped at flops and macros. Inputs and
outputs without the _i or _o suffix are nets of a cut instance, which become ports of the piece.
sgb_ram_1r1w, sgb_feature_lane, sgb_fp_fma_bf16, sgb_fp_mul_bf16 and sgb_error_mgr have no such
path. Since the changes below, every piece has been synthesized again with the split path
budgets of row D20 (README, Split paths).

The paths in the following table were not needed in the same cycle and were registered at the
producing side. The scrub pass pulses and the statistics increments now reach the error manager
and the register file one cycle later, which moves the update of SCRUB_PASSES,
SCRUB_PASSES_ARRAY and the statistics counters by one cycle. The specification fixes no cycle
for these updates (Sutherlin-GBDT Interface Specification, sections 15.4 and 15.12). The tree
level keeps its cycle behaviour exactly. After the change, the unit tests of the changed units,
every top-level test of the reduced configuration, six top-level tests of the full
configuration (test_basic, test_gap_snapshot, test_sink_stall_failing_packet, test_latency_32b,
test_err_node, test_node_double_error), make lint, make elab and make formal passed, and every
unit and top-level test passed again in the latest CI run.

+--------------------------+----------------------+--------------------+----------------------+--------------------+------------------------+
| Piece                    | Inputs               | Output             | Logic on the path    | Destination        | Change                 |
+==========================+======================+====================+======================+====================+========================+
| sgb_tree_level           | position_i           | next_position_o    | half select of the   | position register  | The path so far is     |
|                          |                      |                    | node pair, 64-to-1   | of the next level  | registered in the      |
|                          |                      |                    | feature select,      |                    | level (position_q)     |
|                          |                      |                    | total-order compare  |                    | instead of the lane.   |
|                          |                      |                    |                      |                    | Same cycle behaviour.  |
+--------------------------+----------------------+--------------------+----------------------+--------------------+------------------------+
| sgb_decision             | prefetch_i,          | scrub_wrap_o       | threshold port       | error manager pass | Registered.            |
|                          | scrub_cfg_i          |                    | arbitration, scrub   | counters           |                        |
|                          |                      |                    | walker               |                    |                        |
+--------------------------+----------------------+--------------------+----------------------+--------------------+------------------------+
| sgb_decision             | score_i              | count_inc_o        | threshold compare,   | register file      | Registered.            |
|                          |                      |                    | admission, confirm   | statistics         |                        |
|                          |                      |                    | or retract           | counters           |                        |
+--------------------------+----------------------+--------------------+----------------------+--------------------+------------------------+
| sgb_context_mgr.rest     | wb_i, wb_valid_i,    | scrub_wrap_o       | lookup, write-back   | error manager pass | Registered.            |
|                          | sym_i, sym_valid_i,  |                    | and host arbitration | counters           |                        |
|                          | rsp_ready_i,         |                    | of the SYMBOL, STATE |                    |                        |
|                          | reg_req_i,           |                    | and MAP ports, scrub |                    |                        |
|                          | scrub_cfg_i,         |                    | walkers              |                    |                        |
|                          | state_write,         |                    |                      |                    |                        |
|                          | tokens_done,         |                    |                      |                    |                        |
|                          | clear_pending        |                    |                      |                    |                        |
+--------------------------+----------------------+--------------------+----------------------+--------------------+------------------------+
| sgb_ingress_parser       | s_axis_tvalid_i,     | scrub_wrap_o       | filter lookup and    | error manager pass | Registered in the      |
|                          | active_i, reg_req_i, |                    | host arbitration,    | counters           | filter.                |
|                          | scrub_cfg_i          |                    | scrub walker         |                    |                        |
+--------------------------+----------------------+--------------------+----------------------+--------------------+------------------------+
| sgb_tree_array.rest      | node_req_i,          | scrub_wrap_o       | node bank access     | error manager pass | Registered.            |
|                          | scrub_cfg_i          |                    | arbitration, scrub   | counters           |                        |
|                          |                      |                    | walker               |                    |                        |
+--------------------------+----------------------+--------------------+----------------------+--------------------+------------------------+
| sgb_field_extractor.rest | item_i,              | scrub_wrap_o       | TYPE and FIELD port  | error manager pass | Registered in the      |
|                          | item_valid_i,        |                    | arbitration, scrub   | counters           | field tables.          |
|                          | reg_req_i,           |                    | walkers              |                    |                        |
|                          | scrub_cfg_i          |                    |                      |                    |                        |
+--------------------------+----------------------+--------------------+----------------------+--------------------+------------------------+
| sgb_leaf_reduce          | leaf_req_i,          | scrub_wrap_o       | leaf bank            | error manager pass | Registered.            |
|                          | leaf_slot_i,         |                    | arbitration, scrub   | counters           |                        |
|                          | scrub_cfg_i          |                    | walker               |                    |                        |
+--------------------------+----------------------+--------------------+----------------------+--------------------+------------------------+
| sgb_feature_tables       | row_request_i,       | scrub_wrap_o       | UPDATE and FEATURE   | error manager pass | Registered.            |
|                          | use_i, reg_req_i,    |                    | port arbitration,    | counters           |                        |
|                          | scrub_cfg_i          |                    | scrub walkers        |                    |                        |
+--------------------------+----------------------+--------------------+----------------------+--------------------+------------------------+

The paths in the following table stay combinational. A loop is a path that the whole block needs
within one cycle, a handshake is a ready or valid that the other side uses in the same cycle,
and an evaluation path would add a cycle to the latency of a signal record.

+--------------------------+----------------------+--------------------+----------------------+--------------------+------------------------+
| Piece                    | Inputs               | Outputs            | Logic on the path    | Destination        | Reason it stays        |
+==========================+======================+====================+======================+====================+========================+
| sgb_tree_level           | feature_i,           | next_position_o    | 64-to-1 feature      | read address of    | Loop. The compare      |
|                          | missing_i,           |                    | select, NaN and      | the level two      | picks the pair that    |
|                          | compare_vector_i     |                    | missing test,        | below, position    | the level two below    |
|                          |                      |                    | total-order compare  | register of the    | reads in the same      |
|                          |                      |                    |                      | next level         | cycle.                 |
+--------------------------+----------------------+--------------------+----------------------+--------------------+------------------------+
| sgb_tree_lane.rest       | next_position,       | eval_addr          | wires                | read address of    | Loop, as above.        |
|                          | read_issue_i         |                    |                      | the level two      |                        |
|                          |                      |                    |                      | below              |                        |
+--------------------------+----------------------+--------------------+----------------------+--------------------+------------------------+
| sgb_tree_lane.rest       | next_position        | g_level_k_position | wires                | position register  | Feed-through without   |
|                          |                      |                    |                      | of the next level  | logic.                 |
+--------------------------+----------------------+--------------------+----------------------+--------------------+------------------------+
| sgb_model_store          | packet_accept_i,     | cmd_open_o         | write permission of  | register file,     | Same cycle. The answer |
|                          | packet_accept_slot_i |                    | the target slot      | answer to a        | follows the slot in    |
|                          |                      |                    |                      | MODEL_CMD write    | the cycle of the       |
|                          |                      |                    |                      |                    | write.                 |
+--------------------------+----------------------+--------------------+----------------------+--------------------+------------------------+
| sgb_ingress_buffer       | beat_i,              | beat_o,            | bypass of the empty  | message framer     | Evaluation path. A     |
|                          | beat_valid_i,        | beat_valid_o       | buffer               |                    | register adds a cycle. |
|                          | ecc_inject_i         |                    |                      |                    |                        |
+--------------------------+----------------------+--------------------+----------------------+--------------------+------------------------+
| sgb_ingress_buffer       | beat_i,              | overrun_o          | routing and loss of  | parser, drop       | Same cycle.            |
|                          | beat_valid_i,        |                    | a beat               | decision at the    |                        |
|                          | beat_ready_i,        |                    |                      | first beat         |                        |
|                          | ecc_inject_i         |                    |                      |                    |                        |
+--------------------------+----------------------+--------------------+----------------------+--------------------+------------------------+
| sgb_decision             | score_i, prefetch_i  | busy_o             | OR of the valids     | STATUS.IDLE        | Same cycle. IDLE       |
|                          |                      |                    |                      |                    | admits host table      |
|                          |                      |                    |                      |                    | writes (S4).           |
+--------------------------+----------------------+--------------------+----------------------+--------------------+------------------------+
| sgb_regfile              | active_i             | s_axil_awready_o,  | one gate             | sgb_top ports      | Port timing (D5).      |
|                          |                      | s_axil_wready_o,   |                      |                    | active_i is a register |
|                          |                      | s_axil_arready_o   |                      |                    | in sgb_top.            |
+--------------------------+----------------------+--------------------+----------------------+--------------------+------------------------+
| sgb_ingress_parser       | active_i             | s_axis_tready_o    | wire                 | sgb_top port       | Port timing (D5).      |
+--------------------------+----------------------+--------------------+----------------------+--------------------+------------------------+
| sgb_ingress_parser       | active_i,            | frame_start_o      | first beat of a      | model store, slot  | Same cycle. Slots swap |
|                          | s_axis_tvalid_i      |                    | frame                | swap and command   | only between packets.  |
|                          |                      |                    |                      | gate               |                        |
+--------------------------+----------------------+--------------------+----------------------+--------------------+------------------------+
| sgb_msg_framer           | item_ready_i,        | beat_ready_o,      | ready chain, host    | ingress buffer,    | Handshake.             |
|                          | host_op_valid_i      | host_op_ready_o    | operation slot       | register file      |                        |
+--------------------------+----------------------+--------------------+----------------------+--------------------+------------------------+
| sgb_eval_queue.rest      | eval_i,              | eval_ready_o,      | push and pop, SECDED | tree array, queue  | Handshake and          |
|                          | eval_valid_i,        | drop_o,            | encode and flip      | storage (flops,    | evaluation path. A     |
|                          | head_pop_i,          | drop_instrument_o, |                      | sgb_ram_1r1w)      | register adds a cycle. |
|                          | ecc_inject_i         | drop_pkt_id_o,     |                      |                    |                        |
|                          |                      | ram_write,         |                      |                    |                        |
|                          |                      | ram_read,          |                      |                    |                        |
|                          |                      | stored_code        |                      |                    |                        |
+--------------------------+----------------------+--------------------+----------------------+--------------------+------------------------+
| sgb_tree_array.rest      | node_req_i,          | node_req_ready_o,  | host, scrub and      | model store, node  | Same cycle. An access  |
|                          | scrub_cfg_i,         | maint_lane_req,    | write-back           | bank port of every | is placed against the  |
|                          | ecc_inject_i         | maint_we,          | arbitration of the   | level              | evaluation reads of    |
|                          |                      | maint_writeback,   | node banks, SECDED   |                    | that cycle             |
|                          |                      | maint_slot,        | encode, flip         |                    | (specification,        |
|                          |                      | maint_level,       |                      |                    | section 14.2).         |
|                          |                      | maint_addr,        |                      |                    |                        |
|                          |                      | maint_wdata,       |                      |                    |                        |
|                          |                      | maint_flip         |                      |                    |                        |
+--------------------------+----------------------+--------------------+----------------------+--------------------+------------------------+
| sgb_tree_array.rest      | eval_ce, eval_ue,    | writeback_eval,    | choice of the word   | write-back         | Same cycle. The        |
|                          | eval_addr, lane_ce   | writeback_load,    | to write back        | register of the    | corrected word is at   |
|                          |                      | eval_fault_level   |                      | lane               | the lane only in that  |
|                          |                      |                    |                      |                    | cycle.                 |
+--------------------------+----------------------+--------------------+----------------------+--------------------+------------------------+
| sgb_tree_array.rest      | lane_rdata, lane_ue  | node_rsp_o         | one gate after the   | model store        | Short.                 |
|                          |                      |                    | lane's read register |                    |                        |
+--------------------------+----------------------+--------------------+----------------------+--------------------+------------------------+
| sgb_tree_array.rest      | queue_busy,          | busy_o,            | OR, pop control      | STATUS.IDLE, error | Handshake.             |
|                          | queue_inject_done,   | inject_done_o,     |                      | manager,           |                        |
|                          | head_valid,          | head_pop,          |                      | evaluation queue   |                        |
|                          | head_after_token,    | token_pop          |                      |                    |                        |
|                          | queue_token_valid    |                    |                      |                    |                        |
+--------------------------+----------------------+--------------------+----------------------+--------------------+------------------------+
| sgb_leaf_reduce          | leaf_req_i,          | leaf_req_ready_o,  | leaf bank            | tree array,        | Handshake.             |
|                          | leaf_slot_i          | busy_o             | arbitration          | STATUS.IDLE        |                        |
+--------------------------+----------------------+--------------------+----------------------+--------------------+------------------------+
| sgb_context_ring         | probe_i,             | newest_spec_o,     | ring entry compare   | allocation in the  | Same cycle. The ring   |
|                          | probe_slot_i         | newest_com_o,      |                      | lookup             | answers the lookup's   |
|                          |                      | older_com_o        |                      |                    | probe.                 |
+--------------------------+----------------------+--------------------+----------------------+--------------------+------------------------+
| sgb_context_ring         | state_write_grant_i  | drain_done_o,      | drain step on the    | context manager    | Handshake.             |
|                          |                      | host_clear_done_o, | grant                |                    |                        |
|                          |                      | drain_ce_count_o,  |                      |                    |                        |
|                          |                      | drain_ue_count_o,  |                      |                    |                        |
|                          |                      | drain_fault_o      |                      |                    |                        |
+--------------------------+----------------------+--------------------+----------------------+--------------------+------------------------+
| sgb_context_ring         | epoch_partition_i,   | epoch_o,           | epoch select, wire   | context manager    | Same cycle, short.     |
|                          | init_done_i          | token_ready_o      |                      |                    |                        |
+--------------------------+----------------------+--------------------+----------------------+--------------------+------------------------+
| sgb_context_mgr.rest     | newest_spec,         | alloc              | allocation decision  | ring               | Same cycle, as the     |
|                          | newest_com,          |                    |                      |                    | probe.                 |
|                          | older_com,           |                    |                      |                    |                        |
|                          | ring_full,           |                    |                      |                    |                        |
|                          | ring_drained         |                    |                      |                    |                        |
+--------------------------+----------------------+--------------------+----------------------+--------------------+------------------------+
| sgb_context_mgr.rest     | wb_i, wb_valid_i,    | sym_ready_o,       | STATE port           | extractor, ring    | Handshake.             |
|                          | rsp_ready_i,         | scb_read,          | arbitration, ready   |                    |                        |
|                          | tokens_done,         | state_write_grant  |                      |                    |                        |
|                          | clear_pending,       |                    |                      |                    |                        |
|                          | state_write          |                    |                      |                    |                        |
+--------------------------+----------------------+--------------------+----------------------+--------------------+------------------------+
| sgb_context_mgr.rest     | ring_busy,           | busy_o,            | OR                   | STATUS.IDLE, error | Same cycle. The error  |
|                          | inject_scb           | inject_done_o      |                      | manager            | manager disarms an     |
|                          |                      |                    |                      |                    | injection on the       |
|                          |                      |                    |                      |                    | pulse.                 |
+--------------------------+----------------------+--------------------+----------------------+--------------------+------------------------+
| sgb_field_lane           | start_i, window_i,   | raw_o              | byte select and      | symbol FIFO of the | Evaluation path. A     |
|                          | size8_i,             |                    | order                | extractor          | register adds a cycle  |
|                          | big_endian_i         |                    |                      |                    | to the lookup.         |
+--------------------------+----------------------+--------------------+----------------------+--------------------+------------------------+
| sgb_field_extractor.rest | lane_value           | fld_o              | bypass of the output | feature unit       | Evaluation path. The   |
|                          |                      |                    | FIFO                 |                    | bypass keeps the       |
|                          |                      |                    |                      |                    | latency.               |
+--------------------------+----------------------+--------------------+----------------------+--------------------+------------------------+
| sgb_feature_unit.rest    | fld_i, fld_valid_i,  | fld_ready_o,       | item take, table     | extractor, context | Handshake and          |
|                          | rsp_i, rsp_valid_i,  | rsp_ready_o,       | use, blend into the  | manager, feature   | evaluation path. Not   |
|                          | row_ready, blend     | take_item,         | lane word            | tables and lanes   | changed.               |
|                          |                      | use_tables,        |                      |                    |                        |
|                          |                      | lane_word          |                      |                    |                        |
+--------------------------+----------------------+--------------------+----------------------+--------------------+------------------------+
| sgb_feature_tables       | use_i                | use_ue_o           | one gate             | feature unit       | Short. Not changed.    |
+--------------------------+----------------------+--------------------+----------------------+--------------------+------------------------+
