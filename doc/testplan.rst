.. =============================================================================
.. testplan.rst : top-level test plan and cover points
.. =============================================================================

==========================
Sutherlin-GBDT Test Plan
==========================

1. Verification Design
======================

1.1 Reference model
-------------------

The top level is checked against one transaction-level reference model in Python (package
sgb_model under dv/model). It was written from the Sutherlin-GBDT Interface Specification
alone, without the RTL. The model takes frames in arrival order and host accesses in issue
order and computes everything that is visible at the ports: the records bit for bit, the
register read values, the counters, the sequence state and the committed instrument state.
Every FP32 result and flag comes from Berkeley SoftFloat through softfloatpy, which uses the
RISC-V specialization that the specification requires. Frames are built with scapy, the
corrupt ones included.

Each test is a scenario in dv/model/sgb_model/tests.py or one of the test modules it imports
(error_tests.py, random_tests.py, cross_tests.py, inject_tests.py, edge_tests.py,
packet_end_tests.py, register_tests.py and slot_tests.py). A scenario drives the model and, in
step with it, writes the host program and the frames that the testbench replays, so an expected
value is always the model's value at the point in the host program where the testbench reads
it. The model follows the output FIFO only where the test fixes the sink timing: with the sink
ready or randomly stalled the tests keep the FIFO far from full, and the tests that drop
records keep the sink stalled while the FIFO fills.

The model also holds the register table of the specification in regs.py, with the access
type, reset value and defined bits of every register. test_register_fields takes its
expected values from that table and requires the model to agree. The table is the only
source for reads made before initialization ends, where STATUS, IRQ_STATUS and the scrub
counters have no model value.

1.2 Testbench
-------------

The testbench (tb_top in dv/tb) is module based. It instantiates sgb_top with the LANES and
INSTRUMENTS parameters and the three bus-functional models in the following table.

+---------------+----------------------------------------------------------------------------------+
| Model         | Behaviour                                                                        |
+===============+==================================================================================+
| tb_mac_source | Sends frames at 10GbE line rate from a credit of 3.90625 bytes per cycle, with   |
|               | 24 byte times of FCS, preamble and inter-frame gap per frame. A frame can        |
|               | instead be sent as a burst of one beat per cycle, and the credit it borrows is   |
|               | paid back before the next frame. A flood frame is sent at one beat per cycle and |
|               | pays nothing back, so the input runs above line rate. tuser is set on the last   |
|               | beat. Around a reset it can also present one-beat frames in consecutive cycles.  |
+---------------+----------------------------------------------------------------------------------+
| tb_sink       | Holds m_axis_tready_i at 1, at 0, or at a random level with a set percentage     |
|               | from a seeded xorshift generator.                                                |
+---------------+----------------------------------------------------------------------------------+
| tb_axil_host  | Performs AXI4-Lite writes and reads, and returns the response. AW and W are      |
|               | presented together unless the host program holds either back by a number of      |
|               | cycles, and bready and rready can be held back too. A reset abandons the access  |
|               | in progress. The host program adds expected data, masks and polls on status      |
|               | bits.                                                                            |
+---------------+----------------------------------------------------------------------------------+

Inputs change at the falling edge of the clock and outputs are sampled one time unit later, so
every handshake is decided before the rising edge that performs it.

The scoreboard compares every record with the expected list, in order and bit for bit. It
also checks, independently of the model, that tkeep is 0xFF, that tlast marks exactly the
second beat, that no signal follows its packet's confirm or retract, that every packet with
a signal gets exactly one confirm or retract, and that the count in it equals the number of
signals seen. While rst_ni is low and for the two cycles after its release, s_axis_tready_o,
the AXI4-Lite ready outputs, m_axis_tvalid_o and irq_o must be 0.

sgb_top itself carries concurrent assertions of the port rules, which run in every top-level
test. They check the reset values of the Interface Specification, section 2.2 (s_axis_tready_o,
the AXI4-Lite ready and response valid outputs, m_axis_tvalid_o and irq_o at 0 while in reset,
and s_axis_tready_o at 1 after it), that a record beat and an AXI4-Lite response stay valid and
unchanged until they are taken, and that a write or read response only follows an accepted
request, with at most one of each outstanding. The RAM wrappers assert that their addresses are
in range and their controls known, and the FP pipelines assert their latency, the default NaN
and the consistency of their flags.

At the end of each test the host clears CTRL.ENABLE, waits for STATUS.IDLE, issues
STATS_SNAPSHOT and reads all 40 counters, the sequence state of the partitions in use, and
the committed state of every instrument of the test through HOST_READ (valid bits, epoch and
all 16 words). The state memory access counts are checked through STATE_READS and
STATE_WRITES. SCRUB_BUBBLES is checked as section 1.5 describes. A test passes when the
simulation ends with exit code 0 and prints TEST PASSED.
A cycle watchdog, set from the test's own length, ends a hung run with $fatal.

1.3 Latency measurement
-----------------------

For every signal record the testbench takes the edge at which the input beat carrying byte
H - 1 of the message was taken, and the edge that first presented beat 0 of the record. The
difference is the latency of the Interface Specification, section 17.1. Records are grouped
by the frame that carried their message, and the testbench reports the maximum and mean of
each group. A group with a limit fails when its maximum exceeds the limit or when it measured
no signal. In a loose group, whose evaluations may be dropped for a full evaluation queue,
the scoreboard skips expected records that were not sent (a record is named by its kind,
packet and message) and checks the signal count of a confirm or retract against the signals
seen. The number of expected signals skipped is compared with EVAL_DROPPED.

1.4 Files of a test
-------------------

The command ``python3 dv/model/gen_test.py --test NAME --out RUNDIR --lanes L --instruments I``
writes the files in the following table. The testbench runs with RUNDIR as its working
directory.

+--------------+-----------------------------------------------------------------------------------+
| File         | Content                                                                           |
+==============+===================================================================================+
| frames.txt   | frames as beats (data, tkeep, tlast, tuser), their batch, pacing mode, idle       |
|              | cycles before them, and the beats whose time the latency needs                    |
+--------------+-----------------------------------------------------------------------------------+
| host.txt     | host program: writes with expected response, reads with expected value and mask,  |
|              | polls, idle cycles, batch release and wait, waits for a beat of a frame, sink     |
|              | mode, waits for the expected records, resets, reported registers (some required   |
|              | to be above 0, or above 0 and below a given count), registers held to the bound   |
|              | of section 1.5, the scrub pass watch with its scaling and limit, fault read-outs  |
|              | matched in any order, checks of the irq_o level, accesses timed against a bound,  |
|              | a write left waiting while the program goes on and the check of its response, a   |
|              | write repeated while it gets SLVERR, and the end                                  |
+--------------+-----------------------------------------------------------------------------------+
| records.txt  | expected records per reset phase, with the beat that carried the handover byte    |
|              | and the latency group                                                             |
+--------------+-----------------------------------------------------------------------------------+
| limits.txt   | watchdog, number of reset phases, latency limits and loose groups                 |
+--------------+-----------------------------------------------------------------------------------+
| cover.txt    | cover points that the model saw in this test, with hit counts                     |
+--------------+-----------------------------------------------------------------------------------+
| expected.log | every evaluation with its score and outcome, the records and the counters, for    |
|              | reading a failure                                                                 |
+--------------+-----------------------------------------------------------------------------------+

Counters, sequence state and committed state are expected reads in host.txt, labelled with
the register they check. A wait for beat k of frame f ends at the rising edge that takes that
beat, or at once when that beat or a later one has already been presented, so the next host
command starts after the beat. The idle cycles before frame f never end it. The simulation
takes two plusargs for reading a failure: +trace prints every host command as it starts, and
+max_errors=N raises the number of errors printed (20 by default).

1.5 Scrub bubbles
-----------------

Every top-level test checks SCRUB_BUBBLES with the other counters of each STATS_SNAPSHOT that
it reads. The model chooses the check, and the testbench, which owns the cycle count,
evaluates the bound.
Only trees occupy the active slot's node and leaf banks (Interface Specification, section
14.2), so no scrub step, host read or write-back can wait on them before the first input beat
after a reset. The first bubble follows a wait of 512 cycles and every later one comes at least
512 cycles after the one before, so the bound is

    B = floor((t_snapshot - t_traffic) / 512)

where t_traffic is the cycle of the first beat with s_axis_tvalid_i at 1 after the last
release of rst_ni, and t_snapshot the cycle in which the testbench has the response of the
last STATS_SNAPSHOT write. B is 0 when no beat arrived before the snapshot. Taking the cycle
of the response rather than of the snapshot itself only loosens the bound. The testbench
prints each bounded count with its bound and cycles.

The checks are given in the following table.

+-----------------+----------------------------------------------------------------------------+
| Check           | Applies when                                                               |
+=================+============================================================================+
| exactly 0       | the model processed every frame since the last reset, and either the       |
|                 | evaluations since that reset are at most 60 at LANES = 16 (13 at           |
|                 | LANES = 4), or at most that many ran while SCRUB_INTERVAL was not 0 and no |
|                 | MODEL_CMD READ of the active slot and no correctable node or leaf word of  |
|                 | the active slot was met                                                    |
+-----------------+----------------------------------------------------------------------------+
| at most B       | every other test                                                           |
+-----------------+----------------------------------------------------------------------------+
| above 0, at     | test_scrub_line_rate, whose node and leaf passes need bubbles              |
| most B          |                                                                            |
+-----------------+----------------------------------------------------------------------------+

An evaluation holds the banks for 128 / LANES issue cycles, so 60 evaluations at LANES = 16
hold them for at most 480 consecutive cycles and 13 at LANES = 4 for at most 416. Both stay
below 512 by more than the 128 / LANES + 16 cycles that a host read may add, so no wait reaches
512 cycles. Without the scrub, host reads and write-backs of the active slot's banks, nothing
waits at all.

2. Tests
========

2.1 Test list
-------------

dv/tests/top_tests.txt lists every top-level test with its configuration and its simulation
seed. Every unit and top-level simulation starts from random initial state
(+verilator+rand+reset+2) on a fixed +verilator+seed, which is the third column of the list
for a top-level test and the entry in dv/unit/seeds.txt for a unit test. The testbench is
built in the three configurations of the following table.

+------------+-------+-------------+--------------------------------------------------------------+
| Name       | LANES | INSTRUMENTS | Tests                                                        |
+============+=======+=============+==============================================================+
| full       | 16    | 1,024       | every test not named below, test_edge_full_limits, and       |
|            |       |             | test_basic, test_gap_snapshot,                               |
|            |       |             | test_sink_stall_failing_packet,                              |
|            |       |             | test_edge_tree_compare_values, test_edge_reduction_order,    |
|            |       |             | test_edge_command_arg_rewrite, test_register_fields,         |
|            |       |             | test_err_state_row_programs, test_err_lost_version_programs, |
|            |       |             | test_err_slot_word_after_swap, test_host_model_commands,     |
|            |       |             | test_host_array_timing, test_seq_ring_overlap,               |
|            |       |             | test_state_symbol_rewrite, test_store_sibling_words,         |
|            |       |             | test_store_swap_chain_release, test_scrub_writeback_readers, |
|            |       |             | test_scrub_lane_writebacks and                               |
|            |       |             | test_scrub_uncorrectable_words, which also run in the        |
|            |       |             | reduced configuration                                        |
+------------+-------+-------------+--------------------------------------------------------------+
| reduced    | 4     | 256         | test_basic, test_gap_snapshot,                               |
|            |       |             | test_sink_stall_failing_packet, test_scrub_line_rate,        |
|            |       |             | test_scrub_issue_load, test_no_array_access_timing,          |
|            |       |             | test_err_model_write, test_err_inject_writeback,             |
|            |       |             | test_err_flip_past_codeword, test_err_eval_writeback_flip,   |
|            |       |             | test_err_map_rewrite_flip, test_err_map_scrub_flip,          |
|            |       |             | test_err_host_clear_scb, test_err_host_read_scb,             |
|            |       |             | test_err_drain_commit_order, test_err_pending_slot_error,    |
|            |       |             | test_err_slot_word_after_swap, test_err_update_corrected,    |
|            |       |             | test_err_fault_queue_corrected, test_err_map_first_lookup,   |
|            |       |             | test_err_state_row_programs, test_err_lost_version_programs, |
|            |       |             | test_err_drain_row_programs, the random tests of seeds 4 and |
|            |       |             | 7 to 10, every test_cross test, every test_edge test but     |
|            |       |             | test_edge_full_limits, test_format_fault_index,              |
|            |       |             | test_last_context_packet_end, test_format_with_length_error, |
|            |       |             | test_version_in_flight, test_message_cut_by_frame_end,       |
|            |       |             | test_register_fields, test_state_word_invalid,               |
|            |       |             | test_lookup_meets_drain, test_token_burst_flood,             |
|            |       |             | test_token_burst_backlog, test_token_credit_limit,           |
|            |       |             | test_slot_release_packet_ends,                               |
|            |       |             | test_slot_buffer_double_error,                               |
|            |       |             | test_packet_id_buffer_double_error, every test_end test but  |
|            |       |             | test_end_overrun_stalled and test_end_dense_ends,            |
|            |       |             | test_fixed_point_ties, test_ewma_rounding,                   |
|            |       |             | test_feature_exact, test_stale_features,                     |
|            |       |             | test_marker_handover, test_feature_back_to_back, every       |
|            |       |             | test_inj test, every test_seq test, every test_score test,   |
|            |       |             | test_record_fields_retract_order, test_fifo_drops_exact,     |
|            |       |             | test_retire_in_flight, test_retire_swap_in_flight, every     |
|            |       |             | test_state test, every test_store test,                      |
|            |       |             | test_frame_check_pairs, test_frame_last_beat_widths,         |
|            |       |             | test_format_header_lanes, test_message_outcome_order,        |
|            |       |             | test_frame_header_scramble, test_payload_compose_random,     |
|            |       |             | every test_table test but test_table_dense_evaluation,       |
|            |       |             | test_scrub_pass_counters, test_scrub_writeback_readers,      |
|            |       |             | test_scrub_lane_writebacks, test_scrub_uncorrectable_words,  |
|            |       |             | test_counter_snapshot_in_packet, test_irq_sources_refire and |
|            |       |             | every test_host test but test_host_port_timing               |
+------------+-------+-------------+--------------------------------------------------------------+
| full_lanes | 16    | 256         | test_scrub_full_rate, test_feature_exact,                    |
|            |       |             | test_feature_back_to_back and test_retire_in_flight, which   |
|            |       |             | also run in the reduced configuration, and                   |
|            |       |             | test_table_dense_evaluation                                  |
+------------+-------+-------------+--------------------------------------------------------------+

The list holds 224 runs of 202 tests. full_lanes has the tree array, and with it the node and
leaf arrays, of the full configuration and the instrument arrays of the reduced one, so the
scrub can be timed under the full evaluation load, and the features checked on 16 lanes, in a
shorter simulation.
test_no_array_access_timing needs an instrument number that SLOT and INSTRUMENT can exceed,
which the full configuration does not have. Each test checks the records, counters, sequence
state and committed state as in section 1.2, and in addition the points in the following table.

+--------------------------------------+-----------------------------------------------------------+
| Test                                 | Stimulus and specific checks                              |
+======================================+===========================================================+
| test_basic                           | One packet with one signal and its confirm. DECERR,       |
|                                      | SLVERR for an unaligned address and a partial strobe, and |
|                                      | no write then.                                            |
+--------------------------------------+-----------------------------------------------------------+
| test_vlan_untagged                   | Tagged and untagged frames with VLAN IDs 0, 100 and 4095. |
|                                      | A tagged frame with a non-IPv4 EtherType and an 802.1ad   |
|                                      | frame are dropped. Evaluating messages start in every     |
|                                      | byte lane.                                                |
+--------------------------------------+-----------------------------------------------------------+
| test_drop_reasons                    | Every frame drop reason, a DF-only frame that is          |
|                                      | accepted, the tuser abort, a frame ending before its IPv4 |
|                                      | total length, each payload format error, and messages     |
|                                      | skipped for type, symbol, partition and layout.           |
+--------------------------------------+-----------------------------------------------------------+
| test_long_frame_drop                 | The largest packet (IPv4 total length 1,500), the same    |
|                                      | with 600 and with 7,486 bytes of padding, and total       |
|                                      | lengths 1,501 and 1,580, which are dropped.               |
+--------------------------------------+-----------------------------------------------------------+
| test_marker_last_beat_tuser          | The handover byte in the last beat of a good frame and of |
|                                      | a tuser frame, full and partial last beats, then good     |
|                                      | packets for the same and another instrument.              |
+--------------------------------------+-----------------------------------------------------------+
| test_two_msgs_failing_frame          | Two messages of one instrument in a tuser frame, in a     |
|                                      | frame with a format error and with a snapshot inside. The |
|                                      | committed state is read between the packets.              |
+--------------------------------------+-----------------------------------------------------------+
| test_aba_min_spacing                 | A, B, A in 16-byte messages, at line rate and in bursts,  |
|                                      | with every fifth packet failing.                          |
+--------------------------------------+-----------------------------------------------------------+
| test_abca_min_spacing                | The same with A, B, C, A.                                 |
+--------------------------------------+-----------------------------------------------------------+
| test_signal_last_in_packet_x100      | 100 packets whose only signaling message is the last one, |
|                                      | every tenth failing. A leaked reservation would stop      |
|                                      | signals after about 31 packets.                           |
+--------------------------------------+-----------------------------------------------------------+
| test_back_to_back_packets_abort      | 40 short packets back to back for two instruments,        |
|                                      | alternating commits with tuser and message count aborts.  |
+--------------------------------------+-----------------------------------------------------------+
| test_alternating_16b_line_rate       | 20 full frames of 91 16-byte updating messages for two    |
|                                      | alternating instruments at line rate. No overrun, every   |
|                                      | packet commits, and the EWMA chain ends bit exact.        |
+--------------------------------------+-----------------------------------------------------------+
| test_single_instrument_16b_line_rate | The same for one instrument.                              |
+--------------------------------------+-----------------------------------------------------------+
| test_sink_stall_failing_packet       | With the sink stalled, five packets fill 30 entries, a    |
|                                      | failing packet gets one signal and its retract, a good    |
|                                      | packet loses its only signal, and the next records carry  |
|                                      | DROPPED. Then random backpressure with a failing packet.  |
+--------------------------------------+-----------------------------------------------------------+
| test_thresholds_special_values       | Features of +0, -0, infinities, quiet and signalling NaNs |
|                                      | of both signs, subnormals and the largest number against  |
|                                      | node thresholds of the same values, default directions,   |
|                                      | infinite, overflowing and NaN scores, and NaN, infinite,  |
|                                      | signed-zero and subnormal decision thresholds.            |
+--------------------------------------+-----------------------------------------------------------+
| test_gap_snapshot                    | A gap with a snapshot inside the gapped packet, staleness |
|                                      | in later packets, a failed gapped packet, the RESET flag, |
|                                      | a gapped heartbeat, and IRQ_STATUS.GAP set and cleared.   |
+--------------------------------------+-----------------------------------------------------------+
| test_gap_host_clear                  | A gap, then a host clear of the stale instrument, and a   |
|                                      | clear placed among packets of another instrument at line  |
|                                      | rate.                                                     |
+--------------------------------------+-----------------------------------------------------------+
| test_duplicates                      | Whole, partial, heartbeat, failed and far-behind          |
|                                      | duplicates, and sequence numbers that wrap past 2^64.     |
+--------------------------------------+-----------------------------------------------------------+
| test_model_swap_mid_packet           | ACTIVATE in the middle of a 40-message packet (the packet |
|                                      | keeps its slot), a write to the active slot (SLVERR), and |
|                                      | REVERT.                                                   |
+--------------------------------------+-----------------------------------------------------------+
| test_model_write_during_verify       | A model write during VERIFY fails it, ACTIVATE is         |
|                                      | refused, evaluations are suppressed, a wrong CRC fails,   |
|                                      | and the right one passes.                                 |
+--------------------------------------+-----------------------------------------------------------+
| test_model_write_after_swap          | Slots 1 (active) and 0 verified and all zeros, with every |
|                                      | score signaling. In each of eight rounds, ACTIVATE after  |
|                                      | beat 4 of a packet of 15 24-byte trades, the next frame   |
|                                      | at line rate, and a WRITE of the slot swapped out 0 to 12 |
|                                      | cycles after its first beat, repeated until it gets OKAY. |
|                                      | The first round evaluates the even trades, and the later  |
|                                      | rounds trades 0, 2, 4, 6, 8 and 14 alone, so that the     |
|                                      | last evaluation is still on its way to the tree array     |
|                                      | when the earlier ones have left it. The other trades name |
|                                      | a symbol of another partition. The first attempt must get |
|                                      | SLVERR, every evaluation of the packet must signal with   |
|                                      | the old slot unchanged, EVAL_SUPPRESSED_MODEL must stay   |
|                                      | 0, and a READ must return the leaf written. The slot is   |
|                                      | verified again for the next round.                        |
+--------------------------------------+-----------------------------------------------------------+
| test_model_verify_after_swap         | The same slots. ACTIVATE after beat 4 of a packet of 15   |
|                                      | 16-byte evaluating messages, the next frame at line rate, |
|                                      | and at its first beat a VERIFY of slot 1, repeated until  |
|                                      | it gets OKAY. The first attempt must get SLVERR and the   |
|                                      | walk must pass. Every evaluation of the packet must       |
|                                      | signal or be dropped for a full queue (a loose group,     |
|                                      | with EVAL_DROPPED equal to the signals missing), and      |
|                                      | EVAL_SUPPRESSED_MODEL must stay 0. A REVERT to slot 1 and |
|                                      | a packet on it follow.                                    |
+--------------------------------------+-----------------------------------------------------------+
| test_model_command_timing_in_verify  | MODEL_CMD VERIFY, ACTIVATE, REVERT, code 7, READ of node  |
|                                      | 63 and WRITE of the active slot, one at a time in random  |
|                                      | order and 1 to 900 cycles apart, during a verify walk,    |
|                                      | during a second walk started as soon as the first has     |
|                                      | ended, and with no walk running and an activation         |
|                                      | pending. Each response must come at most 4 cycles after   |
|                                      | the access was taken, timed as in                         |
|                                      | test_no_array_access_timing. BUSY must still be 1 after   |
|                                      | the last command of each walk, and both walks must pass.  |
+--------------------------------------+-----------------------------------------------------------+
| test_node_double_error               | A single-bit error written into the root of tree 0        |
|                                      | becomes a double-bit error through the write-back of the  |
|                                      | verify walk (scrub stopped). The first evaluation retires |
|                                      | the slot, later ones are suppressed, and a new slot       |
|                                      | restores service.                                         |
+--------------------------------------+-----------------------------------------------------------+
| test_program_table_double_error      | A double-bit error in a feature program word: packets     |
|                                      | abort while the sequence advances, evaluations are        |
|                                      | suppressed, and a rewrite of the word restores service.   |
+--------------------------------------+-----------------------------------------------------------+
| test_table_write_while_running       | Writes to the four table windows and the sequence window  |
|                                      | get SLVERR while enabled. Symbol and threshold writes are |
|                                      | taken. A type disabled while idle makes its messages      |
|                                      | unknown.                                                  |
+--------------------------------------+-----------------------------------------------------------+
| test_host_port_timing                | Register, filter, symbol and threshold accesses with      |
|                                      | OKAY, SLVERR and DECERR responses, with W up to five      |
|                                      | cycles after AW, AW four cycles after W, and bready and   |
|                                      | rready held back, then a bring-up and traffic with every  |
|                                      | channel held back.                                        |
+--------------------------------------+-----------------------------------------------------------+
| test_reset_mid_traffic               | Reset during a frame header with records in flight, an    |
|                                      | access in the first cycle after the internal reset ends,  |
|                                      | then a second reset with the access held from the release |
|                                      | of rst_ni. The records before each reset must be a prefix |
|                                      | of the expected ones.                                     |
+--------------------------------------+-----------------------------------------------------------+
| test_reset_first_cycle               | One-beat frames in every cycle from five cycles before    |
|                                      | the release of rst_ni: the seven beats that fall in reset |
|                                      | must be lost, and every beat from the first cycle after   |
|                                      | it must be taken (FRAMES and DROP_NOT_READY count exactly |
|                                      | those). An AXI4-Lite read and write in the same first     |
|                                      | cycle, or held from the release, complete with OKAY. A    |
|                                      | reset with records held in the output FIFO by a stalled   |
|                                      | sink, after which none of them is sent, one with records  |
|                                      | in flight under random backpressure, and a two-cycle      |
|                                      | reset in the middle of a frame whose tail counts once in  |
|                                      | DROP_NOT_READY.                                           |
+--------------------------------------+-----------------------------------------------------------+
| test_register_before_init            | After each of nine resets one register outside the        |
|                                      | arrays (global, model store, decision, error and context  |
|                                      | windows) is read and written while initialization runs.   |
|                                      | STATUS.INIT_DONE must still be 0 after each access, and   |
|                                      | the values must read back. Then the INIT_DONE interrupt   |
|                                      | and the counters, all 0.                                  |
+--------------------------------------+-----------------------------------------------------------+
| test_host_command_before_init        | HOST_READ, then after a reset HOST_CLEAR, written to      |
|                                      | COMMAND while initialization runs. The write is presented |
|                                      | while the host goes on reading: it must still wait after  |
|                                      | reads of STATUS and COMMAND_STATUS return INIT_DONE = 0   |
|                                      | and BUSY = 0, get OKAY, and be followed by INIT_DONE = 1. |
|                                      | BUSY must fall, and HOST_OPS counts the operation.        |
|                                      | STATE_VALID, STATE_EPOCH and every STATE_WORD must then   |
|                                      | read 0, because the HOST_READ finds an unknown symbol and |
|                                      | the HOST_CLEAR leaves the reset values. A bring-up, a     |
|                                      | clear and a read of known symbols and traffic follow.     |
+--------------------------------------+-----------------------------------------------------------+
| test_no_array_access_timing          | Reduced configuration. Each access that reaches no array  |
|                                      | runs after its own reset while initialization runs, and   |
|                                      | all of them again after it: writes and reads of 0x0280,   |
|                                      | 0x02FC, 0x0440 and 0x04FC (SLVERR, and OKAY with 0),      |
|                                      | SYMBOL_ENTRY with VALID and SLOT 256 or 1023, THR_INSTR   |
|                                      | with INSTRUMENT 256 with and without READ, MODEL_CMD      |
|                                      | codes 0, 6 and 255, READ and WRITE of node 63 and WRITE   |
|                                      | of the active slot (SLVERR), and ACTIVATE and REVERT      |
|                                      | (OKAY, refused). The testbench times every access from    |
|                                      | the edge that took it (for a write the later of AW and W) |
|                                      | to the edge that presented its response, which must be at |
|                                      | most 4 cycles (Interface Specification, section 2.5), and |
|                                      | holds reads and writes of ID, COMMAND_ARG, THR_UPPER and  |
|                                      | MODEL_STATUS to the same bound. STATUS.INIT_DONE must     |
|                                      | still be 0 after each access while initialization runs,   |
|                                      | and the refused writes must change nothing.               |
+--------------------------------------+-----------------------------------------------------------+
| test_latency_32b                     | Group 1 (limit 56 cycles): six full frames of 32-byte     |
|                                      | messages with handover points at message bytes 16, 20, 32 |
|                                      | and 16 at line rate, tagged and untagged, and twelve      |
|                                      | isolated messages. Group 2 reports ten frames of four     |
|                                      | 16-byte evaluating messages and group 3 ten frames of six |
|                                      | 24-byte ones, both at line rate.                          |
+--------------------------------------+-----------------------------------------------------------+
| test_throughput_20000                | 20,000 back-to-back 32-byte evaluating messages in 445    |
|                                      | frames at line rate over three partitions. EVALUATIONS is |
|                                      | 20,000 and EVAL_DROPPED is 0.                             |
+--------------------------------------+-----------------------------------------------------------+
| test_random_1 to test_random_10      | Eight batches of random packets on fixed seeds (the seeds |
|                                      | are in dv/tests/cases/random_seeds.txt): all message      |
|                                      | types, snapshots, unknown types and symbols, partition    |
|                                      | mismatches, tuser, format errors, partial duplicates,     |
|                                      | gaps, checksum and filter drops, VLAN tags, bursts and    |
|                                      | random backpressure. Between batches: host clears and     |
|                                      | reads, threshold writes, correctable errors injected into |
|                                      | the filter, symbol, state and threshold arrays, and one   |
|                                      | new image (with a correctable node or leaf word) verified |
|                                      | before or during a batch, then activated between or in    |
|                                      | the middle of a packet, and a revert. During a batch: a   |
|                                      | host clear, host read or threshold write of an instrument |
|                                      | that the batch does not use. Once per test, frames of     |
|                                      | 16-byte messages at one beat per cycle must overrun the   |
|                                      | ingress buffer (PKT_OVERRUN not 0), and a reset follows   |
|                                      | in the middle of such a frame, whose tail ends either in  |
|                                      | reset or after it (DROP_NOT_READY). After the reset no    |
|                                      | model is loaded until the image of that test, so          |
|                                      | evaluations may be suppressed. ECC_UNCORRECTABLE of every |
|                                      | scrubbed array must be 0, and ECC_CORRECTED is reported.  |
+--------------------------------------+-----------------------------------------------------------+
| test_latency_16b_frames              | Group 4: six full frames (IPv4 total length 1,500) of 91  |
|                                      | 16-byte evaluating messages back to back at line rate,    |
|                                      | every one signaling. Evaluations dropped for a full queue |
|                                      | are allowed, and the scoreboard matches the records as a  |
|                                      | subsequence of the expected ones. EVAL_DROPPED must equal |
|                                      | the number of expected signals not sent. The worst        |
|                                      | latency and EVAL_DROPPED are reported.                    |
+--------------------------------------+-----------------------------------------------------------+
| test_latency_adjacent_markers        | Group 1 (limit 56 cycles): six full frames of 32-byte     |
|                                      | evaluating messages at line rate in which each quote,     |
|                                      | whose handover point is its last byte, is followed by a   |
|                                      | message whose symbol field is also its marker, so the two |
|                                      | handover bytes are 8 bytes apart and the second           |
|                                      | evaluation arrives one beat after the first. Then twelve  |
|                                      | isolated pairs. The worst latency is reported.            |
+--------------------------------------+-----------------------------------------------------------+
| test_scrub_line_rate                 | Reduced configuration, SCRUB_INTERVAL at 64, 32-byte      |
|                                      | evaluating messages in full frames at line rate, not      |
|                                      | modelled (no signal, counters only reported). The         |
|                                      | testbench polls SCRUB_PASSES and SCRUB_PASSES_ARRAY of    |
|                                      | every scrubbed array and times each pass as the cycles    |
|                                      | between the first two increments of its counter. A pass   |
|                                      | of STATE, THRESHOLD or MAP is multiplied by 1,024 over    |
|                                      | INSTRUMENTS to scale it to the full configuration, and    |
|                                      | every other array has the same words at both sizes. The   |
|                                      | longest scaled pass must not exceed 3,200,000 cycles (10  |
|                                      | ms at 320 MHz), and every array must complete its passes  |
|                                      | within the time of the 7,000 frames sent (2.73 million    |
|                                      | cycles). PKT_COMMITTED, EVALUATIONS and EVAL_DROPPED are  |
|                                      | reported. SCRUB_BUBBLES must be above 0 and within the    |
|                                      | bound of section 1.5, because the node and leaf passes of |
|                                      | the overloaded tree array need bubbles.                   |
+--------------------------------------+-----------------------------------------------------------+
| test_scrub_issue_load                | The same with 11 evaluating 32-byte messages and 69       |
|                                      | 16-byte updates in each full frame, which keeps the       |
|                                      | reduced tree array busy for about 90% of its issue cycles |
|                                      | (92% at full size with 32-byte messages at line rate).    |
+--------------------------------------+-----------------------------------------------------------+
| test_scrub_full_rate                 | The same in the full_lanes configuration with the traffic |
|                                      | of test_scrub_line_rate, 32-byte evaluating messages at   |
|                                      | line rate, which is the full evaluation load of the tree  |
|                                      | array. Its longest scaled pass is the scrub figure.       |
+--------------------------------------+-----------------------------------------------------------+
| test_cross_swap_stall_retract        | Reduced configuration, sink stalled. 28 records leave     |
|                                      | four entries free, and ACTIVATE is written in the middle  |
|                                      | of a failing packet that then queues three signals and    |
|                                      | its retract with DROPPED. The next packet takes the new   |
|                                      | slot and loses every signal, and the first record after   |
|                                      | the drain carries DROPPED. Then REVERT in the middle of a |
|                                      | failing packet that finds one entry free and queues       |
|                                      | nothing. OUT_STATUS is read stalled and drained, and      |
|                                      | every OUTPUT_FULL entry is compared.                      |
+--------------------------------------+-----------------------------------------------------------+
| test_cross_swap_next_frame_at_once   | Reduced configuration. ACTIVATE, REVERT and ACTIVATE in a |
|                                      | failing packet, each written in the middle of a packet    |
|                                      | whose last message evaluates in its last beat, and the    |
|                                      | next frame follows with no idle time, so the swap meets   |
|                                      | evaluations of the packet still in flight.                |
+--------------------------------------+-----------------------------------------------------------+
| test_cross_swap_after_frame_start    | Reduced configuration. ACTIVATE or REVERT performed after |
|                                      | beat 1 to 8 of a frame, while its packet header arrives,  |
|                                      | then a model write into the slot of a pending activation  |
|                                      | (VERIFY refused, activation cancelled, no swap at the     |
|                                      | next frame).                                              |
+--------------------------------------+-----------------------------------------------------------+
| test_cross_fifo_reservation_bounds   | Reduced configuration, sink stalled, back-to-back         |
|                                      | packets. One free entry refuses a first signal, a held    |
|                                      | reservation leaves no room for the later signals of its   |
|                                      | packet (retract with DROPPED and count 2), OUT_STATUS     |
|                                      | shows the reservation of a packet that is still arriving, |
|                                      | and a retract takes the last free entry.                  |
+--------------------------------------+-----------------------------------------------------------+
| test_cross_gap_fail_snapshot_clear   | A gap on partition 0 committed while a packet of          |
|                                      | partition 1 fails, a snapshot in a failing frame (the     |
|                                      | instrument stays stale), a failing RESET packet followed  |
|                                      | by a duplicate of the old sequence, a failing gapped      |
|                                      | packet with a snapshot and a partition mismatch, host     |
|                                      | clears after gaps on both partitions, and sequence        |
|                                      | distances of -2^63 (a duplicate, with a snapshot inside)  |
|                                      | and 2^63 - 1 (a gap). Every fault entry is compared.      |
+--------------------------------------+-----------------------------------------------------------+
| test_cross_state_error_abort         | Scrub stopped. An uncorrectable STATE row found by the    |
|                                      | first message of a failing packet, which then refreshes   |
|                                      | the instrument by a snapshot, with a good packet at once  |
|                                      | after it. The row stays poisoned. The same in a failing   |
|                                      | gapped packet, where the host read must give the          |
|                                      | complement of EPOCH.                                      |
+--------------------------------------+-----------------------------------------------------------+
| test_cross_threshold_staging         | THR_UPPER and THR_LOWER written and a THR_INSTR selection |
|                                      | made while an instrument signals, then the staged pair    |
|                                      | written to two other instruments during the same traffic. |
+--------------------------------------+-----------------------------------------------------------+
| test_cross_host_ops_failing_packet   | HOST_READ and HOST_CLEAR of an instrument in the middle   |
|                                      | of a failing packet that updates it, and a HOST_READ      |
|                                      | during a failing packet that follows a good one by 1,200  |
|                                      | cycles. The instrument never signals, so the records do   |
|                                      | not depend on the side that the operation falls on.       |
+--------------------------------------+-----------------------------------------------------------+
| test_cross_flow_fault_entries        | Reduced configuration. The oldest fault entry after an    |
|                                      | ingress buffer overrun (OVERRUN) and after 16-byte        |
|                                      | evaluating messages at line rate (EVAL_QUEUE_FULL) must   |
|                                      | have ARRAY 0.                                             |
+--------------------------------------+-----------------------------------------------------------+
| test_cross_format_fault_fields       | Reduced configuration. FORMAT entries of a packet with    |
|                                      | PARTITION 0x23, of frames that end inside the packet      |
|                                      | header and at its first byte, of one that ends inside a   |
|                                      | message and of a short message count, around the GAP      |
|                                      | entry of another partition.                               |
+--------------------------------------+-----------------------------------------------------------+
| test_cross_host_ops_during_drain     | Reduced configuration. A packet updates 48 instruments,   |
|                                      | and HOST_READ or HOST_CLEAR of the first or last of them  |
|                                      | follows its last beat by 60 to 200 cycles, while its      |
|                                      | versions may still be written to the state memory. The    |
|                                      | read must return the packet's update and the clear must   |
|                                      | stand, also for the next packet.                          |
+--------------------------------------+-----------------------------------------------------------+
| test_cross_drop_flag_reset           | Reduced configuration. A stalled sink fills the FIFO and  |
|                                      | a signal is dropped, then a reset. OUT_STATUS and         |
|                                      | FAULT_COUNT read 0 after it, and the first record after   |
|                                      | the new bring-up has DROPPED = 0.                         |
+--------------------------------------+-----------------------------------------------------------+
| test_cross_gap_clear_in_flight       | Reduced configuration. Seven rounds of a gapped packet    |
|                                      | that snapshots 29 instruments, the instrument a last, and |
|                                      | a failing packet of 3 to 20 updates of a at once behind   |
|                                      | it. HOST_CLEAR of a is written after beat 9 to 40 of the  |
|                                      | failing packet, while a's committed version may still be  |
|                                      | draining and its speculative copy is active. a must read  |
|                                      | cleared with the new EPOCH, and the next packet must      |
|                                      | score it as current with every word invalid.              |
+--------------------------------------+-----------------------------------------------------------+
| test_edge_tree_compare_values        | Reduced and full configurations. Fourteen raw FP32 fields |
|                                      | are copied into features, and sixteen rank trees spread   |
|                                      | over the lanes and issue slots compare them at all six    |
|                                      | levels with 63 thresholds in total order: signed zeros,   |
|                                      | subnormals, the smallest normals, the largest numbers,    |
|                                      | infinities and NaNs of both signs with several payloads.  |
|                                      | Each leaf holds its index plus one, so the integer score  |
|                                      | gives the position of every feature among the thresholds. |
|                                      | The feature values are the thresholds and their           |
|                                      | neighbours in total order, in messages that start in      |
|                                      | every byte lane. NaN and missing features take the        |
|                                      | default directions, drawn per node.                       |
+--------------------------------------+-----------------------------------------------------------+
| test_edge_update_values              | Reduced configuration. Special FP32 values in six raw     |
|                                      | fields pass through store, min and max and through EWMA   |
|                                      | with BF16 coefficients that are NaN (quiet and            |
|                                      | signalling), infinite, -0, subnormal or 2^127, in         |
|                                      | ordinary messages, snapshots and failing packets with two |
|                                      | messages of one instrument. Then exact cancellation,      |
|                                      | overflow and underflow of the EWMA words. HOST_READ       |
|                                      | compares the committed words bit for bit after every      |
|                                      | packet, and the rank trees read delta, min, max and       |
|                                      | imbalance features built on them, and two features that   |
|                                      | are missing by rule.                                      |
+--------------------------------------+-----------------------------------------------------------+
| test_edge_fixed_point_fields         | Reduced configuration. 32- and 64-bit fixed-point fields  |
|                                      | of both kinds and byte orders with FRAC 0, 1, 8, 16, 24,  |
|                                      | 31, 32, 40 and 63, rounding ties, the ends of every       |
|                                      | range, a symbol field with FRAC 3 read as field 15, a     |
|                                      | symbol-kind field that is not the symbol, a big-endian    |
|                                      | raw FP32 field with FRAC 17, fields that are not usable   |
|                                      | (8-byte raw FP32 and symbol kinds, OFFSET 2, VALID 0) and |
|                                      | a handover point that leaves the later fields absent, in  |
|                                      | messages that start in every byte lane. Every field is    |
|                                      | stored into a state word and read bit for bit.            |
+--------------------------------------+-----------------------------------------------------------+
| test_edge_symbol_remap_traffic       | Reduced configuration. Two symbols share one slot in one  |
|                                      | packet, a symbol is moved to the last slot while failing  |
|                                      | packets that name it are in flight (their outcome does    |
|                                      | not depend on the entry each lookup sees), and the        |
|                                      | packets after the write response must use the new slot.   |
|                                      | An alias is invalidated with slot bits left in the entry, |
|                                      | which SYMBOL_ENTRY must return as stored, and the symbol  |
|                                      | moves to a partition whose gap makes its slot stale until |
|                                      | a host clear. Symbol 16383 and symbol 32767 (unknown) end |
|                                      | the test.                                                 |
+--------------------------------------+-----------------------------------------------------------+
| test_edge_gaps_all_partitions        | Reduced configuration. One instrument in each of the 16   |
|                                      | partitions and a sink that takes records at random. Four  |
|                                      | rounds of interleaved packets give every partition in     |
|                                      | turn an in-order packet, a gap of 1 to 2^40, a restart, a |
|                                      | whole or partial duplicate, a failing gapped packet, a    |
|                                      | gapped heartbeat or a partition mismatch. Partition 15    |
|                                      | wraps past 2^64. The sequence state of all partitions,    |
|                                      | IRQ_STATUS and every fault entry are compared after each  |
|                                      | round.                                                    |
+--------------------------------------+-----------------------------------------------------------+
| test_edge_host_ops_line_rate         | Reduced configuration. Host accesses back to back         |
|                                      | (register, table, filter and sequence reads, staged       |
|                                      | thresholds, symbol entries of idle symbols, MODEL_CMD     |
|                                      | READ of nodes and leaves of the active slot, refused      |
|                                      | writes and DECERR, a HOST_READ and a HOST_CLEAR) while    |
|                                      | full frames arrive at line rate and records leave. Each   |
|                                      | access touches only what the traffic does not, so every   |
|                                      | value is fixed.                                           |
+--------------------------------------+-----------------------------------------------------------+
| test_edge_errors_one_packet          | Reduced configuration, scrub stopped. One failing packet  |
|                                      | finds a correctable and an uncorrectable THRESHOLD pair,  |
|                                      | SYMBOL entry and STATE row and a correctable ingress      |
|                                      | buffer beat, and a good packet follows. Every ECC counter |
|                                      | and fault entry is compared, and the rewritten threshold  |
|                                      | pair, symbol entry and state row are read back.           |
+--------------------------------------+-----------------------------------------------------------+
| test_edge_reduction_order            | Reduced and full configurations. Each root compares one   |
|                                      | raw field with +0, so every message chooses one of two    |
|                                      | leaves per tree. The leaves span 80 binades, so any other |
|                                      | summation order rounds differently. Further fields bring  |
|                                      | in the largest number twice, each infinity, a quiet NaN   |
|                                      | with a payload and a signalling NaN, for overflow,        |
|                                      | invalid, infinite and NaN scores with their flags.        |
+--------------------------------------+-----------------------------------------------------------+
| test_edge_swap_at_dropped_frame      | Reduced configuration. ACTIVATE and REVERT take effect at |
|                                      | frames dropped while ENABLE is 0, for the filter and as   |
|                                      | runts, around a failing packet with signals while the     |
|                                      | sink is stalled, and an ACTIVATE of a slot that a model   |
|                                      | write has unverified is refused. MODEL_SLOT of every      |
|                                      | signal is compared.                                       |
+--------------------------------------+-----------------------------------------------------------+
| test_edge_full_limits                | Full configuration. Slots 0, 511 and 1,023, symbols 0,    |
|                                      | 8191 and 16383 and partition 15 with a sequence wrap, the |
|                                      | rank trees in lanes 0 to 15 and issue slots 0 to 7, and a |
|                                      | packet that names 91 instruments spread over all slots.   |
|                                      | Thresholds of the edge slots are read back and their      |
|                                      | state is compared.                                        |
+--------------------------------------+-----------------------------------------------------------+
| test_edge_register_fields            | Reduced configuration. Every RW register but FAULT_FLAGS  |
|                                      | and IRQ_STATUS, and words of the filter, type, field,     |
|                                      | update and feature tables, are written with their         |
|                                      | reserved bits set and must read back their defined bits   |
|                                      | only. MODEL_CMD and COMMAND codes with reserved bits set  |
|                                      | (VERIFY, ACTIVATE, READ, HOST_READ, HOST_CLEAR and        |
|                                      | STATS_SNAPSHOT) must act on bits 7:0, and traffic then    |
|                                      | runs on the configuration written over the same words.    |
+--------------------------------------+-----------------------------------------------------------+
| test_edge_frame_bounds               | Reduced configuration, partition 2. Messages skipped for  |
|                                      | the layout of their symbol or marker field (MSG_FORMAT),  |
|                                      | frames of 41 and 42 bytes untagged and 45 and 46 bytes    |
|                                      | tagged (runt, then a length error whose FORMAT entry has  |
|                                      | INDEX 0), IPv4 total lengths 43 and 44, messages of 16    |
|                                      | and 64 bytes and a LENGTH of 65, a heartbeat with bytes   |
|                                      | after its header, whole duplicates with a bad LENGTH or   |
|                                      | bytes left over (not checked) and partial duplicates with |
|                                      | the same faults (FORMAT). Every fault entry is compared.  |
+--------------------------------------+-----------------------------------------------------------+
| test_edge_idle_and_commands          | Reduced configuration. STATUS.IDLE must rise while        |
|                                      | records wait in the FIFO of a stalled sink, and a type    |
|                                      | table write is then taken. HOST_READ and HOST_CLEAR must  |
|                                      | use the COMMAND_ARG of their write when it is changed at  |
|                                      | once. Counters must read the shadow of the last           |
|                                      | STATS_SNAPSHOT while traffic goes on. VERIFY gets SLVERR  |
|                                      | while an activation is pending, a second ACTIVATE and a   |
|                                      | REVERT change nothing, a REVERT after a model write to    |
|                                      | the inactive slot is refused, and ACTIVATE_REFUSED clears |
|                                      | at the next accepted ACTIVATE.                            |
+--------------------------------------+-----------------------------------------------------------+
| test_edge_state_access_counts        | Reduced configuration. STATE_READS and STATE_WRITES 2,000 |
|                                      | cycles after every packet: update entries of OP 5 to 7    |
|                                      | only, sources that are absent, a store of the value a     |
|                                      | word already holds, a snapshot that stores nothing,       |
|                                      | messages skipped for type and symbol, a failing packet,   |
|                                      | and stores to instruments made stale by a gap.            |
+--------------------------------------+-----------------------------------------------------------+
| test_edge_interrupt_sources          | Reduced configuration. Each interrupt source alone drives |
|                                      | irq_o through its own IRQ_ENABLE bit. INIT_DONE and       |
|                                      | VERIFY_DONE clear by writing 1 and not by writes to the   |
|                                      | other bits, FAULT follows the fault queue and ignores a   |
|                                      | write of 1, GAP is set by a gapped commit, and            |
|                                      | IRQ_STATUS.OVERFLOW and FAULT_FLAGS.OVERFLOW are cleared  |
|                                      | one at a time, each leaving the other set.                |
+--------------------------------------+-----------------------------------------------------------+
| test_edge_unused_addresses           | Reduced configuration. Reads of COMMAND, MODEL_CMD and of |
|                                      | unused addresses inside the global, context, model,       |
|                                      | decision and error windows must return OKAY and 0, and    |
|                                      | writes to them and to read-only registers of every window |
|                                      | (status, results, counters, sequence state, fault queue,  |
|                                      | ECC and scrub counters) must get SLVERR and change        |
|                                      | nothing, after initialization and again after traffic.    |
+--------------------------------------+-----------------------------------------------------------+
| test_edge_scrub_every_cycle          | Reduced configuration. SCRUB_INTERVAL is 1 from before    |
|                                      | the configuration, so the scrub reads every scrubbed      |
|                                      | array in every free port cycle while the tables,          |
|                                      | thresholds and two model images are written and verified, |
|                                      | and while traffic with failing packets, a gap, snapshots, |
|                                      | a host clear and a host read runs. Every record and the   |
|                                      | committed state must match the model, and no ECC event    |
|                                      | may be counted.                                           |
+--------------------------------------+-----------------------------------------------------------+
| test_format_fault_index              | Reduced configuration. Every cause of a FORMAT fault,     |
|                                      | each packet after a good packet of another partition:     |
|                                      | frames that end before, at and after the PARTITION byte,  |
|                                      | inside the first payload beat and later, with and without |
|                                      | a VLAN tag (one byte shorter is a runt), PARTITION bytes  |
|                                      | of 16 or more, message LENGTH 15, 65, 0 and 0x0120 split  |
|                                      | over two beats in the first header, a later one and one   |
|                                      | that a partial duplicate skips, messages and message      |
|                                      | headers that run past the payload, bytes left after the   |
|                                      | last message or a heartbeat header, and payloads that end |
|                                      | before COUNT messages. Each entry must have CODE FORMAT,  |
|                                      | ARRAY 0, INDEX the PARTITION byte (0 when the payload     |
|                                      | ends before it) and the packet's PACKET_ID, and           |
|                                      | IRQ_STATUS.FAULT and irq_o must be set before the queue   |
|                                      | is read and clear after it. The counters are compared     |
|                                      | after each group of causes.                               |
+--------------------------------------+-----------------------------------------------------------+
| test_last_context_packet_end         | Reduced configuration. A packet whose last context is     |
|                                      | instrument a (a alone, after b, before and after b, twice |
|                                      | in a row, followed by a skipped message or by a format    |
|                                      | error, a snapshot of a) commits or aborts, and the next   |
|                                      | packet follows at once, at line rate and at one beat per  |
|                                      | cycle. Rank trees on state word 10 before the message and |
|                                      | word 12 after it make the score of a's next evaluation    |
|                                      | show the state that the packet left, and HOST_READ        |
|                                      | compares the committed state after each pair. Then SCB    |
|                                      | flips are armed while the block is idle. The version of   |
|                                      | a's last message, written at the packet end, takes the    |
|                                      | flip, so a double flip poisons a when the packet commits  |
|                                      | and leaves no trace when it aborts, and a single flip is  |
|                                      | corrected by the drain. When a has two messages in a row, |
|                                      | the second version replaces the flipped first one. A flip |
|                                      | in a's first version is found by a's next lookup when     |
|                                      | eight 64-byte messages of b lie between them, and a flip  |
|                                      | that b takes leaves a's entry intact. A flip stays armed  |
|                                      | through a heartbeat and a packet without a lookup.        |
|                                      | ECC_INJECT.ARM, the ECC counters, the fault entries,      |
|                                      | IRQ_STATUS and the next evaluation of a are checked.      |
+--------------------------------------+-----------------------------------------------------------+
| test_format_with_length_error        | Reduced configuration. Packets with a format error of the |
|                                      | payload (message LENGTH 15 and 65, PARTITION 0x2d, a      |
|                                      | message that runs past the payload) whose frame then ends |
|                                      | before the IPv4 total length, with and without a VLAN     |
|                                      | tag, and a LENGTH 0 header that only the frame's last     |
|                                      | beat holds. Each packet must queue exactly one FORMAT     |
|                                      | entry and count once in PKT_FORMAT_ERROR and PKT_ABORTED. |
|                                      | No message that has begun is cut by these frame ends, so  |
|                                      | the format error alone stops the messages.                |
+--------------------------------------+-----------------------------------------------------------+
| test_version_in_flight               | Reduced configuration. An SCB flip armed while the block  |
|                                      | is idle lands in the first version of instrument a, and   |
|                                      | a's next message follows in 16-byte messages at one beat  |
|                                      | per cycle and at line rate. With two lookups between and  |
|                                      | another instrument among them (b and c, b and an unknown  |
|                                      | symbol, a partition mismatch and b) the lookup reads the  |
|                                      | entry, so a double flip suppresses a's evaluation and     |
|                                      | poisons a, also in a packet that aborts, and a single     |
|                                      | flip is corrected. With only skipped lookups between, the |
|                                      | active context serves a and no ECC event is counted. The  |
|                                      | case of exactly one lookup between is order free and not  |
|                                      | tested, and the model refuses a test that depends on it.  |
+--------------------------------------+-----------------------------------------------------------+
| test_message_cut_by_frame_end        | Reduced configuration. Frames that end before the IPv4    |
|                                      | total length just after message 0, with message 1's whole |
|                                      | header in the last beat or only its LENGTH before it,     |
|                                      | inside message 1 before its symbol field, after it (also  |
|                                      | in the last beat, with a VLAN tag) and where its byte     |
|                                      | H - 1 would be in the closing beat, and inside message 0  |
|                                      | with the packet header in the last beat. Message 1 names  |
|                                      | b, an unknown symbol or a again. A good packet of a and b |
|                                      | follows each, and its scores would show a lookup response |
|                                      | left over from the cut message. The counters, the state   |
|                                      | of a and the records are compared with the model.         |
+--------------------------------------+-----------------------------------------------------------+
| test_register_fields                 | Full and reduced configurations. Every register is read   |
|                                      | at reset, those outside the arrays while initialization   |
|                                      | runs (STATUS 0x2, IRQ_STATUS 0 and the scrub pass         |
|                                      | counters before a pass can end) and the array registers   |
|                                      | after it, SYMBOL_ENTRY of five symbols included (0x0).    |
|                                      | Every RW register and every word of the filter, type,     |
|                                      | field, update and feature tables is written with all ones |
|                                      | and all zeros and must read back its defined bits only,   |
|                                      | ECC_INJECT with ARM = 0. ECC_INJECT armed for ARRAY 16,   |
|                                      | 17, 30 and 31, and written with all ones, must get SLVERR |
|                                      | and leave the register as it was, whether it held 0,      |
|                                      | every field but ARM, or an arming for OUT_FIFO. CTRL must |
|                                      | set STATUS.RUNNING, IRQ_ENABLE must drive irq_o,          |
|                                      | IRQ_STATUS and FAULT_FLAGS must clear by writing 1,       |
|                                      | COMMAND and MODEL_CMD codes 0 and 0xFF must get SLVERR,   |
|                                      | SYMBOL_ENTRY and THR_INSTR of all ones must be taken in   |
|                                      | the full configuration and refused in the reduced one,    |
|                                      | THR_INSTR must write and load the threshold pair, and     |
|                                      | MODEL_CMD READ must load the empty slots. Writes of ones  |
|                                      | to every read-only register and every unused address      |
|                                      | inside the windows must get SLVERR, the unused addresses  |
|                                      | must read 0, and addresses between the windows must get   |
|                                      | DECERR. Traffic then runs on the usual configuration.     |
+--------------------------------------+-----------------------------------------------------------+
| test_state_word_invalid              | Reduced configuration. Each HOST_READ follows one of an   |
|                                      | instrument with 16 valid non-zero words. The reads cover  |
|                                      | an instrument never written, an unmapped symbol and a     |
|                                      | symbol of 16,384 or more, a STATE row with a double-bit   |
|                                      | error from its commit (RESULT_VALID = 0 and every result  |
|                                      | register 0), the poisoned row that this read leaves       |
|                                      | (before and after a gap), a host-cleared instrument,      |
|                                      | whose clear must not change the result registers, the     |
|                                      | same instrument after a quote, a snapshot over a fully    |
|                                      | written instrument, and these instruments after a packet  |
|                                      | that fails for tuser and one with bytes after its last    |
|                                      | message. Every invalid word must read 0.                  |
+--------------------------------------+-----------------------------------------------------------+
| test_edge_adjacent_handovers         | Reduced configuration. A message whose last field, 4 or 8 |
|                                      | bytes long, ends in its last byte is followed by one      |
|                                      | whose symbol field is also its marker, so the two         |
|                                      | handover bytes fall in consecutive beats. A leading       |
|                                      | message of 16 to 23 bytes moves the pair through every    |
|                                      | byte lane, at line rate and in bursts, and the fields of  |
|                                      | both are stored into state words and read bit for bit.    |
+--------------------------------------+-----------------------------------------------------------+
| test_edge_write_back_races           | Reduced configuration, scrub stopped. A SYMBOL entry, a   |
|                                      | THRESHOLD pair and a FILTER word are written with one     |
|                                      | flipped bit, and in each trial the host writes a new      |
|                                      | value one cycle later after a fixed beat of the frame     |
|                                      | whose lookup, prefetch or frame check corrects the word.  |
|                                      | The new value must read back, and each ECC_CORRECTED      |
|                                      | count must lie strictly between 0 and the number of       |
|                                      | trials, so the trials fall on both sides of the read. The |
|                                      | same rewrites of TYPE, FIELD, UPDATE and FEATURE words    |
|                                      | while the scrub runs at SCRUB_INTERVAL 1 and so reads in  |
|                                      | every free cycle, with their ECC counts only reported.    |
+--------------------------------------+-----------------------------------------------------------+
| test_edge_host_read_invalid_result   | Reduced configuration. Each HOST_READ that gives          |
|                                      | RESULT_VALID = 0 (an unmapped symbol, a symbol of 16,384  |
|                                      | or more, an entry written invalid with its slot bits set, |
|                                      | an uncorrectable state row) follows one with valid words  |
|                                      | and a nonzero epoch, and every result register must then  |
|                                      | read as zero. Host clears must leave the result of the    |
|                                      | last HOST_READ in place.                                  |
+--------------------------------------+-----------------------------------------------------------+
| test_edge_table_write_busy           | Reduced configuration. ENABLE is cleared in the middle of |
|                                      | a frame and just after the last beat of a frame whose     |
|                                      | four evaluations are queued. Writes to the type, field,   |
|                                      | update and feature windows must then get SLVERR and       |
|                                      | STATUS.IDLE must read 0. Once IDLE is 1 the writes are    |
|                                      | taken.                                                    |
+--------------------------------------+-----------------------------------------------------------+
| test_lookup_meets_drain              | Reduced configuration. Packet N commits a version of      |
|                                      | instrument a that takes an armed SCB flip, single or      |
|                                      | double, and packet N+1 follows at once with a as its      |
|                                      | first message, at line rate and at one beat per cycle. a  |
|                                      | is drained first (alone or ahead of eight other           |
|                                      | instruments of N) or behind the 24, 56 or 91 entries of a |
|                                      | packet that committed just before N. In the latter cases  |
|                                      | the flip is armed among unknown-symbol messages that open |
|                                      | N. The lookup of N+1 can read a's entry before the commit |
|                                      | drain has written it, and the Interface Specification     |
|                                      | leaves the order free (section 16), so the test accepts   |
|                                      | either. The SCB counter must rise by one or two, and the  |
|                                      | drain's fault entry (PACKET_ID N), the lookup's           |
|                                      | (PACKET_ID N+1) or both must be queued. After a double    |
|                                      | flip a's first message in N+1 is a status message and an  |
|                                      | evaluating message follows, because the evaluation of the |
|                                      | first one depends on the order. Records, other counters   |
|                                      | and the committed state are compared exactly. When N      |
|                                      | aborts, no ECC event is counted and N+1 reads a's         |
|                                      | committed state. With the current RTL the drain came      |
|                                      | first for a alone and ahead of eight others at line rate, |
|                                      | and the lookup in every other committing case.            |
+--------------------------------------+-----------------------------------------------------------+
| test_token_burst_flood               | Reduced configuration. Four packets of one evaluating     |
|                                      | quote and then 40 heartbeats, every frame at one beat per |
|                                      | cycle, and the same traffic at line rate. The heartbeats' |
|                                      | tokens leave the evaluation queue back to back while the  |
|                                      | last score is still in the reduction, so up to 15 tokens  |
|                                      | are out between the tree array and the leaf unit's        |
|                                      | release. Every signal, confirm and counter must match the |
|                                      | model, and the assertion token_room must hold.            |
+--------------------------------------+-----------------------------------------------------------+
| test_token_burst_backlog             | Reduced configuration. 40 packets of one 16-byte          |
|                                      | evaluating message at line rate, which the tree array     |
|                                      | issues more slowly than they arrive, so the ingress       |
|                                      | buffer fills, then 40 heartbeats at line rate that leave  |
|                                      | the buffer back to back. Input stays at line rate at the  |
|                                      | port. The records of the loose group, EVAL_DROPPED and    |
|                                      | PKT_OVERRUN are reported, and every other counter and     |
|                                      | record must match the model.                              |
+--------------------------------------+-----------------------------------------------------------+
| test_token_credit_limit              | Reduced configuration, every frame at one beat per cycle. |
|                                      | A packet of 91 status messages holds the state path, four |
|                                      | quote packets hold the tree array, or both, while 40      |
|                                      | short packets collect in the ingress buffer. A short      |
|                                      | packet is a heartbeat cut after six payload bytes, so it  |
|                                      | takes one buffer beat and aborts with a length error.     |
|                                      | Their tokens then leave the evaluation queue one per      |
|                                      | cycle behind the last evaluation, faster than the leaf    |
|                                      | unit releases them. Quote packets, some failing, sit      |
|                                      | ahead of each burst, inside one and behind it, and each   |
|                                      | must get its signal and exactly one confirm or retract in |
|                                      | order. A last round sends committing heartbeats in place  |
|                                      | of the short packets. Records, counters and FORMAT        |
|                                      | entries must match the model. The test reaches the limit  |
|                                      | of 16 tokens: in a coverage build token_waits_for_credit  |
|                                      | of sgb_tree_array was hit 3 times, once in each short     |
|                                      | packet round, and not in the heartbeat round.             |
|                                      | test_token_burst_flood hits it 0 times.                   |
+--------------------------------------+-----------------------------------------------------------+
| test_edge_filter_writes_meet         | Reduced configuration, scrub stopped. A filter word of    |
|                                      | entry 6 is stored with one flipped bit, and the host      |
|                                      | writes another filter word while the corrected word is    |
|                                      | written back: the address or port of entry 3 or 11, or    |
|                                      | the other word of entry 6 with its own value. In four     |
|                                      | sweeps of 32 attempts the reader is the filter lookup of  |
|                                      | a frame and the write follows beat 3 of that frame by 0   |
|                                      | to 31 cycles. In two sweeps of 12 attempts the reader is  |
|                                      | a host read and the write is presented with it or held    |
|                                      | back by up to 11 cycles. After every attempt both words   |
|                                      | must read back as written and the corrected word must be  |
|                                      | clean, and frames to the old and the new destination of   |
|                                      | the written entry must be dropped and accepted. The ECC   |
|                                      | counters and every ECC_CORRECTED entry are compared after |
|                                      | each sweep, and an entry found by a frame must carry the  |
|                                      | PACKET_ID of that frame's packet.                         |
|                                      | Each frame sweep reached write_back_waits of              |
|                                      | sgb_ingress_filter at one of its 32 delays, and the host  |
|                                      | read sweeps never did.                                    |
+--------------------------------------+-----------------------------------------------------------+
| test_edge_filter_fault_packet_id     | Reduced configuration, scrub stopped. A correctable       |
|                                      | address word and a correctable port word of entry 0, each |
|                                      | found by the filter lookup of a frame that is accepted,   |
|                                      | must enter ECC_CORRECTED with ARRAY 0, INDEX 0 and the    |
|                                      | PACKET_ID of that packet, which its signal and confirm    |
|                                      | records carry. The entry that a dropped frame's lookup    |
|                                      | queues must carry the PACKET_ID of the next accepted      |
|                                      | packet.                                                   |
+--------------------------------------+-----------------------------------------------------------+
| test_edge_gaps_back_to_back          | Reduced configuration, scrub stopped, one signaling       |
|                                      | instrument in each of partitions 0 to 3. Short packets at |
|                                      | one beat per cycle, 0 to 64 idle cycles apart, declare    |
|                                      | gaps on two or three partitions in a row: gapped packets  |
|                                      | and heartbeats, a RESET packet behind a gap of the same   |
|                                      | partition, a failing gapped packet between them, and      |
|                                      | gapped heartbeats behind 91 status messages. A host       |
|                                      | operation on a fourth partition follows three gapped      |
|                                      | heartbeats by 0 to 39 cycles. The same sweeps run while   |
|                                      | an unused TYPE word is uncorrectable, so that every       |
|                                      | packet declares a gap. Then an UPDATE word is made        |
|                                      | uncorrectable in each of 32 rounds by a status message    |
|                                      | behind an evaluating quote, and the heartbeats after it   |
|                                      | declare gaps among packets that end in format errors. The |
|                                      | in-order packets after each gap must score their          |
|                                      | instruments as stale until a snapshot or a host clear.    |
|                                      | The counters, EPOCH of every partition, IRQ_STATUS.GAP    |
|                                      | and the GAP entries are compared after every batch, in    |
|                                      | packet order except where a corrupt table's gap can       |
|                                      | follow a later packet's entries (Interface Specification, |
|                                      | section 6.2). The declarations reach declare_waits of     |
|                                      | sgb_msg_tracker but never declare_queued.                 |
+--------------------------------------+-----------------------------------------------------------+
| test_edge_command_arg_rewrite        | Reduced and full configurations. A HOST_CLEAR or          |
|                                      | HOST_READ of instrument a is written 20 beats into the    |
|                                      | first of three long frames of two other instruments at    |
|                                      | line rate, while the framer is inside a packet.           |
|                                      | COMMAND_ARG is then written with instrument b 0 to 128    |
|                                      | cycles after the COMMAND response, with a traffic         |
|                                      | instrument, an unmapped symbol or 0xFFFFFFFF, and with b  |
|                                      | again. The operation must act on a alone. The result      |
|                                      | registers, the committed state of a and b, their signals  |
|                                      | in the next packet and the records of every packet are    |
|                                      | compared with the model, and a and b swap roles from one  |
|                                      | delay to the next. BUSY after the last rewrite is printed |
|                                      | and not checked, because the Interface Specification lets |
|                                      | the operation fall on either side of the packet in flight |
|                                      | (section 8.5).                                            |
+--------------------------------------+-----------------------------------------------------------+
| test_slot_release_packet_ends        | Reduced configuration, scrub stopped. Slot 1 is active    |
|                                      | and slot 0 is verified with another image. For each way a |
|                                      | packet can end, a packet of that kind on the active slot  |
|                                      | is followed by an ACTIVATE and one packet that swaps to   |
|                                      | the other slot: a good packet, a tuser error on the last  |
|                                      | beat, a frame shorter than its IPv4 total length, a       |
|                                      | message LENGTH of 15, a whole duplicate, a partial        |
|                                      | duplicate, a duplicate with a tuser error, a heartbeat, a |
|                                      | frame dropped by the filter, a double-bit error in the    |
|                                      | first ingress buffer beat, a corrupt feature program      |
|                                      | word, and an ingress buffer overrun by frames at one beat |
|                                      | per cycle. Once STATUS.IDLE is 1, the slot swapped out    |
|                                      | must take a MODEL_CMD WRITE at the first attempt and a    |
|                                      | VERIFY that passes, so no packet end may leave the slot   |
|                                      | counted in flight. The overrun traffic is not modelled,   |
|                                      | so none of its messages signals and only PKT_OVERRUN      |
|                                      | above 0 is checked of it. A reset then falls on           |
|                                      | evaluations of slot 1, and after INIT_DONE a WRITE of     |
|                                      | slot 1 must get OKAY and one of slot 0 SLVERR.            |
+--------------------------------------+-----------------------------------------------------------+
| test_end_stalled_causes              | Reduced configuration, sink stalled. Failing packets of   |
|                                      | every cause found at the last beat (tuser error, length   |
|                                      | error, trailing bytes, short count, an uncorrectable      |
|                                      | ingress buffer beat, and a gapped packet with a tuser     |
|                                      | error, which declares no gap) fill the output FIFO. A     |
|                                      | length error packet then takes the last two entries, its  |
|                                      | signal and its retract with DROPPED and a count of 1, and |
|                                      | later packets lose every signal. The first record after   |
|                                      | the release carries DROPPED. A tuser error on a last beat |
|                                      | of padding alone (1 to 600 padding bytes, with and        |
|                                      | without VLAN) and on a heartbeat of the minimum frame     |
|                                      | size must abort its packet. Every cause is repeated under |
|                                      | random back-pressure at 12 % ready. OUT_STATUS,           |
|                                      | IRQ_STATUS, irq_o, the counters and every fault entry are |
|                                      | compared.                                                 |
+--------------------------------------+-----------------------------------------------------------+
| test_end_release_in_packet           | Reduced configuration. The sink is released in the middle |
|                                      | of a long packet whose first signal was dropped and so    |
|                                      | took no reservation, and the first signal queued after    |
|                                      | the release must take it. OUT_STATUS is checked before    |
|                                      | the release, and DROPPED and the count of the closing     |
|                                      | record for a commit, a tuser error, a length error and    |
|                                      | trailing bytes.                                           |
+--------------------------------------+-----------------------------------------------------------+
| test_end_drops_fill_faults           | Reduced configuration. 72 dropped signals fill the fault  |
|                                      | queue with OUTPUT_FULL entries. Aborts of every cause and |
|                                      | a gapped commit then find it full. FAULT_COUNT must stay  |
|                                      | 64, OVERFLOW must be set in FAULT_FLAGS and IRQ_STATUS,   |
|                                      | GAPS and IRQ_STATUS.GAP must still rise and the ECC       |
|                                      | counters still count, and clearing OVERFLOW in IRQ_STATUS |
|                                      | must leave FAULT_FLAGS set. The aborts are repeated with  |
|                                      | the sink ready after the queue is drained.                |
+--------------------------------------+-----------------------------------------------------------+
| test_end_overrun_stalled             | Full configuration, sink stalled. Four frames with a      |
|                                      | tuser error at one beat per cycle, with quotes in their   |
|                                      | first beats, are followed by frames that overrun the      |
|                                      | ingress buffer and are not modelled. The records of the   |
|                                      | leading frames, OUT_STATUS.RESERVED of 0, PKT_OVERRUN     |
|                                      | above 0, an OVERRUN fault as the oldest entry and         |
|                                      | IRQ_STATUS.FAULT are checked. A reset then falls while    |
|                                      | records wait and a packet holds its reservation, and the  |
|                                      | FIFO must then take exactly 32 records with no drop.      |
+--------------------------------------+-----------------------------------------------------------+
| test_end_cause_combinations          | Reduced configuration. Packets with two or three failure  |
|                                      | causes at once (a tuser error with a length error,        |
|                                      | trailing bytes, a short count, an uncorrectable ingress   |
|                                      | buffer beat or PARTITION 0x13, and a length error with an |
|                                      | uncorrectable beat), a gapped packet, a partial duplicate |
|                                      | and two whole duplicates with the same causes. A tuser    |
|                                      | error on a beat other than the last must be ignored.      |
|                                      | OUT_FIFO is armed and disarmed inside packets, and the    |
|                                      | change must show in the confirm or retract record.        |
+--------------------------------------+-----------------------------------------------------------+
| test_end_dense_ends                  | Full configuration. For each FIFO fill level from 22 to   |
|                                      | 31 records, bursts of short packets alternate every kind  |
|                                      | of end and reach the reservation bound. Frames then       |
|                                      | follow with no idle cycle between them, with every tkeep  |
|                                      | width on the last beat, commits and aborts mixed, and     |
|                                      | runts with a tuser error. The test runs with the sink     |
|                                      | stalled and then with random back-pressure.               |
+--------------------------------------+-----------------------------------------------------------+
| test_fixed_point_ties                | Reduced configuration. Unsigned and signed 32- and 64-bit |
|                                      | fields with ties at every rounding position from bit 24   |
|                                      | up, in both directions, with a sticky bit beside the tie, |
|                                      | just below it and with a carry of all ones into the next  |
|                                      | exponent, negative values included. The same bytes are    |
|                                      | read as overlapping fields of the other kind, byte order  |
|                                      | and half width, and unaligned. Raw FP32 fields of both    |
|                                      | byte orders carry NaN payloads, infinities, zeros and     |
|                                      | subnormals. Every result is stored and read back by       |
|                                      | HOST_READ bit for bit.                                    |
+--------------------------------------+-----------------------------------------------------------+
| test_ewma_rounding                   | Reduced configuration. EWMA words with BF16 coefficients  |
|                                      | of full mantissas are chained within and across packets,  |
|                                      | with inputs whose two products nearly cancel. The         |
|                                      | generator requires at least 20 updates whose result would |
|                                      | differ if alpha times x were not rounded and 20 whose     |
|                                      | result would differ if beta times s were rounded apart    |
|                                      | from the sum.                                             |
+--------------------------------------+-----------------------------------------------------------+
| test_feature_exact                   | Reduced and full_lanes configurations. Delta, minimum,    |
|                                      | maximum, imbalance and copy features of fields and of     |
|                                      | state words before and after the message, with imbalance  |
|                                      | sums at exponents 1, 2, 253 and 254, differences that     |
|                                      | overflow or are subnormal, signed zeros, infinities and   |
|                                      | NaNs. Each expected value and the next value above it in  |
|                                      | total order are tree thresholds, so a result one bit off  |
|                                      | reaches another leaf and changes the score. The trees     |
|                                      | read feature indices from 0 to 63.                        |
+--------------------------------------+-----------------------------------------------------------+
| test_stale_features                  | Reduced configuration. The score encodes which features   |
|                                      | are missing. Current, never written, stale,               |
|                                      | snapshot-refreshed and host-cleared instruments are       |
|                                      | evaluated, with evaluating snapshots, a failing gapped    |
|                                      | packet, a restart and one instrument reached by symbols   |
|                                      | of two partitions of different epochs.                    |
+--------------------------------------+-----------------------------------------------------------+
| test_marker_handover                 | Reduced configuration. A symbol field that ends after the |
|                                      | marker, an 8-byte marker in the last bytes of the message |
|                                      | and a symbol field that is its own marker set the         |
|                                      | handover point. Fields that end at it must be present and |
|                                      | fields that end after it absent, and fields that end past |
|                                      | byte 64 must be absent or counted as MSG_FORMAT. Frames   |
|                                      | are cut before their IPv4 total length in every byte      |
|                                      | lane, just after the handover point (the message          |
|                                      | evaluates and is retracted) and one byte before it (no    |
|                                      | evaluation).                                              |
+--------------------------------------+-----------------------------------------------------------+
| test_feature_back_to_back            | Reduced and full_lanes configurations. 16-byte messages   |
|                                      | at line rate update EWMA, maximum and store words of one  |
|                                      | instrument back to back and of two or three in turn, with |
|                                      | two message types whose scales differ in one field. Every |
|                                      | 8th message evaluates (every 2nd with 16 lanes), and its  |
|                                      | features are checked exactly as in test_feature_exact.    |
+--------------------------------------+-----------------------------------------------------------+
| test_host_strobes                    | Reduced configuration. Writes with partial or empty       |
|                                      | strobes and at unaligned addresses to the array registers |
|                                      | are refused within 4 cycles while initialization runs,    |
|                                      | each after its own reset. After INIT_DONE a refused write |
|                                      | must change no register with side effects                 |
|                                      | (STATS_SNAPSHOT, HOST_CLEAR, CTRL, the IRQ registers,     |
|                                      | every MODEL_CMD, THR_INSTR, SYMBOL_ENTRY, FILTER,         |
|                                      | ECC_INJECT and the tables). Every one of the 16,384 word  |
|                                      | addresses is then read and every address outside the      |
|                                      | windows written, and each must decode as section 15       |
|                                      | gives.                                                    |
+--------------------------------------+-----------------------------------------------------------+
| test_host_channels                   | Reduced configuration. A read and a write presented in    |
|                                      | the same cycle or 1 to 2 cycles apart, with every mix of  |
|                                      | OKAY, SLVERR and DECERR and with AW, W, bready and rready |
|                                      | held back, idle and under traffic. A read and a write of  |
|                                      | the arrays are held together until INIT_DONE, and a reset |
|                                      | falls while a write response waits for bready. Commands,  |
|                                      | clear-by-writing-1 bits and FAULT_HI reads must act       |
|                                      | exactly once under a slow bready or rready. A second      |
|                                      | HOST_READ or HOST_CLEAR written while the first is busy   |
|                                      | must be refused and the first performed once, with exact  |
|                                      | HOST_OPS and state access counts.                         |
+--------------------------------------+-----------------------------------------------------------+
| test_host_enable_toggle              | Reduced configuration. ENABLE is set before INIT_DONE,    |
|                                      | and a full-size frame that arrives while INIT_DONE rises  |
|                                      | must be dropped whole. ENABLE is toggled and pulsed       |
|                                      | inside frames and between frames back to back. A frame    |
|                                      | that starts disabled must be dropped whole and one that   |
|                                      | starts enabled must complete. Inside a frame that is      |
|                                      | being dropped (disabled at its first beat, or dropped by  |
|                                      | the filter) STATUS.IDLE must read 0 and a table write     |
|                                      | must get SLVERR (section 3.2). 132,000 one-beat frames at |
|                                      | one beat per cycle take FRAMES, DROP_RUNT and             |
|                                      | DROP_NOT_READY past 65,535, and the counts must be exact. |
+--------------------------------------+-----------------------------------------------------------+
| test_host_model_commands             | Reduced and full configurations. A READ of a leaf must    |
|                                      | set MODEL_DATA1 to 0, and node control words are stored   |
|                                      | without their reserved bits. Failed and cancelled verify  |
|                                      | walks must give VERIFY_DONE, the VERIFY_FAILED entry and  |
|                                      | the interrupt. A second VERIFY of a verified slot clears  |
|                                      | VERIFIED at once and ACTIVATE is refused during the walk. |
|                                      | A model write cancels a pending activation, and REVERT to |
|                                      | an unverified slot is refused. A VERIFY and a WRITE of    |
|                                      | the slot just swapped out are refused while its packet is |
|                                      | in flight, and the slot stays verified.                   |
+--------------------------------------+-----------------------------------------------------------+
| test_host_thresholds_traffic         | Reduced configuration. Over 18 rounds the threshold pair  |
|                                      | of an evaluating instrument is rewritten with its own     |
|                                      | values while the pairs of the neighbouring slots change,  |
|                                      | and another instrument's pair changes inside the traffic  |
|                                      | or just before its next frame, which must use the new     |
|                                      | pair. A THR_INSTR write with READ 0 must leave            |
|                                      | THR_READ_UPPER and THR_READ_LOWER unchanged.              |
+--------------------------------------+-----------------------------------------------------------+
| test_host_array_timing               | Reduced and full configurations. The bound of 64 cycles   |
|                                      | on array accesses is measured idle, at line rate and with |
|                                      | SCRUB_INTERVAL 1, with model READs of the inactive slot   |
|                                      | during a verify walk, and register accesses must be       |
|                                      | answered within 4 cycles under traffic. A model READ of   |
|                                      | the active slot at full issue load is allowed 64 cycles   |
|                                      | plus the bank wait of section 14.2 (512 + 128 / LANES +   |
|                                      | 16).                                                      |
+--------------------------------------+-----------------------------------------------------------+
| test_seq_word_boundaries             | Reduced configuration. Sequence distances of 2^32, -2^32  |
|                                      | and 2^32 - 1, borrows across bits 32 and 63 and the wrap  |
|                                      | at 2^64, partial duplicates that keep only their last     |
|                                      | message, whole duplicates, a COUNT above the messages     |
|                                      | present, skips of 128 to 65,534 messages and a skip of 90 |
|                                      | in a packet of 91. Partitions left unsynced by an abort,  |
|                                      | restarts, and the packet FLAGS bits 1 to 7, the reserved  |
|                                      | word and message FLAGS, which must be ignored. Every      |
|                                      | other frame carries a VLAN tag, so the header is read at  |
|                                      | both byte alignments.                                     |
+--------------------------------------+-----------------------------------------------------------+
| test_seq_partition_mix               | Reduced configuration. Five partitions interleaved in     |
|                                      | back-to-back packets, with messages that name symbols of  |
|                                      | other partitions, gaps, partial and whole duplicates, a   |
|                                      | gapped heartbeat, a failing gapped snapshot and restarts. |
|                                      | One slot is reached through symbols of two partitions,    |
|                                      | also with equal epochs, and cleared through either. One   |
|                                      | packet's last instrument is the next packet's first while |
|                                      | the epoch changes between them, at line rate, in bursts   |
|                                      | and at one beat per cycle.                                |
+--------------------------------------+-----------------------------------------------------------+
| test_seq_abort_after_chain           | Reduced configuration. Runs of failing packets (tuser,    |
|                                      | trailing bytes, a short or long COUNT, a failing gapped   |
|                                      | snapshot) follow several speculative updates of the same  |
|                                      | instrument, between committing packets sent back to back  |
|                                      | at the three input rates. The same after a commit of 91   |
|                                      | instruments, with the watched instrument at positions 0,  |
|                                      | 45 and 90 of the drain, and tuser after 700 to 3,000      |
|                                      | bytes of padding past the IPv4 total length.              |
+--------------------------------------+-----------------------------------------------------------+
| test_seq_ring_overlap                | Reduced and full configurations. Packets of 91            |
|                                      | instruments name many instruments of the packet still     |
|                                      | draining before them, and a failing packet repeats        |
|                                      | instruments. HOST_CLEAR and HOST_READ are then written in |
|                                      | the middle of a run of full packets.                      |
+--------------------------------------+-----------------------------------------------------------+
| test_seq_reset_state                 | Reduced configuration. All 16 partitions end with         |
|                                      | distinct epochs, with host clears and gapped snapshots    |
|                                      | through a symbol of another partition on the same slot. A |
|                                      | reset falls while a full packet drains, and afterwards    |
|                                      | every partition must read 0 and unsynced, packets behind  |
|                                      | the old epoch must be first packets, and a restart        |
|                                      | heartbeat on an unsynced partition must be gapped.        |
+--------------------------------------+-----------------------------------------------------------+
| test_seq_clear_at_gap_end            | Reduced configuration. HOST_CLEAR is written at each of   |
|                                      | beats 0 to 15 of a gapped packet that updates the cleared |
|                                      | instrument, and both legal placements of the clear must   |
|                                      | give the model's records. Then 14 batches of random       |
|                                      | traffic over every packet class and ending, with host     |
|                                      | operations between batches.                               |
+--------------------------------------+-----------------------------------------------------------+
| test_score_threshold_grid            | Reduced configuration. 61 scores against 17 threshold     |
|                                      | pairs, 1,037 evaluations. The pairs include a NaN on one  |
|                                      | side, a negative UPPER, a positive LOWER, inverted and    |
|                                      | equal pairs, zeros of both signs, subnormals and the      |
|                                      | largest numbers. The scores are exact values at a         |
|                                      | threshold and one ulp to either side, and sums that round |
|                                      | onto a threshold, ties and overflow. Every ninth packet   |
|                                      | is retracted.                                             |
+--------------------------------------+-----------------------------------------------------------+
| test_retire_in_flight                | Reduced and full_lanes configurations. An uncorrectable   |
|                                      | leaf or level 5 node word on one evaluation's path, in    |
|                                      | trees 127, 124, 125, 31 and 0 over six rounds, each in a  |
|                                      | freshly activated slot. The evaluations before, at and    |
|                                      | after the bad word, a later one of the same packet and    |
|                                      | the next packet are checked, with the fault entries, ECC  |
|                                      | counters, IRQ_STATUS and MODEL_STATUS. The evaluation     |
|                                      | right after the one that retires the slot has already     |
|                                      | started in the trees when the word is found and must be   |
|                                      | suppressed.                                               |
+--------------------------------------+-----------------------------------------------------------+
| test_record_fields_retract_order     | Reduced configuration. Every field of the signal record:  |
|                                      | both sides, both MODEL_SLOT values, FLAGS 0x01 and 0x05,  |
|                                      | MSG_INDEX up to 90, also behind a partial duplicate that  |
|                                      | skips 70, symbol 16383 and instrument 255. Packets that   |
|                                      | end in a retract (tuser, a frame cut short, bytes left    |
|                                      | over) are followed at once by packets that signal, also   |
|                                      | across an ACTIVATE or REVERT written inside a packet.     |
+--------------------------------------+-----------------------------------------------------------+
| test_fifo_drops_exact                | Reduced configuration. A stalled sink with 2, 4 and 3     |
|                                      | free entries, with NaN and non-signalling scores mixed    |
|                                      | in. RECORDS_DROPPED, every OUTPUT_FULL entry, OUT_STATUS  |
|                                      | and the DROPPED flag of retracts, confirms and the next   |
|                                      | signal are checked, and a packet that queued nothing must |
|                                      | send no closing record. One-cycle sink pulses show that a |
|                                      | record whose first beat has left still holds its entry.   |
+--------------------------------------+-----------------------------------------------------------+
| test_score_flags_inner_levels        | Reduced configuration. An inexact sum, a tie and an       |
|                                      | overflow are made in each of the seven addition levels    |
|                                      | while the last addition is exact, so the record FLAGS     |
|                                      | must be the OR over all additions.                        |
+--------------------------------------+-----------------------------------------------------------+
| test_retire_swap_in_flight           | Reduced configuration. The slot retires early in a        |
|                                      | packet, an ACTIVATE is written inside the packet, and the |
|                                      | next packet follows at once. The packet's later           |
|                                      | evaluations stay suppressed, and the next packet signals  |
|                                      | from the new slot.                                        |
+--------------------------------------+-----------------------------------------------------------+
| test_state_update_special_pairs      | Reduced configuration. All 256 pairs of 16 special values |
|                                      | (zeros, infinities, quiet and signalling NaNs of both     |
|                                      | signs, a NaN with payload, subnormals, the largest and    |
|                                      | smallest normals and one of each sign), as the word       |
|                                      | before and as the field, through min, max and EWMA with   |
|                                      | 16 coefficient pairs. The word before comes from the      |
|                                      | previous message of the packet or from a committed        |
|                                      | packet. After HOST_CLEAR every operation must store the   |
|                                      | field unchanged. Chains of 91 16-byte messages at one     |
|                                      | beat per cycle update one or two instruments back to      |
|                                      | back, with one type and with two types whose words        |
|                                      | overlap.                                                  |
+--------------------------------------+-----------------------------------------------------------+
| test_state_alias_epochs              | Reduced configuration, scrub stopped. One slot is reached |
|                                      | through its own symbol, a second symbol of partition 0    |
|                                      | and a symbol of partition 1, with gaps keeping the two    |
|                                      | epochs apart. Clears, reads, stale and current updates, a |
|                                      | poisoned row, a snapshot refresh, a gapped snapshot and   |
|                                      | equal epochs go through either partition, and the state   |
|                                      | access counters are checked after every step.             |
+--------------------------------------+-----------------------------------------------------------+
| test_state_symbol_rewrite            | Reduced and full configurations. A symbol entry is        |
|                                      | rewritten between packets while its old slot is still the |
|                                      | active context: moved to another slot and back, made      |
|                                      | invalid with its slot bits kept, moved to partition 1 and |
|                                      | back, and rewritten 24 times while a packet names an      |
|                                      | alias. Symbols that match a mapped one only in bits 13 to |
|                                      | 0 must be unknown to messages, HOST_READ and HOST_CLEAR.  |
+--------------------------------------+-----------------------------------------------------------+
| test_state_read_in_packet            | Reduced configuration. HOST_READ is swept over every      |
|                                      | fourth beat of a committing packet that changes two words |
|                                      | and restores them, and up to 160 cycles after its last    |
|                                      | beat, and must return the committed words. Every other    |
|                                      | round fails on tuser. Clears and reads also fall in       |
|                                      | packets that change no state: duplicates, a padded        |
|                                      | heartbeat, partition 19, a filter drop, unknown symbols,  |
|                                      | partition mismatches and tuser.                           |
+--------------------------------------+-----------------------------------------------------------+
| test_state_clear_then_abort          | Reduced configuration. HOST_CLEAR of an instrument is     |
|                                      | written while a packet of 91 instruments drains, and two  |
|                                      | packets naming it follow at once, each failing (tuser,    |
|                                      | trailing bytes, a short COUNT, a whole duplicate) or      |
|                                      | committing. A failing packet must leave the cleared       |
|                                      | version. Every other round runs at one beat per cycle.    |
+--------------------------------------+-----------------------------------------------------------+
| test_state_clear_ring_wrap           | Reduced configuration. Symbol 0 and slot 0 are cleared    |
|                                      | after a gapped heartbeat, before any lookup has named     |
|                                      | them. Then 200 instruments are cleared in turn with no    |
|                                      | traffic, so the clears alone wrap the context buffer of   |
|                                      | 128 entries, with reads of instruments cleared 130 clears |
|                                      | earlier, not yet cleared and just cleared among them, and |
|                                      | packets name them again.                                  |
+--------------------------------------+-----------------------------------------------------------+
| test_store_crc_every_word            | Reduced configuration. Every node and leaf of slot 1      |
|                                      | holds its own value, thresholds take any bit pattern      |
|                                      | including NaN and infinity, and some control words have   |
|                                      | their reserved bits set. The walk passes with the right   |
|                                      | CRC and fails with each of the 32 values that differ from |
|                                      | it in one bit, and MODEL_CRC_RESULT gives the computed    |
|                                      | CRC. Six changes of one bit in one word (the first word   |
|                                      | of the walk, the last leaf, DEFAULT_RIGHT, FEATURE and    |
|                                      | threshold bits) fail with the old CRC and pass with the   |
|                                      | new one. VERIFY_FAILED entries, the VERIFY_DONE           |
|                                      | interrupt, MODEL_STATUS after each step and the walk of   |
|                                      | an all-zero slot are checked.                             |
+--------------------------------------+-----------------------------------------------------------+
| test_store_refused_keep_state        | Reduced configuration. During a walk, a pending ACTIVATE  |
|                                      | and a pending REVERT, a WRITE or READ of node 63 of the   |
|                                      | slot walked or activated, a WRITE of the active slot, a   |
|                                      | VERIFY and the codes 0 and 0x86 must be refused within 4  |
|                                      | cycles and change nothing. The walk still passes and the  |
|                                      | swap still happens. MODEL_CRC_RESULT is read while a walk |
|                                      | runs, and READ_UE stays set through a refused READ and a  |
|                                      | WRITE into an uncorrectable word and clears at the next   |
|                                      | clean READ.                                               |
+--------------------------------------+-----------------------------------------------------------+
| test_store_sibling_words             | Reduced and full configurations. Nodes and leaves that    |
|                                      | share a stored word are written back to back at the       |
|                                      | host's fastest pace, at the first and last pair of every  |
|                                      | level, in trees at the lane edges, in slot 1 and then in  |
|                                      | slot 0, each read back at once. Every WRITE, READ and     |
|                                      | VERIFY of the inactive slot must be answered within 64    |
|                                      | cycles and an accepted ACTIVATE or REVERT within 4.       |
|                                      | VERIFY follows the last WRITE at once.                    |
+--------------------------------------+-----------------------------------------------------------+
| test_store_reset_mid_command         | Reduced configuration. Reset during a walk and during a   |
|                                      | pending activation. Afterwards both slots read as zeros,  |
|                                      | MODEL_STATUS, MODEL_CRC, MODEL_CRC_RESULT and MODEL_ADDR  |
|                                      | read 0 and no swap happens. A VERIFY or WRITE written     |
|                                      | during initialization waits for INIT_DONE and then takes  |
|                                      | effect.                                                   |
+--------------------------------------+-----------------------------------------------------------+
| test_store_swap_chain_release        | Reduced and full configurations. ACTIVATE in one packet   |
|                                      | and REVERT in the next, each followed at once by a frame. |
|                                      | A WRITE or VERIFY of the slot swapped out and back must   |
|                                      | be refused within 4 cycles while its packet is in flight, |
|                                      | and writes of leaves 0 and 63 of tree 0 must wait until   |
|                                      | the packet has left and must not change its scores. Four  |
|                                      | rounds alternate the slots.                               |
+--------------------------------------+-----------------------------------------------------------+
| test_store_command_timing            | Reduced configuration. A WRITE that cancels a walk        |
|                                      | (MODEL_CRC_RESULT 0) or a pending activation, a VERIFY    |
|                                      | right after a walk ends, a READ and a WRITE that meet an  |
|                                      | uncorrectable word, and a WRITE beside a correctable      |
|                                      | sibling, which is stored corrected and counted once. A    |
|                                      | root WRITE replaces its word without reading it. READs    |
|                                      | right after VERIFY correct words before the walk reaches  |
|                                      | them, and the walk still passes. READs of both slots      |
|                                      | while the packet before a swap is in flight.              |
+--------------------------------------+-----------------------------------------------------------+
| test_frame_check_pairs               | Reduced configuration. Frames sent while disabled count   |
|                                      | as DROP_NOT_READY. Every frame check fails alone,         |
|                                      | untagged and behind a tag with all control bits set: a    |
|                                      | runt at its bound, EtherType, version, IHL 4, 15 and 6    |
|                                      | with options, checksum, fragments, protocols, total       |
|                                      | lengths 43 and 1,501, UDP lengths one off and 0, and      |
|                                      | filter misses on the address, the port and a mix of two   |
|                                      | entries. 16 pairs of failing checks in one frame must     |
|                                      | count under the earlier reason. Headers that must pass    |
|                                      | include checksums that need the end-around carry, TTL 0,  |
|                                      | the reserved flag bit and DF alone. Double and foreign    |
|                                      | tags, total lengths at the limit and padding to 3,500     |
|                                      | bytes follow, then every drop reason and abort cause      |
|                                      | between committing packets at one beat per cycle.         |
+--------------------------------------+-----------------------------------------------------------+
| test_frame_last_beat_widths          | Reduced configuration. For each last beat width from 1 to |
|                                      | 8 bytes, tagged and untagged: an end exactly at the IPv4  |
|                                      | total length, padding within the beat and into the next,  |
|                                      | one byte short, 1 to 8 bytes left over and tuser on the   |
|                                      | last beat. tuser on every beat but the last, or on the    |
|                                      | one before it, of packets that must commit.               |
+--------------------------------------+-----------------------------------------------------------+
| test_format_header_lanes             | Reduced configuration. A message header starts in each of |
|                                      | the 8 byte lanes, tagged and untagged, with LENGTH values |
|                                      | of 15, 65 and 0 and values whose low byte alone would be  |
|                                      | legal, unknown TYPE values whose low four bits name an    |
|                                      | enabled type, message FLAGS 0xFF and a last message one   |
|                                      | byte past the payload. COUNT values above 255 whose low   |
|                                      | byte matches the messages present, also in partial        |
|                                      | duplicates.                                               |
+--------------------------------------+-----------------------------------------------------------+
| test_message_outcome_order           | Reduced configuration. Symbol values of 16,384 or more    |
|                                      | whose low 14 bits name valid entries, in little- and      |
|                                      | big-endian fields. Each skip reason of section 7.5 paired |
|                                      | with a later one, an invalid symbol entry and a partition |
|                                      | mismatch. Frames that end 3 and 4 bytes into a skipped    |
|                                      | message.                                                  |
+--------------------------------------+-----------------------------------------------------------+
| test_frame_header_scramble           | Reduced configuration. 450 packets with one or two random |
|                                      | bytes rewritten in the Ethernet, IPv4, UDP, packet or     |
|                                      | message headers, some also cut, padded, given tuser or    |
|                                      | left with extra bytes. 300 packets at line rate, then 150 |
|                                      | at one beat per cycle. Counters, faults and state are     |
|                                      | checked after each batch.                                 |
+--------------------------------------+-----------------------------------------------------------+
| test_payload_compose_random          | Reduced configuration. 300 random payloads with message   |
|                                      | lengths of 16 to 64 bytes and occasional bad LENGTH,      |
|                                      | unknown and aliased types, unknown, aliased, invalid and  |
|                                      | foreign symbols, COUNT off by one or by 256, sequence     |
|                                      | numbers in order, gapped and duplicated, with restarts,   |
|                                      | tuser, cuts, padding and bursts.                          |
+--------------------------------------+-----------------------------------------------------------+
| test_table_random_layouts            | Reduced configuration. The type, field and update tables  |
|                                      | of all 16 types are redrawn at random between batches, 24 |
|                                      | rounds: every kind, size, byte order and FRAC, offsets up |
|                                      | to 63, overlapping fields, fields past the message end,   |
|                                      | symbol and marker fields that fail the layout checks and  |
|                                      | update entries that name absent fields. Every table word  |
|                                      | is written with its undefined bits set, and some are read |
|                                      | back. Messages of 16 to 64 bytes in tagged and untagged   |
|                                      | frames, at line rate and in bursts, with duplicates.      |
|                                      | State is read after every round.                          |
+--------------------------------------+-----------------------------------------------------------+
| test_table_rewrite_between_packets   | Reduced configuration. 29 small rewrites of TYPE, FIELD,  |
|                                      | UPDATE_OP, UPDATE_COEF and FEATURE words while idle: a    |
|                                      | field moved, resized or re-signed, FRAC 63, the byte      |
|                                      | order flipped, VALID 0, the symbol field moved or given   |
|                                      | another kind, the marker moved, ENABLE, EVALUATE and      |
|                                      | SNAPSHOT toggled and a whole layout swapped. The first    |
|                                      | message after each rewrite has the type of the last       |
|                                      | message before it, and each rewrite is then undone.       |
+--------------------------------------+-----------------------------------------------------------+
| test_table_handover_sweep            | Reduced configuration. Handover points from 8 to 64       |
|                                      | bytes, set by a 4- or 8-byte marker or by the symbol      |
|                                      | field, with probe fields ending at the handover point and |
|                                      | one byte after it, and messages of the handover length,   |
|                                      | of 64 bytes and one byte short. Every type starts in      |
|                                      | every byte lane, and frames cut after the handover point  |
|                                      | and one byte earlier must evaluate and retract, or not    |
|                                      | evaluate.                                                 |
+--------------------------------------+-----------------------------------------------------------+
| test_table_frac_sweep                | Reduced configuration. Every FRAC from 0 to 63 for signed |
|                                      | and unsigned 4- and 8-byte fields and for symbol-kind     |
|                                      | fields, in both byte orders, with range ends, ties and    |
|                                      | values that carry into the next binade. Overlapping       |
|                                      | fields show one value at several scales, and every result |
|                                      | is read back bit for bit.                                 |
+--------------------------------------+-----------------------------------------------------------+
| test_table_reads_under_traffic       | Reduced configuration. Frames of up to 91 messages of 16  |
|                                      | to 24 bytes, each of another type than the one before, at |
|                                      | line rate and at one beat per cycle, with update programs |
|                                      | that chain EWMA, min and max words and SCRUB_INTERVAL 1.  |
|                                      | The host makes 160 table reads back to back per round,    |
|                                      | and writes that must get SLVERR.                          |
+--------------------------------------+-----------------------------------------------------------+
| test_table_dense_evaluation          | full_lanes configuration. Every message evaluates, 32 to  |
|                                      | 64 bytes back to back at line rate, with random           |
|                                      | evaluating layouts and rank trees over copies of fields 0 |
|                                      | to 15, so that the score follows every field value.       |
+--------------------------------------+-----------------------------------------------------------+
| test_scrub_pass_counters             | Reduced configuration. Arrays that are not scrubbed count |
|                                      | no pass. SCRUB_INTERVAL written 0x10000 or 0 stops every  |
|                                      | pass counter over 20,000 cycles, reserved bits are        |
|                                      | ignored, and the interval is changed between 64, 0xFFFF,  |
|                                      | 1 and 0 in the middle of passes. The rise of each pass    |
|                                      | counter is bounded by its words and the interval, and     |
|                                      | every scrubbed array then completes two passes. 80 host   |
|                                      | writes of filter words race the scrub write-back and must |
|                                      | read back the new value.                                  |
+--------------------------------------+-----------------------------------------------------------+
| test_scrub_writeback_readers         | Reduced and full configurations. Two single-bit flips in  |
|                                      | each of FILTER, TYPE, FIELD, FEATURE, SYMBOL, THRESHOLD,  |
|                                      | STATE, NODE and LEAF. A host reader finds one word of     |
|                                      | each pair and the scrub at interval 1 finds the other and |
|                                      | the UPDATE words. Each word is counted and queued exactly |
|                                      | once with PACKET_ID 0, and a later read finds it clean.   |
+--------------------------------------+-----------------------------------------------------------+
| test_counter_snapshot_in_packet      | Reduced configuration. Every counter reads 0 before the   |
|                                      | first snapshot. Snapshots are taken at beat 120 of a long |
|                                      | committing packet and of a long packet that fails on      |
|                                      | tuser, two snapshots in a row read the same, the counters |
|                                      | keep the last snapshot while six packets run, and a reset |
|                                      | inside a packet returns every counter to 0.               |
+--------------------------------------+-----------------------------------------------------------+
| test_irq_sources_refire              | Reduced configuration. All six interrupt sources pending  |
|                                      | at once, IRQ_ENABLE walked bit by bit with its reserved   |
|                                      | bits driving nothing, GAP and OVERFLOW cleared inside a   |
|                                      | gapped packet whose end sets them again, and a write of 1 |
|                                      | to every bit during initialization, which must leave      |
|                                      | INIT_DONE set when initialization ends.                   |
+--------------------------------------+-----------------------------------------------------------+
| test_scrub_lane_writebacks           | Reduced and full configurations. Correctable leaf words   |
|                                      | of one scrub step in every lane are written back one lane |
|                                      | per pass, lowest lane first, and node words of one step   |
|                                      | in all lanes at once, with one fault per step.            |
+--------------------------------------+-----------------------------------------------------------+
| test_scrub_uncorrectable_words       | Reduced and full configurations. The scrub finds an       |
|                                      | uncorrectable node word of the active slot and retires it |
|                                      | (SLOT_RETIRED with PACKET_ID 0, the RETIRED interrupt,    |
|                                      | evaluations suppressed). After a swap the same word in    |
|                                      | the inactive slot gives ECC_UNCORRECTED alone.            |
|                                      | Uncorrectable SYMBOL, THRESHOLD and STATE words found by  |
|                                      | the scrub are rewritten empty, as +inf and -inf and       |
|                                      | poisoned, and their effect on the following traffic is    |
|                                      | checked.                                                  |
+--------------------------------------+-----------------------------------------------------------+

2.2 Requirement checks
----------------------

The checks and corner cases that the requirements name are covered as in the following table.

+------------------------------------------+-------------------------------------------------------+
| Check                                    | Where                                                 |
+==========================================+=======================================================+
| Scores, flags and state access counts    | every record compared bit for bit, STATE_READS and    |
| match the model bit for bit              | STATE_WRITES in every test                            |
+------------------------------------------+-------------------------------------------------------+
| Every signal gets exactly one confirm or | scoreboard protocol check in every test, and          |
| retract                                  | test_signal_last_in_packet_x100                       |
+------------------------------------------+-------------------------------------------------------+
| Committed state changes only at a good   | HOST_READ after failing packets in                    |
| frame end and a failed frame restores it | test_two_msgs_failing_frame,                          |
|                                          | test_marker_last_beat_tuser and the random tests      |
+------------------------------------------+-------------------------------------------------------+
| No signal after a gap uses a stale       | test_gap_snapshot, test_gap_host_clear,               |
| instrument before its snapshot or a host | test_edge_gaps_back_to_back for gaps declared in      |
| clear                                    | quick succession, and test_err_program_tables for the |
|                                          | gap that a table-corrupt abort declares: the expected |
|                                          | features of a stale instrument have every state word  |
|                                          | missing, so stale use changes the score               |
+------------------------------------------+-------------------------------------------------------+
| Latency of 56 cycles                     | test_latency_32b and                                  |
|                                          | test_latency_adjacent_markers, group 1                |
+------------------------------------------+-------------------------------------------------------+
| 20,000 messages evaluated, none dropped  | test_throughput_20000                                 |
+------------------------------------------+-------------------------------------------------------+
| Reset in mid-traffic and an access in    | test_reset_mid_traffic, test_reset_first_cycle,       |
| the first cycle after it                 | test_cross_drop_flag_reset and the random tests       |
+------------------------------------------+-------------------------------------------------------+
| Every scrubbed word read within 10 ms at | test_scrub_full_rate, scaled as in section 2.1, and   |
| line rate                                | test_scrub_line_rate and test_scrub_issue_load at     |
|                                          | reduced size                                          |
+------------------------------------------+-------------------------------------------------------+
| The last-read field in the final beat    | test_marker_last_beat_tuser                           |
| together with a tuser error              |                                                       |
+------------------------------------------+-------------------------------------------------------+
| A model swap requested mid-packet        | test_model_swap_mid_packet,                           |
|                                          | test_cross_swap_stall_retract,                        |
|                                          | test_cross_swap_next_frame_at_once,                   |
|                                          | test_cross_swap_after_frame_start and                 |
|                                          | test_err_slot_word_after_swap                         |
+------------------------------------------+-------------------------------------------------------+
| Two messages for one instrument in a     | test_two_msgs_failing_frame                           |
| frame that fails                         |                                                       |
+------------------------------------------+-------------------------------------------------------+
| A double-bit error in a node read during | test_node_double_error, test_err_node,                |
| evaluation                               | test_err_eval_writeback_flip and                      |
|                                          | test_err_slot_word_after_swap                         |
+------------------------------------------+-------------------------------------------------------+
| NaN, infinities and signed zeros         | test_thresholds_special_values and                    |
| compared against thresholds              | test_edge_tree_compare_values                         |
+------------------------------------------+-------------------------------------------------------+

2.3 Error actions
-----------------

Each row of the error-action table of the Interface Specification (section 14.4) has a directed
test. The test stops the scrub (SCRUB_INTERVAL = 0) before it configures the block, so only its
own accesses find the injected words. test_err_inject_writeback, test_err_map_rewrite_flip and
test_err_map_scrub_flip start the scrub again for a short time while one word is in error,
because a scrub read or its write-back is the step under test. Errors are placed with
ECC_INJECT, armed just before the write that must take the flip, which for the arrays without a
host port is the first codeword that the block writes after arming. Where an earlier packet
could still write that array, the test first waits for STATUS.IDLE or for that packet's
records. After the error the test reads the counters, the ECC counters of all 16 arrays, every
fault entry through FAULT_LO and FAULT_HI, FAULT_FLAGS, IRQ_STATUS and the level of irq_o,
besides the records and the state of section 1.2. The testbench matches the fault entries of
one read-out in any order, because faults of different units arrive in an order that depends on
pipeline timing. A field that the specification leaves to the implementation (the beat or entry
position of INGRESS_BUF and EVAL_QUEUE) is masked. A FILTER fault found by a dropped frame is
compared in full, with the PACKET_ID that the next accepted packet takes.
The Interface Specification leaves the order of the first lookup of an instrument in a packet
and the commit drain of the previous packet's entry of it free (section 16). The model takes
the drain as finished once the next packet has ended, the input has been idle or the block has
reported STATUS.IDLE. Before that, the next packet's first lookup of the instrument can read a
flipped entry, and the model then makes the lookup's ECC event and fault entry optional. The
testbench checks the rise of that ECC counter between two bounds, reads FAULT_COUNT, and
requires one entry or both of the pair. The model refuses an evaluating message or a snapshot
in that place after a double flip, and a host operation on the instrument before the block has
been idle or has reported STATUS.IDLE, because their outcome depends on the order. The model
reads the table words as section 14.4 states: a frame reads all 32 FILTER words, a message
reads its TYPE word and the 16 FIELD words of its type, and every message that resolves reads
the 32 UPDATE words of its type and the 64 FEATURE words, also when its state version is
unreadable (an uncorrectable STATE row or SCB entry, or a lost MAP word). A host read of
SYMBOL_ENTRY checks and corrects its entry as every host read of an array does, and the model
refuses one of an uncorrectable entry, whose value the Interface Specification does not give.
In the model an armed
flip lands in the next codeword of its array written by any writer (Interface Specification,
section 14.6): host writes, the write-back of every corrected word (the lowest of several in
one array first), including an evaluation's write-back of an active-slot node or leaf word, the
commit drain in commit order, which is the order in which the packet's entries were allocated
(Interface Specification, section 18), the version that every message and every HOST_CLEAR or
HOST_READ writes into the speculative context buffer, and the rewrites of an uncorrectable
SYMBOL entry, THRESHOLD pair, STATE row or MAP word. A flip armed before INIT_DONE can land in
an initialization write at an address that the ports do not show, so the model refuses a test
that arms an initialized array before INIT_DONE. UPDATE and FIELD are initialized in the first
16 cycles after the reset only, so a test that arms them at least 100 cycles after the reset
may do so.

A bit position at or beyond the width of the codeword flips nothing, so a double flip with
one such position leaves a correctable word and one with two leaves a clean word. A double
flip that names one bit twice flips it once (Interface Specification, section 15.12). The
specification gives the codeword width of the FILTER words only, so for the other arrays the
model takes them from the data that it names plus the SECDED check bits, as in the following
table, and refuses a position that lies inside the codeword under one reading and beyond it
under another.

+-------------+-------------------------------------------+--------------+-----------------+
| Array       | Codeword holding data bit 0               | Flips below  | Flips nothing   |
|             |                                           |              | from            |
+=============+===========================================+==============+=================+
| STATE, SCB  | state word 0, with or without its valid   | 39           | 40              |
|             | bit                                       |              |                 |
+-------------+-------------------------------------------+--------------+-----------------+
| THRESHOLD   | the pair, or UPPER alone                  | 39           | 72              |
+-------------+-------------------------------------------+--------------+-----------------+
| NODE        | two nodes of 39 bits                      | 86           | 86              |
+-------------+-------------------------------------------+--------------+-----------------+
| LEAF        | two FP32 leaves                           | 72           | 72              |
+-------------+-------------------------------------------+--------------+-----------------+
| FAULT_QUEUE | one 64-bit entry                          | 72           | 72              |
+-------------+-------------------------------------------+--------------+-----------------+
| FILTER      | one FILTER_ADDR or FILTER_PORT word       | 39           | 39              |
+-------------+-------------------------------------------+--------------+-----------------+
| INGRESS_BUF | one beat and its control bits             | 72           | not known       |
+-------------+-------------------------------------------+--------------+-----------------+
| OUT_FIFO    | one record beat                           | 72           | not known       |
+-------------+-------------------------------------------+--------------+-----------------+
| other       | one table word or entry                   | 32           | not known       |
+-------------+-------------------------------------------+--------------+-----------------+

A test that needs a host write between two messages of one packet sends a frame that holds
80 status messages between them. It waits for ARM to clear and for beat 90 of the frame,
so the write falls about 80 beats before the later message.

The tests are listed in the following table.

+--------------------------------+-------------------------------------------------------------------+
| Test                           | Stimulus and specific checks                                      |
+================================+===================================================================+
| test_err_filter                | A double-bit error in FILTER_PORT[0]. Two frames for entry 0 are  |
|                                | dropped (DROP_FILTER), a frame for entry 1 passes, all three      |
|                                | count in ECC_UNCORRECTABLE[0], and TABLE_CORRUPT enters once. A   |
|                                | host rewrite restores the entry.                                  |
+--------------------------------+-------------------------------------------------------------------+
| test_err_program_tables        | Double-bit errors in turn in a TYPE word (found by a host read),  |
|                                | an unused FIELD and UPDATE word (found by a quote) and a FEATURE  |
|                                | word (found in a gapped packet). Each packet aborts, its          |
|                                | evaluation is suppressed, and it declares a gap (EPOCH, GAPS, GAP |
|                                | fault, IRQ_STATUS.GAP), once for the gapped packet. The           |
|                                | partition's instruments then score as stale until a snapshot or   |
|                                | a host clear.                                                     |
+--------------------------------+-------------------------------------------------------------------+
| test_err_ingress_buf           | A double-bit error in the next buffer beat aborts its packet      |
|                                | (PKT_BUFFER_ECC, retract) without moving the sequence, and a      |
|                                | single-bit error is corrected.                                    |
+--------------------------------+-------------------------------------------------------------------+
| test_slot_buffer_double_error  | Slot 1 is active and slot 0 is verified with an image of other    |
|                                | scores, scrub stopped. A double flip is armed for the first       |
|                                | buffer beat of each packet: bit 48, in a reserved byte of the     |
|                                | packet header, with each of bits 64 to 255, and every pair of     |
|                                | adjacent bits from 64 up. The Interface Specification does not    |
|                                | place the control bits above bit 63 or give the codeword's width, |
|                                | so every position that ECC_INJECT can name is swept, and the      |
|                                | packets whose pair may not lie wholly inside the 72 bits known to |
|                                | be stored get a tuser error so that they abort whatever the       |
|                                | width. Every signal sent must carry the packet's own PACKET_ID,   |
|                                | MODEL_SLOT 1 and the score of slot 1, and every packet must       |
|                                | retract them. The words as read may end the payload early, so the |
|                                | packets form a loose group, and the counts of messages,           |
|                                | evaluations, format errors and PKT_BUFFER_ECC are printed. The    |
|                                | packets inside the 72 bits have no tuser error, so they must      |
|                                | abort for the buffer error alone (PKT_ABORTED) and queue          |
|                                | ECC_UNCORRECTED. The others must queue ECC_CORRECTED or           |
|                                | ECC_UNCORRECTED, or nothing where both positions may lie beyond   |
|                                | the codeword. A FORMAT entry of any packet is allowed. The pairs  |
|                                | that touch bits 79 to 110 are left to                             |
|                                | test_packet_id_buffer_double_error.                               |
+--------------------------------+-------------------------------------------------------------------+
| test_packet_id_buffer_double_e | The sweep of test_slot_buffer_double_error over the pairs that    |
| rror                           | touch bits 79 to 110, with the same checks, among them the        |
|                                | packet's own PACKET_ID in every record and in its ECC_UNCORRECTED |
|                                | fault. The Interface Specification (section 14.4) keeps the       |
|                                | packet ID of a packet whose buffer word cannot be corrected.      |
+--------------------------------+-------------------------------------------------------------------+
| test_err_symbol                | An uncorrectable symbol entry skips its message                   |
|                                | (MSG_UNKNOWN_SYMBOL) and reads back invalid, and a correctable    |
|                                | one is corrected.                                                 |
+--------------------------------+-------------------------------------------------------------------+
| test_err_state_row             | A double-bit error written by HOST_CLEAR. The lookup poisons the  |
|                                | row, the message makes no update and its evaluation is            |
|                                | suppressed, later messages score the instrument as stale, and a   |
|                                | snapshot refreshes it.                                            |
+--------------------------------+-------------------------------------------------------------------+
| test_err_state_host_read       | A double-bit error written by HOST_CLEAR and found by HOST_READ:  |
|                                | RESULT_VALID is 0 and ECC_UNCORRECTED enters with PACKET_ID 0.    |
|                                | The row is rewritten poisoned and reads with every word invalid   |
|                                | and the complement of the partition's EPOCH, also after a gap     |
|                                | has moved EPOCH. The same for a row that a message of a gapped    |
|                                | packet poisoned, read after a later gap, and a snapshot           |
|                                | refreshes it. A HOST_CLEAR whose lookup finds the row             |
|                                | uncorrectable enters its fault and leaves a clean row.            |
+--------------------------------+-------------------------------------------------------------------+
| test_err_scb                   | Uncorrectable and correctable speculative context buffer entries  |
|                                | found by the commit drain, the first one stored poisoned.         |
+--------------------------------+-------------------------------------------------------------------+
| test_err_map                   | An uncorrectable MAP word found by a later message of the same    |
|                                | packet: the version is poisoned, the extra read and write are     |
|                                | counted, and an aborting packet leaves the committed state. Then  |
|                                | a correctable MAP word.                                           |
+--------------------------------+-------------------------------------------------------------------+
| test_err_map_first_lookup      | Reduced configuration. The MAP word of an instrument gets a       |
|                                | double flip at its allocation by the only message of a packet,    |
|                                | and the first lookup of the next packet finds it uncorrectable    |
|                                | and opens a poisoned version. A single flip placed the same way   |
|                                | is corrected by the next first lookup, whose allocation replaces  |
|                                | the write-back. A single flip found by a HOST_READ is corrected,  |
|                                | and a double flip found by a HOST_CLEAR is rewritten empty, and   |
|                                | both operations then proceed normally.                            |
+--------------------------------+-------------------------------------------------------------------+
| test_err_state_row_programs    | Reduced and full configurations. HOST_CLEAR writes a double-bit   |
|                                | error into the state row of an instrument, and a host write       |
|                                | places an error in a program word. The instrument's only message  |
|                                | in the next packet finds the row uncorrectable and still reads    |
|                                | the UPDATE words of its type and the FEATURE words, so the word's |
|                                | fault follows ECC_UNCORRECTED of STATE with the same PACKET_ID. A |
|                                | correctable UPDATE_OP word is corrected and written back. An      |
|                                | uncorrectable FEATURE word enters TABLE_CORRUPT, the packet       |
|                                | aborts and declares a gap, and the host rewrites the word.        |
+--------------------------------+-------------------------------------------------------------------+
| test_err_lost_version_programs | Reduced and full configurations. The same for the other two       |
|                                | unreadable versions. A trade reads the double-flipped SCB entry   |
|                                | of its instrument two lookups after the quote that wrote it, and  |
|                                | finds a correctable UPDATE_OP word that only trades read. The     |
|                                | first message of a packet finds its MAP word lost, since the      |
|                                | previous packet allocated it with a double flip, and finds a      |
|                                | correctable FEATURE word.                                         |
+--------------------------------+-------------------------------------------------------------------+
| test_err_drain_row_programs    | Reduced configuration, scrub stopped. ECC_INJECT is armed during  |
|                                | line-rate traffic, so the commit drain of a quote writes a double |
|                                | flip into the state row of its instrument. Six packets of other   |
|                                | instruments follow before the instrument's next message, which    |
|                                | finds the row uncorrectable and still reads its programs. A       |
|                                | correctable UPDATE_OP word that only trades read is corrected by  |
|                                | it. Then an uncorrectable FEATURE word and an uncorrectable       |
|                                | UPDATE_OP word are each found first by a message of another       |
|                                | instrument, so the poisoned instrument's message only adds one to |
|                                | ECC_UNCORRECTABLE of the program array. Counters, STATE_READS and |
|                                | STATE_WRITES included, ECC counters and fault entries are         |
|                                | compared after each case.                                         |
+--------------------------------+-------------------------------------------------------------------+
| test_err_eval_queue            | An uncorrectable evaluation queue entry suppresses its            |
|                                | evaluation (EVAL_SUPPRESSED_MODEL) and keeps the packet's         |
|                                | confirm, and a correctable one is corrected.                      |
+--------------------------------+-------------------------------------------------------------------+
| test_err_node                  | A root node word made uncorrectable by the verify walk's          |
|                                | write-back retires the active slot at its first evaluation. Then  |
|                                | a leaf word retires the active slot while an activation is        |
|                                | pending, and the swap still takes place at the next frame start.  |
+--------------------------------+-------------------------------------------------------------------+
| test_model_read                | MODEL_CMD READ of nodes and leaves of the active slot, idle and   |
|                                | under traffic, and of the empty slot, with MODEL_DATA0,           |
|                                | MODEL_DATA1 and READ_UE compared. Node index 63 gets SLVERR for   |
|                                | READ and WRITE. In the inactive slot an uncorrectable node word   |
|                                | sets READ_UE for both nodes of the word, and a correctable leaf   |
|                                | is corrected and written back. An uncorrectable node word of the  |
|                                | active slot, made active at a dropped frame, retires the slot at  |
|                                | its READ (SLOT_RETIRED with PACKET_ID 0), and evaluations are     |
|                                | suppressed until a verified slot is activated.                    |
+--------------------------------+-------------------------------------------------------------------+
| test_err_model_write           | MODEL_CMD WRITE of node 9 of tree 6 into its pair word, which the |
|                                | verify walk's write-back made uncorrectable, and then of leaf 40  |
|                                | of tree 9 in the same way, both in the inactive slot while it is  |
|                                | verified. Each write gets OKAY, counts in ECC_UNCORRECTABLE of    |
|                                | its array, queues ECC_UNCORRECTED with the MODEL_ADDR of node 9   |
|                                | or leaf 40 and PACKET_ID 0, and clears VERIFIED. A READ of both   |
|                                | then gives the value written and the empty sibling (node          |
|                                | threshold +0 with control word 0, leaf +0) with READ_UE 0. The    |
|                                | slot verifies with the CRC of that image and scores with it once  |
|                                | active.                                                           |
+--------------------------------+-------------------------------------------------------------------+
| test_err_threshold             | An uncorrectable threshold pair suppresses its evaluation         |
|                                | (EVAL_SUPPRESSED_ECC), reads back as +inf and -inf, and never     |
|                                | signals until the host rewrites it.                               |
+--------------------------------+-------------------------------------------------------------------+
| test_err_corrected_writeback   | Correctable threshold and state words are corrected for their     |
|                                | first read and written back, so later reads count nothing.        |
+--------------------------------+-------------------------------------------------------------------+
| test_err_inject_writeback      | Flips taken by writers other than the host (Interface             |
|                                | Specification, section 14.6). A FIELD word stored with one flip   |
|                                | by a host write is found by the scrub (SCRUB_INTERVAL 64), whose  |
|                                | write-back takes a second armed flip, and ARM clears before the   |
|                                | scrub is stopped again. A TYPE word stored with one flip is       |
|                                | corrected by a host read, whose write-back takes a second armed   |
|                                | flip. In each case the next host read corrects the word again (a  |
|                                | second ECC_CORRECTED count and fault with PACKET_ID 0), and the   |
|                                | read after it finds the word clean.                               |
+--------------------------------+-------------------------------------------------------------------+
| test_err_update_corrected      | Reduced configuration. A single-bit error in UPDATE_OP[1][0] of   |
|                                | the quote type is corrected by the next quote (ECC_CORRECTED with |
|                                | its packet ID), whose write-back takes a second armed flip. The   |
|                                | following quote corrects the word again, and the third finds it   |
|                                | clean. A single-bit error in UPDATE_COEF[1][2] is corrected by a  |
|                                | host read (PACKET_ID 0), and the read after it finds the word     |
|                                | clean. The state updates use the corrected words.                 |
+--------------------------------+-------------------------------------------------------------------+
| test_err_flip_past_codeword    | Reduced configuration. A double flip of bits 2 and 40 of a state  |
|                                | row, written by HOST_CLEAR, leaves a correctable row, which the   |
|                                | next lookup corrects. A double flip of bits 45 and 200 of another |
|                                | row flips nothing. A double flip of bits 5 and 100 of a threshold |
|                                | pair leaves a correctable pair, and a single flip of bit 90 of    |
|                                | another pair flips nothing. ARM clears at each write.             |
+--------------------------------+-------------------------------------------------------------------+
| test_err_eval_writeback_flip   | Reduced configuration. The root word of tree 5 is left            |
|                                | correctable in the active slot by the verify walk's write-back.   |
|                                | The next evaluation corrects it (ECC_CORRECTED with its packet    |
|                                | ID), and its write-back takes an armed double flip, so the        |
|                                | evaluation after it retires the slot. Then leaf word 0 of tree 9  |
|                                | is left correctable, and the write-back of the first evaluation   |
|                                | after the swap takes a single flip, which the next evaluation     |
|                                | corrects again.                                                   |
+--------------------------------+-------------------------------------------------------------------+
| test_err_map_rewrite_flip      | Reduced configuration. The MAP word of an instrument gets a       |
|                                | double flip at its allocation by the first message of a packet.   |
|                                | A single flip is armed in the middle of the packet, and the       |
|                                | rewrite of the word by the instrument's last message, which finds |
|                                | it uncorrectable, takes it. The scrub then finds that word        |
|                                | correctable (ECC_CORRECTED with PACKET_ID 0).                     |
+--------------------------------+-------------------------------------------------------------------+
| test_err_map_scrub_flip        | Reduced configuration. A MAP word with a double flip from its     |
|                                | allocation is found by the scrub (ECC_UNCORRECTED with PACKET_ID  |
|                                | 0) and rewritten as damaged, and that rewrite takes an armed      |
|                                | single flip, which the next scrub pass corrects. The next lookup  |
|                                | of the instrument then finds the word damaged, enters no fault,   |
|                                | and opens a poisoned version.                                     |
+--------------------------------+-------------------------------------------------------------------+
| test_err_host_clear_scb        | Reduced configuration. The version of a HOST_CLEAR takes a double |
|                                | flip, which the commit drain finds (ECC_UNCORRECTED, ARRAY SCB,   |
|                                | PACKET_ID 0), so the row reads poisoned. A single flip in the     |
|                                | version of another HOST_CLEAR is corrected.                       |
+--------------------------------+-------------------------------------------------------------------+
| test_err_host_read_scb         | Reduced configuration. A double SCB flip is armed before a        |
|                                | HOST_READ, which writes no version, so ARM stays set. The next    |
|                                | packet's first version takes the flip, and that packet's lookup   |
|                                | of the instrument two lookups later finds it uncorrectable and    |
|                                | suppresses the evaluation.                                        |
+--------------------------------+-------------------------------------------------------------------+
| test_err_pending_slot_error    | Reduced configuration. Slot 0 verifies with one uncorrectable     |
|                                | leaf word left by the verify walk's write-back, and ACTIVATE is   |
|                                | pending. A READ of the word clears VERIFIED0, so the swap is      |
|                                | refused at the next frame start, whose signals carry slot 1. A    |
|                                | verify walk over the word fails and ACTIVATE is refused. A READ   |
|                                | of the word right after the next VERIFY ends that walk before it  |
|                                | reaches tree 3, so the READ alone counts the word and queues      |
|                                | ECC_UNCORRECTED, and the walk queues VERIFY_FAILED. After the     |
|                                | word is rewritten the slot verifies and takes over.               |
+--------------------------------+-------------------------------------------------------------------+
| test_err_slot_word_after_swap  | Full and reduced configurations. Slot 0 is active with one        |
|                                | uncorrectable word, left by the verify walk's write-back on the   |
|                                | path of instrument a only (leaf 0 of tree 127, then node 31 after |
|                                | the leaf is rewritten). ACTIVATE of slot 1 is written in the      |
|                                | middle of a packet that ends with three ticks of b and one of a,  |
|                                | and the next frame follows at once. a's evaluation waits behind   |
|                                | b's three, so it reads the word after the swap. It is suppressed  |
|                                | (EVAL_SUPPRESSED_ECC) and queues ECC_UNCORRECTED with its packet  |
|                                | ID, and slot 0 loses VERIFIED0 with no SLOT_RETIRED, RETIRED or   |
|                                | IRQ_STATUS.RETIRED. REVERT is then refused, and a scores with     |
|                                | slot 1.                                                           |
+--------------------------------+-------------------------------------------------------------------+
| test_err_drain_commit_order    | Reduced configuration. The first message of instrument a          |
|                                | modifies nothing and gets a double MAP flip at its allocation. A  |
|                                | double STATE flip is armed in the middle of the packet, and a's   |
|                                | last message finds its MAP word lost. The commit drain passes     |
|                                | over a's first entry, so b's row, drained next, takes the flip    |
|                                | ahead of the version opened for a. A HOST_READ of b then finds    |
|                                | the row uncorrectable, and a reads poisoned.                      |
+--------------------------------+-------------------------------------------------------------------+
| test_err_out_fifo              | An uncorrectable record (reserved bits 24 and 25 of beat 0) is    |
|                                | sent as read, and a correctable one is corrected.                 |
+--------------------------------+-------------------------------------------------------------------+
| test_err_fault_queue           | An uncorrectable fault entry is returned as read and counted      |
|                                | only.                                                             |
+--------------------------------+-------------------------------------------------------------------+
| test_err_fault_queue_corrected | Reduced configuration. A single-bit error in a data bit and then  |
|                                | in a check bit of a FORMAT fault entry. Each entry is read        |
|                                | corrected and counted in ECC_CORRECTED[14] when it is removed,    |
|                                | and an ECC_CORRECTED fault with PACKET_ID 0 and the entry's       |
|                                | position as INDEX follows it.                                     |
+--------------------------------+-------------------------------------------------------------------+
| test_err_overflow              | 70 FORMAT faults fill the queue: 64 are held, OVERFLOW is set in  |
|                                | FAULT_FLAGS and IRQ_STATUS and cleared by writing 1, and the      |
|                                | queue takes faults again once read.                               |
+--------------------------------+-------------------------------------------------------------------+
| test_err_burst                 | Seven correctable words in consecutive words of the verify walk   |
|                                | enter a queue holding one entry, and none is lost.                |
+--------------------------------+-------------------------------------------------------------------+
| test_err_same_cycle            | Three correctable FIELD words, two correctable FEATURE words and  |
|                                | an uncorrectable one found by one message: every event is         |
|                                | counted and each unit enters one fault.                           |
+--------------------------------+-------------------------------------------------------------------+
| test_scb_full_ring             | Back-to-back packets of 91 instruments each fill the speculative  |
|                                | context buffer while the previous packet drains, one of them      |
|                                | failing. State, scores and state access counts match the model.   |
+--------------------------------+-------------------------------------------------------------------+
| test_inj_fault_queue_full_flip | Reduced configuration. A FAULT_QUEUE flip armed while the queue   |
|                                | holds 64 entries is kept through a dropped fault, and ECC_INJECT  |
|                                | written with ARM = 0 disarms it. A flipped entry taken after 68   |
|                                | faults and 5 drops carries position 4, and when it is the oldest  |
|                                | of a full queue its ECC_CORRECTED fault takes the place that its  |
|                                | removal freed, without OVERFLOW. A double flip there is counted   |
|                                | only. Reads of FAULT_HI on an empty queue remove nothing, the     |
|                                | fault of a corrected entry takes the next armed flip, flips in    |
|                                | the low half are read through FAULT_LO, positions from bit 72 on  |
|                                | flip nothing, and a new arming replaces the one in place. Every   |
|                                | entry is read in queue order.                                     |
+--------------------------------+-------------------------------------------------------------------+
| test_inj_out_fifo_positions    | Reduced configuration. Three rounds fill the output FIFO behind a |
|                                | stalled sink and drop signals, and a single OUT_FIFO flip follows |
|                                | each. The INDEX of each ECC_CORRECTED entry counts the records    |
|                                | queued since reset, so the dropped signals must not move it. A    |
|                                | double flip in reserved bits ends the test.                       |
+--------------------------------+-------------------------------------------------------------------+
| test_inj_table_corrupt_words   | Reduced configuration. Two uncorrectable FEATURE words found by   |
|                                | one message enter one TABLE_CORRUPT. After the first is           |
|                                | rewritten, a heartbeat and a quote still abort and declare gaps,  |
|                                | and HOST_CLEAR and HOST_READ are performed. A rewrite that takes  |
|                                | a new double flip enters TABLE_CORRUPT again. UPDATE and FEATURE  |
|                                | words, and two FIELD words, are found together and repaired one   |
|                                | at a time, then both words of filter entry 0 and the reserved     |
|                                | bits of FILTER_PORT[1].                                           |
+--------------------------------+-------------------------------------------------------------------+
| test_inj_arming_held           | Reduced configuration. For each of the nine arrays that only the  |
|                                | host and write-backs write, a single flip stays armed while the   |
|                                | scrub runs at SCRUB_INTERVAL 1 under traffic, and the host write  |
|                                | then takes it. An INGRESS_BUF flip stays armed through frames     |
|                                | dropped for the filter, a checksum, a runt, the protocol and      |
|                                | ENABLE, and an EVAL_QUEUE flip through a heartbeat, status        |
|                                | messages, an unreadable state row and a corrupt table. After its  |
|                                | own reset each program table is armed 100 cycles into             |
|                                | initialization, and the flip must wait for the host write after   |
|                                | INIT_DONE.                                                        |
+--------------------------------+-------------------------------------------------------------------+
| test_inj_undelivered_messages  | Reduced configuration. An uncorrectable FIELD word of the trade   |
|                                | type and an uncorrectable symbol entry are named only by trades   |
|                                | that are never delivered: whole and partial duplicates, messages  |
|                                | at and after a format error, a packet of partition 19 and a frame |
|                                | dropped by the filter. No ECC event and no abort may follow until |
|                                | a delivered trade.                                                |
+--------------------------------+-------------------------------------------------------------------+
| test_inj_rewrite_takes_flip    | Reduced configuration. The rewrites of an uncorrectable THRESHOLD |
|                                | pair, SYMBOL entry and STATE row take a single or a double flip   |
|                                | armed after the error. Several corrected FIELD, UPDATE and        |
|                                | FEATURE words are written back at once, and the armed flip lands  |
|                                | in the lowest. With every score NaN, an uncorrectable pair        |
|                                | suppresses its evaluation before NAN_SCORES.                      |
+--------------------------------+-------------------------------------------------------------------+

Several uncorrectable node words in one cycle cannot be placed at the top level, because the
verify walk corrects every single-bit word and its write-back takes only one armed flip, so
the tree lanes' merging rule is left to their unit test.

The model counts the reads of a verify walk when the host sees VERIFY_DONE. A walk that a
WRITE or another reader's uncorrectable word ends is taken to have read no word in error by
then, so the tests make that access right after VERIFY, long before the walk reaches a word in
error.

2.4 Gate-level simulation
-------------------------

make gls (outside CI) simulates the netlist that make synth writes for the reduced
configuration (4 lanes, 256 instruments). It takes the netlist of an earlier make synth at
that size from build/gls and runs the synthesis when there is none. A netlist older than
the RTL is used with a warning. Two runs are made, as the following table gives.

+---------------------------+-----------------------------------------------------------------+
| Run                       | Check                                                           |
+===========================+=================================================================+
| test_basic in Verilator   | The testbench, stimulus, expected records and seed of the       |
|                           | reduced test_basic, with the netlist in place of the RTL and    |
|                           | every flop starting from random state                           |
+---------------------------+-----------------------------------------------------------------+
| Reset from unknown state  | tb_gls_reset in dv/gls. Every flop starts unknown and the       |
| in Icarus                 | clock runs for 4 cycles before rst_ni is asserted for 16. From  |
|                           | the third cycle of reset to 1,000 cycles after its release,     |
|                           | s_axis_tready_o, m_axis_tvalid_o, m_axis_tlast_o, every         |
|                           | AXI4-Lite valid and ready and irq_o must be 0 or 1, and so must |
|                           | the payload that a valid qualifies. A read of ID must then      |
|                           | return 0x53474244.                                              |
+---------------------------+-----------------------------------------------------------------+

The netlist keeps the module of every unit instance, and its standard cells are modelled
from their Liberty functions by dv/gls/cell_models.py at run time, so no flattening step is
needed. Icarus takes every cell as a user-defined primitive, with one table for each cell
type, and the netlist is rewritten with the cells connected by position. A row of a table
gives a known output only where every 0 and 1 in place of its unknown inputs gives that
output, so an unknown value is kept exactly as far as the cell's function carries it. The
flop tables follow the Liberty clear and preset and load only a value that the flop already
holds on a clock edge to or from unknown. Verilator would expand a table in every instance,
so it takes the combinational cells as assignments of their functions and writes each flop
in place as a register and its always block. These flops follow the Liberty function in two
states, because Verilator has no unknown value. The macros keep their instances and use the
models in rtl/common/asap7, since the platform's own models merge a write into the old word
by OR and give the register files a single port. These models fill each array with random
bits at time zero, as a RAM holds at power-up, while the flops start unknown. The testbench
reads no signal inside sgb_top, so it is used unchanged, and a shim in dv/gls gives the
netlist the RTL parameters. The RTL assertions are not in the netlist and are not checked.
The reset check lists the outputs it watched at its end.

Verilator holds a whole design in one process, and on this netlist its front end slowed far
more than in proportion to size. The netlist is therefore split by dv/gls/netlist_blocks.py.
Every instance of the units listed in run_gls.sh (the tree lanes, the evaluation queue, the
feature update, tables, lanes and results, the field extractor, the context manager, the
error manager and the leaf reduction) is verilated and compiled apart into a library with a
wrapper module (--lib-create), in parallel builds. The rest of the netlist is built with the
top-level testbench and linked with the libraries. A wrapper evaluates its block on every
change of an input and on both edges of its clock and reset.

Every step runs under a virtual memory limit and reports its time and peak memory. make
gls-part runs one unit's module tree alone in both simulators, idle after a reset, to
measure the steps at a size that fits beside other jobs. The measured figures of the last
run are given with the measured results of the block (Sutherlin-GBDT, Measured results).

2.5 Unit tests
--------------

Each folder of dv/unit holds the testbench of one unit test, tb_NAME, with its file list. Where
the folder also holds gen.py, that script writes the stimulus and the expected values from a
Python model of the unit before the build. The other testbenches compare the design with models
inside the testbench. make test runs every unit test on its seed in dv/unit/seeds.txt, and make
test-unit UNITS=name runs the ones named. The unit tests are given in the following table.

+-------------+----------------------------------------------+----------------------------------------+
| Unit test   | Design under test                            | Expected values                        |
+=============+==============================================+========================================+
| buffer      | sgb_ingress_buffer: stalls, overruns and     | gen.py                                 |
|             | injected errors                              |                                        |
+-------------+----------------------------------------------+----------------------------------------+
| common      | SECDED encoder and decoder, sgb_fifo, RAM    | models in the testbench                |
|             | wrappers against their macro tiling, error   |                                        |
|             | injection and sgb_scrub_walker               |                                        |
+-------------+----------------------------------------------+----------------------------------------+
| context     | sgb_context_mgr                              | gen.py                                 |
+-------------+----------------------------------------------+----------------------------------------+
| decision    | sgb_decision with sgb_output_fifo, under a   | gen.py, with SoftFloat                 |
|             | stalled and a random sink, with scores of    |                                        |
|             | slots that lost a word and suppressions at   |                                        |
|             | issue from the tree array                    |                                        |
+-------------+----------------------------------------------+----------------------------------------+
| error_mgr   | sgb_error_mgr: fault sources, the fault      | a queue model in the testbench         |
|             | queue and its register port, and the faults  |                                        |
|             | of corrected entries, at a full queue too    |                                        |
+-------------+----------------------------------------------+----------------------------------------+
| extractor   | sgb_field_extractor                          | gen.py, with SoftFloat                 |
+-------------+----------------------------------------------+----------------------------------------+
| feature     | sgb_feature_unit                             | gen.py, with SoftFloat                 |
+-------------+----------------------------------------------+----------------------------------------+
| fp          | sgb_fp_add, sgb_fp_mul_bf16,                 | gen.py, with SoftFloat                 |
|             | sgb_fp_fma_bf16, sgb_fp_from_fixed and       |                                        |
|             | sgb_fp_lt_total                              |                                        |
+-------------+----------------------------------------------+----------------------------------------+
| framer      | sgb_msg_framer                               | gen.py, a packet-level model           |
+-------------+----------------------------------------------+----------------------------------------+
| ingress     | sgb_ingress_parser, sgb_ingress_buffer and   | gen.py, with scapy and the parser and  |
|             | sgb_msg_framer chained as in sgb_top         | framer models                          |
+-------------+----------------------------------------------+----------------------------------------+
| model_store | sgb_model_store with models of the node and  | gen.py (images and their CRC-32)       |
|             | leaf banks                                   |                                        |
+-------------+----------------------------------------------+----------------------------------------+
| parser      | sgb_ingress_parser, including corrected      | gen.py, with scapy                     |
|             | filter words whose write-back waits for a    |                                        |
|             | host write of another word                   |                                        |
+-------------+----------------------------------------------+----------------------------------------+
| reduce      | sgb_leaf_reduce at 16 and 4 lanes            | gen.py, with SoftFloat                 |
+-------------+----------------------------------------------+----------------------------------------+
| regfile     | sgb_regfile behind an AXI4-Lite host         | client models in the testbench         |
+-------------+----------------------------------------------+----------------------------------------+
| tree_lane   | sgb_tree_array at 16 and 4 lanes, with a     | gen.py, with SoftFloat                 |
|             | model of the leaf unit's token FIFO that     |                                        |
|             | frees tokens at a random pace or not at all  |                                        |
+-------------+----------------------------------------------+----------------------------------------+

The testbenches share the files in dv/unit itself. tb_reg_bus.svh is the host of the register
bus. It presents each request at a falling edge and holds it until the rising edge that ends
the one-cycle ready, as the register file does. tb_reg_checks.svh adds checked writes, reads
and polls, tb_check.svh the error count, watchdog and verdict, and tb_unit_pkg.sv the byte
mask of a beat.

The framer unit test ends with three directed cases in which gap declarations queue behind
faults of the framer (cover property declare_queued of sgb_msg_tracker). In each case the last
beat of a packet is empty, so that its packet-end token is the only item of the beat, and the
first beat of the next packet, with PARTITION 16 or more, is processed in the cycle after the
token. The first case declares two gaps two cycles apart behind the gapped commit of one
packet and the FORMAT fault of the next, the second three gaps in consecutive cycles behind
the same two faults, and the third two gaps in consecutive cycles behind the FORMAT fault
alone. The test checks every GAP
fault against the model, with the declared gaps in their order, and GAPS, E[p], SYNCED[p] and
EPOCH[p] of each partition concerned, after the case and again after one in-order packet of
each of those partitions, whose items must not be gapped.

These cases are tested at the unit because their port timing cannot be arranged from the top
level. The context manager sends declarations at least two cycles apart, so two of them queue
only behind two fault cycles of the framer in a row. The second of these is always the first
beat of a packet, which must already wait in the ingress buffer when the token of the packet
before it leaves. The cycle in which a declaration reaches the framer also depends on the
latency of the field extractor, feature unit and context manager, which the Sutherlin-GBDT
Interface Specification leaves free.

The tree_lane unit test sends a burst of 19 packet-end tokens behind one evaluation, then a
second evaluation and one more token, while its model of the leaf unit frees no token. Exactly
16 tokens must leave, the rest and the second evaluation must wait, and once tokens are freed
again all 20 tokens and both evaluations must leave in order, with no more than 16 tokens held
by the model at any time.

The register file unit test lets a HOST_READ wait 40 cycles before its client takes it, as a
packet in the framer makes it wait, and writes COMMAND_ARG in that time. The operation must
carry the argument of its command write. The feature unit test sends a message whose state
version is unreadable, with a single flip in one FEATURE word. The message must read the word,
enter its ECC_CORRECTED fault with its PACKET_ID and count it once, while it makes no request,
counts EVAL_SUPPRESSED and writes its version back unchanged.

The extractor and feature unit tests end with host writes swept across a scrub read. In each
trial one bit of a TYPE, FIELD or FEATURE word is flipped, the scrub runs with SCRUB_INTERVAL
at 8, and the host writes a new value to the word from three cycles before to three cycles
after the cycle in which the scrub is due to read it. The cycle of a scrub read is not visible
at the ports, so the testbench takes the cycles of the scrub read and of the host write from
inside the tables (for a FIELD word, the row reads of both). The word must read back with the
host value, and the corrected count and an ECC_CORRECTED fault without a packet must show the
flip exactly when the scrub read came first. TYPE words 5 and 12, FIELD words 55 and 224 (field
7 of type 3 and field 0 of type 14) and FEATURE words 19 and 50 are swept, and every array must
show trials on both sides of the scrub read and one in an adjacent cycle. In the feature unit
the UPDATE scrub runs on the same interval, and its check holds a host access in the cycle
after an UPDATE scrub read. The trials of word 50 therefore start with a host read that puts
the FEATURE scrub two cycles behind the UPDATE scrub, so that a host write can also be taken in
the cycle after the scrub read.

These trials were run against three faults planted by hand in a copy of the RTL, each of which
lets a scrub correction land over a host write of the word. A TYPE write-back moved to the
cycle after its read failed the trials at +1, a FIELD scrub that reads a row during the host
write of the row without taking the written row failed them at -1 and 0, and a FEATURE
write-back moved to the cycle after its read failed the trial of word 50 at +1. Each of these
faults changes more than one line, so none is a row of the mutant table.

2.6 Mutants
-----------

dv/mutants/mutants.tsv holds 41 one-line faults of the RTL. Rows M01 to M30 were drawn by
dv/mutants/draw.py, 16 in control logic and 14 in data, one to three per unit, and rows M31 to
M41 were chosen for the paths named in section 6. Each row gives the unit, the kind, the file and line, the
old and the new text, and the unit test that must catch the fault. draw.py took each fault
from a fixed list of operators, and later draws only add rows. make mutants
applies each fault to a copy of the repository and runs its test, which must fail. make
mutants-ci runs the rows of the units listed in dv/mutants/ci_units.txt, which at present are
all of them. Two rows change no behaviour (M06 and M12). dv/mutants/survivors.tsv records
them, and dv/mutants/equiv.sh proves each equivalent in place of the test. M09 is waived and
counted without a run (Sutherlin-GBDT Known Issues, K42). At most two rows may be waived.

3. Cover Points
===============

3.1 Model cover points
----------------------

The reference model counts the events in the following table and writes them to cover.txt.
Each cover point must be hit by at least one test of the list.

+--------------------------------------+------------------------------------------+----------------------------------+
| Cover point                          | Event                                    | Tests                            |
+======================================+==========================================+==================================+
| frame_drop_<reason>                  | a frame dropped for each of the nine     | test_drop_reasons                |
|                                      | reasons                                  |                                  |
+--------------------------------------+------------------------------------------+----------------------------------+
| frame_vlan_packet                    | an accepted frame with an 802.1Q tag     | test_vlan_untagged, random       |
+--------------------------------------+------------------------------------------+----------------------------------+
| frame_burst                          | a packet sent at one beat per cycle      | test_aba_min_spacing, random     |
+--------------------------------------+------------------------------------------+----------------------------------+
| frame_padding_after_total_length     | bytes after the IPv4 total length        | test_long_frame_drop             |
+--------------------------------------+------------------------------------------+----------------------------------+
| packet_heartbeat                     | a packet with no message                 | test_duplicates                  |
+--------------------------------------+------------------------------------------+----------------------------------+
| sequence_gap, sequence_reset_flag    | a gap, a restart                         | test_gap_snapshot                |
+--------------------------------------+------------------------------------------+----------------------------------+
| sequence_duplicate,                  | whole and partial duplicates             | test_duplicates, random          |
| sequence_partial_duplicate           |                                          |                                  |
+--------------------------------------+------------------------------------------+----------------------------------+
| sequence_wrap                        | S + N passes 2^64                        | test_duplicates                  |
+--------------------------------------+------------------------------------------+----------------------------------+
| abort_tuser, abort_format_error,     | each abort cause                         | test_drop_reasons,               |
| abort_length_error,                  |                                          | test_program_table_double_error  |
| abort_corrupt_table                  |                                          |                                  |
+--------------------------------------+------------------------------------------+----------------------------------+
| abort_discards_updates               | an aborting packet had modified an       | test_two_msgs_failing_frame      |
|                                      | instrument                               |                                  |
+--------------------------------------+------------------------------------------+----------------------------------+
| handover_in_last_beat,               | the handover byte in the frame's last    | test_marker_last_beat_tuser      |
| handover_in_last_beat_with_tuser     | beat, with and without tuser             |                                  |
+--------------------------------------+------------------------------------------+----------------------------------+
| message_start_lane_0 to _7           | a message starting in each byte lane     | test_vlan_untagged, random       |
+--------------------------------------+------------------------------------------+----------------------------------+
| message_unknown_type,                | each skip reason                         | test_drop_reasons, random        |
| message_unknown_symbol,              |                                          |                                  |
| message_partition_mismatch,          |                                          |                                  |
| message_handover_beyond_length       |                                          |                                  |
+--------------------------------------+------------------------------------------+----------------------------------+
| message_header_past_payload          | a message header that the end of the     | test_format_fault_index          |
|                                      | payload cuts                             |                                  |
+--------------------------------------+------------------------------------------+----------------------------------+
| instrument_back_to_back,             | A, A and A, B, A and A, B, C, A inside   | test_aba_min_spacing,            |
| instrument_return_after_1,           | one packet                               | test_abca_min_spacing            |
| instrument_return_after_2_or_more    |                                          |                                  |
+--------------------------------------+------------------------------------------+----------------------------------+
| message_stale_instrument             | a message of a stale instrument          | test_gap_snapshot                |
+--------------------------------------+------------------------------------------+----------------------------------+
| message_snapshot,                    | a snapshot in an ordinary and in a       | test_gap_snapshot                |
| message_snapshot_in_gapped_packet    | gapped packet                            |                                  |
+--------------------------------------+------------------------------------------+----------------------------------+
| update_op_1 to _4,                   | each update operation, and one from a    | every test                       |
| update_from_missing                  | missing word                             |                                  |
+--------------------------------------+------------------------------------------+----------------------------------+
| feature_imbalance_missing            | an imbalance whose sum is zero,          | test_edge_update_values, whose   |
|                                      | subnormal, infinite or NaN               | trees read it, and               |
|                                      |                                          | test_thresholds_special_values   |
+--------------------------------------+------------------------------------------+----------------------------------+
| score_flag_inexact, _overflow,       | each score flag that an addition can     | test_thresholds_special_values   |
| _invalid, score_infinite, score_nan  | raise                                    |                                  |
+--------------------------------------+------------------------------------------+----------------------------------+
| threshold_nan                        | a NaN decision threshold                 | test_thresholds_special_values   |
+--------------------------------------+------------------------------------------+----------------------------------+
| signal_high, signal_low              | a signal on each side                    | every test with signals          |
+--------------------------------------+------------------------------------------+----------------------------------+
| signal_dropped_first,                | a first and a later signal of a packet   | test_sink_stall_failing_packet   |
| signal_dropped_later,                | dropped, and the DROPPED bit on the next |                                  |
| record_dropped_flag                  | record                                   |                                  |
+--------------------------------------+------------------------------------------+----------------------------------+
| record_confirm, record_retract       | each closing record                      | every test with signals          |
+--------------------------------------+------------------------------------------+----------------------------------+
| evaluation_suppressed_slot,          | an evaluation suppressed for an unusable | test_model_write_during_verify,  |
| evaluation_suppressed_table          | slot and for a corrupt table             | test_program_table_double_error  |
+--------------------------------------+------------------------------------------+----------------------------------+
| model_swap, model_activate_refused,  | slot changes and refusals, a write       | model store tests                |
| model_write_during_verify,           | during a verify, a retired slot          |                                  |
| model_slot_retired                   |                                          |                                  |
+--------------------------------------+------------------------------------------+----------------------------------+
| model_read_active,                   | a READ of each slot, and one that finds  | test_model_read                  |
| model_read_inactive,                 | an uncorrectable word                    |                                  |
| model_read_uncorrectable             |                                          |                                  |
+--------------------------------------+------------------------------------------+----------------------------------+
| model_read_ends_verify               | a READ that finds an uncorrectable word  | test_err_pending_slot_error      |
|                                      | of the slot under a verify walk          |                                  |
+--------------------------------------+------------------------------------------+----------------------------------+
| model_word_after_swap                | an evaluation that finds an              | test_err_slot_word_after_swap    |
|                                      | uncorrectable word in the slot a swap    |                                  |
|                                      | has just made inactive                   |                                  |
+--------------------------------------+------------------------------------------+----------------------------------+
| model_write_uncorrectable_node,      | a WRITE of one node or leaf into a pair  | test_err_model_write             |
| model_write_uncorrectable_leaf       | word that holds an uncorrectable error   |                                  |
+--------------------------------------+------------------------------------------+----------------------------------+
| host_clear, host_read,               | host state operations, a clear of a      | test_gap_host_clear, every test  |
| host_clear_of_stale_instrument       | stale instrument                         |                                  |
+--------------------------------------+------------------------------------------+----------------------------------+
| ecc_uncorrectable_array_<a>,         | an uncorrectable and a correctable word  | the error tests of section 2.3   |
| ecc_corrected_array_<a>              | found in array a                         |                                  |
+--------------------------------------+------------------------------------------+----------------------------------+
| ecc_corrected_array_0                | a correctable FILTER word                | test_random_1 to test_random_3,  |
|                                      |                                          | test_random_5, test_random_7 to  |
|                                      |                                          | test_random_10                   |
+--------------------------------------+------------------------------------------+----------------------------------+
| ecc_corrected_array_2                | a correctable TYPE word                  | test_err_inject_writeback        |
+--------------------------------------+------------------------------------------+----------------------------------+
| ecc_corrected_array_7                | a correctable UPDATE word                | test_err_update_corrected        |
+--------------------------------------+------------------------------------------+----------------------------------+
| ecc_corrected_array_14               | a correctable FAULT_QUEUE word           | test_err_fault_queue_corrected   |
+--------------------------------------+------------------------------------------+----------------------------------+
| ecc_several_in_one_cycle             | several ECC events of one unit in one    | test_err_same_cycle              |
|                                      | read                                     |                                  |
+--------------------------------------+------------------------------------------+----------------------------------+
| scrub_read_array_3                   | a scrub read of a FIELD word that the    | test_err_inject_writeback        |
|                                      | model follows                            |                                  |
+--------------------------------------+------------------------------------------+----------------------------------+
| scrub_read_array_0, 2, 4, 5, 7, 8,   | a scrub read that the model follows of a | test_scrub_writeback_readers,    |
| 10, 11, 12,                          | FILTER, TYPE, SYMBOL, STATE, UPDATE,     | test_scrub_lane_writebacks,      |
| scrub_retires_active_slot            | FEATURE, NODE, LEAF and THRESHOLD word,  | test_scrub_uncorrectable_words   |
|                                      | and an uncorrectable node word of the    |                                  |
|                                      | active slot found by the scrub           |                                  |
+--------------------------------------+------------------------------------------+----------------------------------+
| abort_corrupt_table_gap,             | a table-corrupt abort declares a gap, in | test_err_program_tables          |
| abort_corrupt_table_gapped           | an ordinary and in a gapped packet       |                                  |
+--------------------------------------+------------------------------------------+----------------------------------+
| abort_buffer_ecc,                    | each uncorrectable action with a state   | test_err_ingress_buf,            |
| state_row_uncorrectable,             | or sequence effect                       | test_err_state_row,              |
| map_word_lost,                       |                                          | test_err_map,                    |
| threshold_pair_uncorrectable         |                                          | test_err_threshold               |
+--------------------------------------+------------------------------------------+----------------------------------+
| inject_beyond_codeword,              | an armed flip with every position, or    | test_err_flip_past_codeword      |
| inject_double_one_beyond_codeword    | one of two, beyond the codeword          |                                  |
+--------------------------------------+------------------------------------------+----------------------------------+
| evaluation_writeback_node,           | an evaluation corrects an active-slot    | test_err_eval_writeback_flip     |
| evaluation_writeback_leaf,           | node and leaf word, and its write-back   |                                  |
| evaluation_writeback_flip_node,      | takes an armed flip                      |                                  |
| evaluation_writeback_flip_leaf       |                                          |                                  |
+--------------------------------------+------------------------------------------+----------------------------------+
| map_rewrite_empty,                   | a lost MAP word rewritten empty, a scrub | test_err_map_rewrite_flip,       |
| scrub_read_array_15,                 | read of a MAP word that the model        | test_err_map_scrub_flip          |
| scrub_map_damaged                    | follows, and an uncorrectable MAP word   |                                  |
|                                      | rewritten as damaged by the scrub        |                                  |
+--------------------------------------+------------------------------------------+----------------------------------+
| host_clear_scb_uncorrectable,        | the version of a HOST_CLEAR takes an     | test_err_host_clear_scb,         |
| host_clear_scb_corrected,            | armed flip, and a HOST_READ leaves it    | test_err_host_read_scb           |
| host_read_scb_flip_stays_armed,      | armed, and a later lookup in the packet  |                                  |
| scb_lookup_uncorrectable             | finds the retired version uncorrectable  |                                  |
+--------------------------------------+------------------------------------------+----------------------------------+
| scb_flip_at_packet_end,              | the version written at the packet end    | test_last_context_packet_end     |
| scb_flipped_entry_rewritten          | takes an armed SCB flip, and a later     |                                  |
|                                      | version of the same instrument replaces  |                                  |
|                                      | a flipped entry                          |                                  |
+--------------------------------------+------------------------------------------+----------------------------------+
| scb_lookup_at_bound,                 | a lookup with exactly two lookups after  | test_version_in_flight           |
| scb_lookup_corrected,                | the flipped version reads it and         |                                  |
| scb_flip_behind_active_context       | corrects a single flip, and the active   |                                  |
|                                      | context serves a message with only       |                                  |
|                                      | skipped lookups after the flipped        |                                  |
|                                      | version                                  |                                  |
+--------------------------------------+------------------------------------------+----------------------------------+
| scb_lookup_meets_drain               | the first lookup of an instrument in a   | test_lookup_meets_drain          |
|                                      | packet can read the previous packet's    |                                  |
|                                      | flipped entry of it before the commit    |                                  |
|                                      | drain                                    |                                  |
+--------------------------------------+------------------------------------------+----------------------------------+
| drain_rewrites_lost_instrument       | the commit drain writes a row twice, the | test_err_map,                    |
|                                      | second time for a version opened on a    | test_err_map_rewrite_flip        |
|                                      | lost MAP word                            |                                  |
+--------------------------------------+------------------------------------------+----------------------------------+
| map_error_first_lookup,              | a MAP word in error found by the first   | test_err_map_first_lookup        |
| host_lookup_map_error                | lookup of a packet and by a host         |                                  |
|                                      | operation                                |                                  |
+--------------------------------------+------------------------------------------+----------------------------------+
| fault_queue_overflow                 | a fault dropped for a full queue         | test_err_overflow                |
+--------------------------------------+------------------------------------------+----------------------------------+
| sink_stalled_traffic                 | traffic with the sink held off           | test_sink_stall_failing_packet   |
+--------------------------------------+------------------------------------------+----------------------------------+
| reset_mid_traffic, reset_probe_held  | each reset variant                       | test_reset_mid_traffic           |
+--------------------------------------+------------------------------------------+----------------------------------+
| reset_first_cycle_beat               | input beats from the first cycle after   | test_reset_first_cycle           |
|                                      | the internal reset ends                  |                                  |
+--------------------------------------+------------------------------------------+----------------------------------+
| host_read_state_row_uncorrectable,   | a HOST_READ of an uncorrectable and of a | test_err_state_host_read         |
| host_read_poisoned_row,              | poisoned STATE row, and a HOST_CLEAR of  |                                  |
| host_clear_state_row_uncorrectable   | an uncorrectable one                     |                                  |
+--------------------------------------+------------------------------------------+----------------------------------+

The score flags underflow and infinite cannot be raised by an addition of FP32 values, so
score_flag_underflow and score_flag_infinite are the only optional points. The random tests
arm their correctable FILTER words between batches with the scrub running, so they report
ECC_CORRECTED[0] rather than check it (section 4).

3.2 Port cover points
---------------------

tb_top carries the SystemVerilog cover properties in the following table, which the
coverage run reads from the coverage data file.

+----------------------------+---------------------------------------------------------------------+
| Cover property             | Event                                                               |
+============================+=====================================================================+
| cp_tuser_last_beat         | tuser on a last beat                                                |
+----------------------------+---------------------------------------------------------------------+
| cp_partial_last_beat       | a last beat with fewer than 8 bytes                                 |
+----------------------------+---------------------------------------------------------------------+
| cp_input_burst             | 8 input beats in consecutive cycles                                 |
+----------------------------+---------------------------------------------------------------------+
| cp_record_stalled          | a record beat held by backpressure                                  |
+----------------------------+---------------------------------------------------------------------+
| cp_record_dropped_flag     | a record sent with DROPPED set                                      |
+----------------------------+---------------------------------------------------------------------+
| cp_record_retract          | a retract record sent                                               |
+----------------------------+---------------------------------------------------------------------+
| cp_records_back_to_back    | a record starting in the cycle after the previous one ended         |
+----------------------------+---------------------------------------------------------------------+
| cp_interrupt               | irq_o asserted                                                      |
+----------------------------+---------------------------------------------------------------------+
| cp_write_and_read_together | an AXI4-Lite write and read presented in the same cycle             |
+----------------------------+---------------------------------------------------------------------+

3.3 Code coverage
-----------------

``make coverage`` builds every unit testbench and the three top-level configurations again with
Verilator line coverage and cover properties (--coverage-line and --coverage-user), runs every
test of section 2.1 and every unit test on its recorded seed, and merges the coverage.dat files
of all runs with verilator_coverage. Verilator gives every block of statements a line point and
every arm of an if or case statement a branch point. Concurrent assertions and cover properties
have no line or branch points. A point is counted once for its source line, over all instances
and configurations, and is hit when any of them reaches it. Only the files under rtl/ are
counted, and the goal is 90% of the line points and 90% of the branch points that are not
excluded.

The model cover points of section 3.1 are read from cover.txt of every top-level test, and
the port cover properties of section 3.2 from the merged coverage data. The list that the
target checks is dv/coverage/cover_points.txt, which writes out the drop reasons, byte lanes
and arrays of section 3.1 one by one. A cover point that the model counts but that no test can
reach is listed there as optional. The report gives the hits of the optional points too, and
notes an optional point that a test hits, so that it can be made required.

Some cover properties of the RTL guard logic that the port-level tests reach only with exact
timing. The ones in the following table are goals as well, each listed in cover_points.txt
as ``rtl MODULE PROPERTY``. Their hits are summed over every instance of the module in every
unit and top-level test. A listed property that the merged data does not hold, for example
after a rename, fails the target in the same way as one that no test hits.

+--------------------+--------------------------------+----------------------------------------+-------------------------+
| Module             | Cover property                 | Event                                  | Test                    |
+====================+================================+========================================+=========================+
| sgb_ingress_filter | write_back_waits               | the write-back of a corrected word     | parser unit test        |
|                    |                                | waits, because a host write of another |                         |
|                    |                                | word takes the write port in the same  |                         |
|                    |                                | cycle                                  |                         |
+--------------------+--------------------------------+----------------------------------------+-------------------------+
| sgb_msg_tracker    | declare_queued                 | a second gap declaration arrives while | framer unit test        |
|                    |                                | the first still waits behind a framer  |                         |
|                    |                                | fault                                  |                         |
+--------------------+--------------------------------+----------------------------------------+-------------------------+
| sgb_tree_array     | token_waits_for_credit         | a packet-end token could leave the     | tree_lane unit test,    |
|                    |                                | evaluation queue but waits, because 16 | test_token_credit_limit |
|                    |                                | tokens are out in the leaf unit        |                         |
+--------------------+--------------------------------+----------------------------------------+-------------------------+
| sgb_field_tables   | c_type_write_before_scrub      | the TYPE scrub reads a word in the     | extractor unit test     |
|                    |                                | cycle after a host write replaced its  |                         |
|                    |                                | correctable content                    |                         |
+--------------------+--------------------------------+----------------------------------------+-------------------------+
| sgb_field_tables   | c_field_write_meets_write_back | a host write of a FIELD word reads its | extractor unit test     |
|                    |                                | row in the cycle in which the scrub    |                         |
|                    |                                | writes the corrected word back, and    |                         |
|                    |                                | merges into the forwarded row          |                         |
+--------------------+--------------------------------+----------------------------------------+-------------------------+
| sgb_feature_tables | feature_write_before_scrub     | the FEATURE scrub reads a word in the  | feature unit test       |
|                    |                                | cycle after a host write replaced its  |                         |
|                    |                                | correctable content                    |                         |
+--------------------+--------------------------------+----------------------------------------+-------------------------+

The filter reads all 32 words in the cycle of a frame's lookup, which takes beat 5 of the
frame (bytes 40 to 47), and writes back one corrected word per cycle, the lowest first. The
write-back waits when a host write of another FILTER word is performed in the lookup cycle, or
in any of the next k - 1 cycles when the lookup found k correctable words. The parser unit test
places the host write in the lookup cycle after one and after two correctable words, and in the
next cycle after two. At the ports of sgb_top a FILTER write is performed two cycles after its
later AW or W handshake when no other host access is under way, so the handshake must be
taken two clock edges before beat 5 of the frame, or with k correctable words up to k - 1
edges later than that. The register path is not part of the Interface Specification, so a
top-level test can only sweep the write across the beats of the frame.

The target fails in the cases in the following table. A test listed in the Sutherlin-GBDT
Known Issues stays a known failure, as in ``make test``, and its missing data is reported but
does not fail the target.

+-------------------------------------------------------------------------------------------+
| Failing case                                                                              |
+===========================================================================================+
| The line or the branch points of rtl/ below 90%                                           |
+-------------------------------------------------------------------------------------------+
| A listed cover point that no test hits, or a hit one that the list does not hold          |
+-------------------------------------------------------------------------------------------+
| A listed RTL cover property that no test hits or that the merged data does not hold       |
+-------------------------------------------------------------------------------------------+
| A test that fails or crashes                                                              |
+-------------------------------------------------------------------------------------------+
| A test without its coverage.dat, or a top-level test without its cover.txt                |
+-------------------------------------------------------------------------------------------+
| A line of a data file, cover.txt, the exclusions or the cover point list that cannot be   |
| read, an exclusion without a reason, and an exclusion that matches no point               |
+-------------------------------------------------------------------------------------------+

The report is written to build/coverage/report.txt. It gives the points hit per file, the
exclusions, the hits of every cover point with the tests that hit it, and every cover
property of the RTL, with the goals among them marked. The points never hit are listed
in build/coverage/holes.txt, and an annotated copy of every source is written to
build/coverage/annotated.

Exclusions are kept in dv/coverage/exclusions.txt. A row names a file, a piece of source text
and the reason, and it excludes every point that starts on a line of that file containing
the text. A text that opens a function or an ```ifndef`` block excludes the whole block. The
rows fall into the groups in the following table.

+----------------------------------------------+--------------------------------------------+--------+
| Group                                        | Files                                      | Points |
+==============================================+============================================+========+
| Constant functions that size or fill         | sgb_secded_enc, sgb_secded_dec,            |     13 |
| localparams at elaboration                   | sgb_tree_level                             |        |
+----------------------------------------------+--------------------------------------------+--------+
| Simulation-only code under ```ifndef         | sgb_secded_enc, sgb_secded_dec, sgb_crc32, |     33 |
| SYNTHESIS`` (assertion helpers and the       | sgb_context_ring, sgb_tree_array,          |        |
| random start content of the RAM models)      | sgb_decision, sgb_leaf_reduce,             |        |
|                                              | sgb_ram_1rw, sgb_ram_1r1w                  |        |
+----------------------------------------------+--------------------------------------------+--------+
| Default arms for state encodings that are    | sgb_context_drain, sgb_context_lookup      |      2 |
| never assigned                               |                                            |        |
+----------------------------------------------+--------------------------------------------+--------+

3.4 Coverage results
--------------------

The last run of ``make coverage``, in ``.ci/run`` on a clean clone at revision 6f4b671, merged
the data of 239 simulations: the 224 top-level runs and the 15 unit tests, all of which
passed. It measured the figures in the following table. Its report failed on ten model cover
points that were hit but missing from the list, which the next revision adds, and the report
of that revision over the same data passed.

+-----------------------------------+------------+--------+---------+
| Measure                           | Points hit | Points | Result  |
+===================================+============+========+=========+
| Line points                       |        927 |    928 |  99.9%  |
+-----------------------------------+------------+--------+---------+
| Branch points                     |      1,465 |  1,474 |  99.4%  |
+-----------------------------------+------------+--------+---------+
| Line points before exclusions     |        945 |    962 |  98.2%  |
+-----------------------------------+------------+--------+---------+
| Branch points before exclusions   |      1,478 |  1,490 |  99.2%  |
+-----------------------------------+------------+--------+---------+
| Cover points of sections 3.1, 3.2 |        174 |    174 | all hit |
| and the RTL goals of section 3.3  |            |        |         |
+-----------------------------------+------------+--------+---------+

The 10 points not hit are listed in holes.txt. The list of cover points holds 176 points, of
which the two optional ones were not hit. Of the RTL goals, write_back_waits was hit 7 times
(the parser unit test and test_edge_filter_writes_meet), declare_queued 5 times (the framer
unit test), token_waits_for_credit 205 times (the tree_lane unit test), c_type_write_before_scrub
4 times, c_field_write_meets_write_back 2 times (both the extractor unit test) and
feature_write_before_scrub 3 times (the feature unit test). The run took 74 minutes on an
8-core machine with four jobs, beside a layout of eight threads.

4. Limits
=========

The top-level tests do not fix the outcome of the cases in the following table, because it
depends on internal timing that the specification leaves free. The table gives how each case
is checked instead.

+------------------------------------------+-------------------------------------------------------+
| Case                                     | Reason and check                                      |
+==========================================+=======================================================+
| Which packet an ingress buffer overrun   | No rate within the specification fills the buffer, so |
| hits                                     | the random tests and test_cross_flow_fault_entries    |
|                                          | overrun it above line rate with frames that the model |
|                                          | does not follow. They check only that PKT_OVERRUN     |
|                                          | counts (test_cross_flow_fault_entries also the code   |
|                                          | and array of the oldest fault entry) and reset the    |
|                                          | block before the model is needed again.               |
+------------------------------------------+-------------------------------------------------------+
| Which evaluation finds the evaluation    | Whether the queue is full depends on issue timing.    |
| queue full                               | The model delays each frame until the tree issue has  |
|                                          | caught up with the evaluations of the frames before   |
|                                          | it, and the random tests keep evaluating messages at  |
|                                          | least 32 bytes apart (128 bytes in the reduced        |
|                                          | configuration), so these tests expect EVAL_DROPPED to |
|                                          | be 0. test_latency_16b_frames matches its records as  |
|                                          | a subsequence and checks EVAL_DROPPED against the     |
|                                          | signals missing. test_cross_flow_fault_entries fills  |
|                                          | the queue with evaluations that never signal,         |
|                                          | compares only the oldest fault entry and reports      |
|                                          | EVAL_DROPPED. The scrub tests, which the model does   |
|                                          | not follow, report it too.                            |
+------------------------------------------+-------------------------------------------------------+
| Whether an evaluation reads a node or    | The model takes every evaluation of a packet before   |
| leaf word before or after a swap at the  | the next frame start. test_err_node lets the          |
| next frame start                         | evaluation end long before the swap.                  |
|                                          | test_err_slot_word_after_swap queues the evaluation   |
|                                          | behind three others, so that it is issued to the      |
|                                          | trees after the next frame has started, and names it  |
|                                          | to the model (reads_after_swap of the frame), which   |
|                                          | then takes the swap first.                            |
+------------------------------------------+-------------------------------------------------------+
| When a WRITE or VERIFY of the slot that  | The command is refused until the last evaluation of   |
| a swap has just made inactive is         | the packet before the swap has left the tree array,   |
| accepted                                 | which depends on pipeline timing.                     |
|                                          | test_model_write_after_swap and                       |
|                                          | test_model_verify_after_swap repeat it until it gets  |
|                                          | OKAY and require only that the first attempt is       |
|                                          | refused, since the packet's last message arrived a    |
|                                          | few cycles earlier. The model applies the command     |
|                                          | once, and the records and counters do not depend on   |
|                                          | when.                                                 |
+------------------------------------------+-------------------------------------------------------+
| The side of a host operation that a      | The Interface Specification, section 8.5, orders an   |
| packet still arriving at the command     | operation only against the packets framed when the    |
| falls on                                 | command is written and those that start after BUSY    |
|                                          | falls. The tests place an operation 1,000 cycles or   |
|                                          | more after the last beat of the packet before it,     |
|                                          | behind a packet that is framed while its state is     |
|                                          | still being written                                   |
|                                          | (test_cross_host_ops_during_drain, 60 to 200 cycles   |
|                                          | after its last beat), among packets of another        |
|                                          | instrument (test_gap_host_clear and the random        |
|                                          | tests), or in a failing packet whose instrument never |
|                                          | signals (test_cross_host_ops_failing_packet). An      |
|                                          | operation on an instrument of a packet that is still  |
|                                          | arriving is left to the context unit test             |
|                                          | and the Murphi models.                                |
+------------------------------------------+-------------------------------------------------------+
| Fault entries and ECC counts of the      | The random tests leave the scrub running, so whether  |
| correctable words that the random tests  | the scrub or the traffic finds such a word first, and |
| inject                                   | with it the PACKET_ID of its fault, depends on scrub  |
|                                          | timing. They check that ECC_UNCORRECTABLE of every    |
|                                          | scrubbed array is 0, report ECC_CORRECTED and read no |
|                                          | fault entry.                                          |
+------------------------------------------+-------------------------------------------------------+
| The FIELD or UPDATE word that takes a    | The type initialized when the arming arrives depends  |
| flip armed during initialization         | on the register path, which the specification leaves  |
|                                          | open, so the model refuses such a test. The extractor |
|                                          | unit test arms the flip a fixed number of cycles      |
|                                          | after reset and finds it in FIELD[3][0].              |
+------------------------------------------+-------------------------------------------------------+
| The 4-cycle response bound of the        | test_no_array_access_timing times a selection of      |
| Interface Specification, section 2.5,    | these accesses, one at a time, before and after       |
| for every access answered at once        | INIT_DONE, and test_model_command_timing_in_verify    |
|                                          | times the MODEL_CMD writes among them while a verify  |
|                                          | walk runs. The bound with an access of the other      |
|                                          | direction being performed is checked in the regfile   |
|                                          | unit test with client models that answer in one       |
|                                          | cycle, and the axil proof bounds the responses by 8   |
|                                          | cycles (section 5.2).                                 |
+------------------------------------------+-------------------------------------------------------+


5. Formal Properties
====================

5.1 Harnesses
-------------

make formal runs SymbiYosys on the eleven harnesses in dv/formal and runs the same property
modules in Verilator. A harness is one property module, bound into the
module that it checks, and one .sby file. The property module watches the ports, builds its
own reference state from them in auxiliary registers and writes every property as a single
clocked expression, because the proof front end takes no implication or sequence operator.
Both tools therefore read the same text. The environment that a proof needs is written as
assumptions in the same module. In simulation these assumptions check the stimulus, which a
small random testbench per harness (tb_<harness>_props.sv) drives on a fixed seed, from
random initial state and with resets in mid-traffic. A proof starts in reset and lets rst_ni
change freely after the first cycle.

The fault queue, map, ctx and leaf_token harnesses also carry cover properties (section 5.2),
and make formal runs the cover task of each. A cover task starts in reset and searches for a
trace to every cover property within its depth, and SymbiYosys fails the task when one is not
reached. It proves nothing, so make formal reports it as REACHED with the number of covers and
the depth. Harness names given after the build folder restrict the run to those harnesses (for
example ``bash dv/formal/run.sh build/formal map``). Every proof, cover task and simulation is
a job of its own, and three of them run at a time (FORMAL_JOBS), the longest first.

Order, loss and duplication are checked with a watched entry. A free input of the property
module, left open in the proof, picks any one accepted entry in any cycle. The module counts
the entries ahead of it from the handshakes and checks that the watched entry leaves exactly
when that count reaches zero, carrying its own data. Because the choice is free, the proof
holds for every entry.

The record RAM of the output FIFO and the SCB RAM of the context ring are too large to prove
as built, so their harnesses read a one-word model of sgb_ram_1r1w (sgb_ram_1r1w_tracked.sv)
in its place. It keeps only the word written while its track_i input is high and returns
free data for every other read, so every behaviour of the real RAM is also one of its
behaviours. The output FIFO scripts tie track_i to the cycle in which the watched record is
taken and hand the kept word back to the property module, which states where the watched
record sits at every step. These connections are made with connect after flatten, because
the proof front end takes no hierarchical reference. The Verilator runs use the real RAM.
The k-induction proofs close because the property modules also state the invariants of the
pointers and stages that the induction needs, and these are proved like every other
property.

The fault queue harness replaces each of the 16 queue banks by the one-word model in the same
way. Its script, before prep, sets the track bit of the bank that the watched entry is written
into and hands the 16 kept words back to the property module. The watched codeword is taken
from the error manager's own encoder output and tied to the watched entry by a decoder in the
property module, because a second encoder would leave the solver to show that encoding and
source selection commute, which kept the proof open for more than 10 minutes. The fault queue
property module is also in the top-level testbench's file list, so every top-level test checks
it on the error manager of sgb_top. A gate-level build leaves it unbound, because the netlist
names each module after its instance.

The ctx harness proves the context manager as a whole (lookup, symbol table, map, state RAM,
ring and drain) with its own RAM models, at four instruments, four symbol table words
(SYMTAB_DEPTH) and four ring entries (RING_ENTRIES). Both depths are parameters of
sgb_context_mgr, which every shipped build leaves at 16,384 and 128. At this size
initialization ends four cycles after reset, so a run from reset reaches lookups, commits,
aborts, drains and the ring wrap. The map RAM of four words is kept as built
(sgb_ram_1r1w_small.sv), and the symbol table, state and SCB RAMs return free data
(sgb_ram_1r1w_small.sv and sgb_ram_1rw_free.sv), so a symbol resolves to any slot and no
property reads the words of a version. The decoders of these RAMs are cut, so their error flags
are free too, and the logic that only drives the outputs is removed before the proof. The
properties compare the version that a lookup resolves with a shadow of the watched instrument,
which holds its speculative entry and its youngest committed entry not yet drained, updated
from the allocations, tokens, host clear commits and drain steps. The bounds count the cycles
that a lookup and a drain spend, leaving out the cycles in which a neighbour holds them
(section 5.2). These two harnesses reach the map RAM words and the internal signals of the
units by hierarchical reference, which the present Yosys and Verilator both accept.

The map and ctx property modules are also bound into every top-level test through
dv/tb/files.f, at the shipped sizes. There the environment rules that model the extractor
and the proof-only invariants that name the map RAM words are left out, and the watched
instrument is redrawn from the allocations into an empty ring.

The leaf_token and tree_token harnesses prove the packet-end token credit between the tree
array and the leaf and reduction unit (specification, sections 10.3 and 18), one unit in each.
Each unit is proved as built at its smallest size, with RAMs that return free data and with the
logic that drives only the outputs removed, so the evaluation queue, the issue control, the
adder valid chain and both token FIFOs stay in the proofs. Both property modules count the
tokens that have crossed token_valid and have not yet come back as a credit on token_free.
Each assumes one rule of the other unit on that count, and the other harness proves that rule
as a property: the tree array sends a token only while fewer than 16 are owed a credit
(token_sent_with_credit), and the leaf unit returns a credit only while one is owed
(free_for_held_token). Each rule limits only an input of its own cycle by a count of earlier
cycles, so the two proofs together cover the two units joined.

The harnesses are listed in the following table with their run times. The times of the fault
queue, ring, map and ctx harnesses come from one run of make formal (bash dv/formal/run.sh) on
a shared 8-core machine with a load average of about 14, which took 1,823 s. In it the fault
queue proof took 1,049 s, and the ctx induction (89 s) and its cover task (115 s) ran one after
the other beside it. The cover tasks of the fault queue and map harnesses were added later,
and their times come from a run of the fault queue, map and ctx harnesses alone (bash
dv/formal/run.sh build/formal fault_queue map ctx) at a load average of about 10, in which
they ran beside the fault queue proof. The other times come from earlier runs, made with a
load average of 20 to 40, so all of them are longer than on an idle machine. Since the fault
of a corrected entry was added as source 10, the fault queue harness has been run alone (bash
dv/formal/run.sh with the harness named) at a load average of about 9. Its proof passed by
k-induction in 268 s and its cover task reached all five covers in 49 s, and the table keeps
the times of the whole run.
The times of the leaf_token and tree_token harnesses come from a later run of make formal with
all eleven harnesses, two jobs at a time (FORMAL_JOBS=2), at a load average of about 6, which
passed in 245 s.

+-------------+------------------+----------------------------------+-----------------+------------------------+----------+
| Harness     | Module           | Size                             | Engine          | Kind                   | Run time |
+=============+==================+==================================+=================+========================+==========+
| fifo        | sgb_fifo         | DEPTH 4 and 3, WIDTH 4           | abc pdr         | unbounded              | 1 s      |
+-------------+------------------+----------------------------------+-----------------+------------------------+----------+
| scrub       | sgb_scrub_walker | DEPTH 5 and 4                    | abc pdr         | unbounded              | 2 s      |
+-------------+------------------+----------------------------------+-----------------+------------------------+----------+
| axil        | sgb_regfile      | as built                         | abc pdr         | unbounded              | 8 s      |
+-------------+------------------+----------------------------------+-----------------+------------------------+----------+
| fault_queue | sgb_error_mgr    | as built (64 entries), each of   | smtbmc bitwuzla | unbounded, k-induction | 1,049 s, |
|             |                  | the 16 banks replaced by the     |                 | at depth 2, and cover  | cover    |
|             |                  | one-word model                   |                 | to depth 12 (REACHED)  | 68 s     |
+-------------+------------------+----------------------------------+-----------------+------------------------+----------+
| output_fifo | sgb_output_fifo  | as built (32 records), record    | smtbmc yices    | unbounded, k-induction | 12 s     |
|             |                  | RAM replaced by the one-word     |                 | at depth 2             |          |
|             |                  | model                            |                 |                        |          |
+-------------+------------------+----------------------------------+-----------------+------------------------+----------+
| decision    | sgb_decision     | INSTRUMENTS 2, record RAM        | smtbmc bitwuzla | unbounded, k-induction | 39 s     |
|             |                  | replaced by the one-word model   |                 | at depth 2             |          |
+-------------+------------------+----------------------------------+-----------------+------------------------+----------+
| ring        | sgb_context_ring | as built (128 entries),          | smtbmc bitwuzla | unbounded, k-induction | 372 s    |
|             |                  | INSTRUMENTS 2, SCB RAM replaced  |                 | at depth 3             |          |
|             |                  | by the one-word model            |                 |                        |          |
+-------------+------------------+----------------------------------+-----------------+------------------------+----------+
| map         | sgb_context_map  | INSTRUMENTS 4, map RAM as built  | smtbmc bitwuzla | unbounded, k-induction | 34 s,    |
|             |                  |                                  |                 | at depth 4, and cover  | cover    |
|             |                  |                                  |                 | to depth 12 (REACHED)  | 23 s     |
+-------------+------------------+----------------------------------+-----------------+------------------------+----------+
| ctx         | sgb_context_mgr  | INSTRUMENTS 4, SYMTAB_DEPTH 4,   | smtbmc bitwuzla | unbounded, k-induction | 89 s,    |
|             |                  | RING_ENTRIES 4, map RAM as       |                 | at depth 3, and cover  | cover    |
|             |                  | built, other RAMs and row        |                 | to depth 30 (REACHED)  | 115 s    |
|             |                  | decoders free                    |                 |                        |          |
+-------------+------------------+----------------------------------+-----------------+------------------------+----------+
| leaf_token  | sgb_leaf_reduce  | LANES 4, leaf banks return free  | smtbmc yices    | unbounded, k-induction | 2 s,     |
|             |                  | data                             |                 | at depth 2, and cover  | cover    |
|             |                  |                                  |                 | to depth 20 (REACHED)  | 6 s      |
+-------------+------------------+----------------------------------+-----------------+------------------------+----------+
| tree_token  | sgb_tree_array   | LANES 16, evaluation queue RAM   | smtbmc yices    | unbounded, k-induction | 49 s     |
|             |                  | and node banks return free data  |                 | at depth 2             |          |
+-------------+------------------+----------------------------------+-----------------+------------------------+----------+

5.2 Properties
--------------

The properties are given in the following table. Every harness was proved as the table above
states, and every property but those that exist only in the proof passed its Verilator run. The
ctx properties are also checked in every top-level test.

+-------------+----------------------------+----------------------------------------------------------------------+
| Harness     | Property                   | Statement                                                            |
+=============+============================+======================================================================+
| fifo        | count_exact                | count_o equals the pushes less the pops since reset                  |
|             +----------------------------+----------------------------------------------------------------------+
|             | full_exact, empty_exact    | in_ready_o is 0 exactly at DEPTH entries, out_valid_o is 1 exactly   |
|             |                            | while an entry is held                                               |
|             +----------------------------+----------------------------------------------------------------------+
|             | watched_inside,            | the watched word stays among the entries held and leaves, with its   |
|             | watched_in_order           | data, when every word ahead of it has left                           |
|             +----------------------------+----------------------------------------------------------------------+
|             | output_held                | a stalled output keeps out_valid_o and out_o                         |
+-------------+----------------------------+----------------------------------------------------------------------+
| scrub       | address_in_order           | reads go to addresses 0, 1 up to DEPTH - 1 and back to 0 from reset  |
|             +----------------------------+----------------------------------------------------------------------+
|             | wrap_exact                 | wrap_o marks exactly the read of the last address                    |
|             +----------------------------+----------------------------------------------------------------------+
|             | read_when_allowed          | a read is made only while enabled and idle                           |
|             +----------------------------+----------------------------------------------------------------------+
|             | visit_bound                | while enabled, any one address is read within DEPTH x (INTERVAL_MAX  |
|             |                            | + IDLE_GAP - 1) cycles of the enable or of its previous read (30     |
|             |                            | cycles at DEPTH 5, 24 at DEPTH 4). The proof fails with one cycle    |
|             |                            | less.                                                                |
+-------------+----------------------------+----------------------------------------------------------------------+
| axil        | b_held, r_held             | bvalid and rvalid stay asserted, with response and data unchanged,   |
|             |                            | until bready and rready                                              |
|             +----------------------------+----------------------------------------------------------------------+
|             | aw_single, w_single,       | awready, wready and arready are 0 while a write address, write data  |
|             | ar_single                  | or read address is held, so one write and one read are owned at a    |
|             |                            | time                                                                 |
|             +----------------------------+----------------------------------------------------------------------+
|             | b_after_aw_w, r_after_ar   | a response is given only for an accepted request, once               |
|             +----------------------------+----------------------------------------------------------------------+
|             | write_bound, read_bound    | once STATUS.INIT_DONE is 1, an accepted request waits at most 2 x    |
|             |                            | CLIENT_BOUND + 2 cycles (8) without its response, because it can     |
|             |                            | wait for one client access of the other direction. The read bound    |
|             |                            | fails with one cycle less.                                           |
|             +----------------------------+----------------------------------------------------------------------+
|             | write_once_bound,          | the same bound also before INIT_DONE for an access that reaches no   |
|             | read_once_bound            | array: an unmapped, unaligned or partial-strobe access, an unused    |
|             |                            | filter or type address, the global, counter, sequence and error      |
|             |                            | windows but HOST_CLEAR and HOST_READ, the plain registers of the     |
|             |                            | context, model and decision windows, and a MODEL_CMD code that the   |
|             |                            | model store reports as refused or that is not WRITE, READ or VERIFY  |
|             +----------------------------+----------------------------------------------------------------------+
|             | write_decerr, read_decerr  | the response is DECERR exactly for an address outside every window   |
|             |                            | of section 15.1 of the specification                                 |
|             +----------------------------+----------------------------------------------------------------------+
|             | one_request, request_held  | at most one client request is open, and it stays valid and           |
|             |                            | unchanged until its ready                                            |
|             +----------------------------+----------------------------------------------------------------------+
|             | quiet_in_reset             | awready, wready, arready, bvalid and rvalid are 0 in reset from its  |
|             |                            | second cycle                                                         |
+-------------+----------------------------+----------------------------------------------------------------------+
| fault_queue | pending_exact              | fault_pending_o is 1 exactly while entries are held, from the cycle  |
|             |                            | in which a fault is taken to the FAULT_HI read that removes it, and  |
|             |                            | in the cycle in which the fault of a corrected entry arrives         |
|             +----------------------------+----------------------------------------------------------------------+
|             | queue_fault_on_removal,    | the queue's own fault arrives only in the cycle in which a FAULT_HI  |
|             | queue_fault_finds_room     | read removes an entry, and then at most 63 entries are held          |
|             +----------------------------+----------------------------------------------------------------------+
|             | overflow_exact             | the overflow pulse follows exactly the cycles in which more faults   |
|             |                            | arrive than there is room for, so a fault is dropped only when 64    |
|             |                            | entries are held and the lowest sources fill the room                |
|             +----------------------------+----------------------------------------------------------------------+
|             | count_exact                | FAULT_COUNT reads the number of entries held                         |
|             +----------------------------+----------------------------------------------------------------------+
|             | watched_inside,            | the watched fault is read through FAULT_LO and FAULT_HI, with its    |
|             | watched_low_in_order,      | own data, when every entry ahead of it has been removed, counting    |
|             | watched_high_in_order      | the faults of earlier cycles and those of lower sources in its own   |
|             |                            | cycle. The watched data is free, so every removal returns the entry  |
|             |                            | taken at its place in that order                                     |
|             +----------------------------+----------------------------------------------------------------------+
|             | empty_reads_zero           | FAULT_LO and FAULT_HI read 0 while no entry is held                  |
|             +----------------------------+----------------------------------------------------------------------+
|             | occupancy_matches,         | the occupancy of the model equals count_q, which never exceeds 64    |
|             | occupancy_before,          | and is the sum of the write stage, the banks, the fetch and the head |
|             | count_bounded,             | register, and the occupancy a cycle earlier is at most one above it  |
|             | stages_sum,                | in the cycle of a removal and never above it otherwise               |
|             | stage_count_exact          |                                                                      |
|             +----------------------------+----------------------------------------------------------------------+
|             | pointers_follow_count,     | the pointers differ by the entries in the banks and the write stage, |
|             | stage_slots_in_order,      | the staged faults hold consecutive slots in source order from the    |
|             | stage_first_exact,         | write pointer, and a fetch lands in an empty head register from the  |
|             | fetch_bank_exact,          | bank below the read pointer                                          |
|             | fetch_into_empty_head      |                                                                      |
|             +----------------------------+----------------------------------------------------------------------+
|             | watched_code_exact,        | the watched codeword decodes to the watched entry, and the watched   |
|             | watched_staged_present,    | entry sits, as that codeword, in the stage that its count of entries |
|             | watched_source_known,      | ahead names: the write stage in the cycle after it is taken (at its  |
|             | watched_before_exact,      | slot and with no injection armed), then a bank, the fetch and the    |
|             | watched_rank_held,         | head register. Its source is one of the 11, and it was watched in    |
|             | watched_somewhere,         | the cycle before unless it was taken then                            |
|             | watched_stage_once,        |                                                                      |
|             | watched_stage,             |                                                                      |
|             | watched_not_flipped,       |                                                                      |
|             | watched_fetch,             |                                                                      |
|             | watched_head               |                                                                      |
|             +----------------------------+----------------------------------------------------------------------+
|             | watched_bank_word          | in the proof, a watched entry in a bank is the word that its         |
|             |                            | one-word model keeps, at the row that its slot names                 |
+-------------+----------------------------+----------------------------------------------------------------------+
| output_fifo | occupancy_exact,           | occupancy_o equals the records taken less the records whose second   |
|             | occupancy_bounded          | beat has left, and never exceeds 32                                  |
|             +----------------------------+----------------------------------------------------------------------+
|             | last_on_second_beat        | tlast is set exactly on the second beat of each record               |
|             +----------------------------+----------------------------------------------------------------------+
|             | watched_inside,            | the watched record stays among the records held and leaves, both     |
|             | watched_first_beat,        | beats with its own data, when every record ahead of it has left. A   |
|             | watched_second_beat        | single-bit ECC injection does not change it                          |
|             +----------------------------+----------------------------------------------------------------------+
|             | output_held                | a stalled output keeps tvalid, tdata and tlast                       |
|             +----------------------------+----------------------------------------------------------------------+
|             | stages_sum,                | the occupancy is the sum of the write stage, the RAM count and the   |
|             | pointers_follow_count,     | landing, staged and output stages, the RAM pointers differ by the    |
|             | ram_bounded,               | RAM count and the write stage, the write stage holds the entry after |
|             | write_entry_follows,       | the last one in the RAM, and a landing record always finds the       |
|             | beat_exact,                | staged stage empty                                                   |
|             | landing_into_empty_stage,  |                                                                      |
|             | no_beat_without_record     |                                                                      |
|             +----------------------------+----------------------------------------------------------------------+
|             | watched_somewhere,         | the watched record sits, with its data, in the stage that its count  |
|             | watched_out_stage,         | of records ahead names                                               |
|             | watched_staged,            |                                                                      |
|             | watched_landing,           |                                                                      |
|             | watched_write_stage        |                                                                      |
|             +----------------------------+----------------------------------------------------------------------+
|             | watched_ram_word           | in the proof, a watched record in the RAM is the word that the       |
|             |                            | one-word model keeps, at the address that its rank names             |
+-------------+----------------------------+----------------------------------------------------------------------+
| decision    | occupancy_exact,           | the FIFO occupancy follows the records queued and sent, occupancy    |
|             | reserve_bound, record_fits | plus reservations never exceeds 32, and every record queued finds a  |
|             |                            | free entry. The output_fifo properties are proved again inside the   |
|             |                            | unit, with their room rule as an assertion                           |
|             +----------------------------+----------------------------------------------------------------------+
|             | open_packet_reserved,      | exactly one entry is reserved while the current packet has queued a  |
|             | open_flag_exact            | signal and its closing record is not yet queued, and none otherwise  |
|             +----------------------------+----------------------------------------------------------------------+
|             | record_kind_known,         | a packet's first signal is queued only with two spare entries and a  |
|             | first_signal_room,         | later one with one spare entry (section 12.4 of the specification),  |
|             | later_signal_room,         | and a signal is dropped only when that rule refuses it               |
|             | drop_only_when_full        |                                                                      |
|             +----------------------------+----------------------------------------------------------------------+
|             | dropped_exact,             | DROPPED is set in a queued record exactly when a signal was dropped  |
|             | dropped_flag               | since the previous record was queued                                 |
|             +----------------------------+----------------------------------------------------------------------+
|             | close_at_token,            | a confirm or retract is queued only at its packet's token and only   |
|             | close_uses_reservation,    | against the reservation, which it releases. At each token it is      |
|             | close_once_if_signaled     | queued exactly when the packet queued a signal, so every signaling   |
|             |                            | packet gets exactly one                                              |
|             +----------------------------+----------------------------------------------------------------------+
|             | close_names_packet,        | every record carries the ID of the packet in progress                |
|             | signal_names_packet        |                                                                      |
|             +----------------------------+----------------------------------------------------------------------+
|             | no_count_without_signal,   | beat 1 of a closing record carries the number of signal records that |
|             | signal_count_exact,        | its packet queued                                                    |
|             | close_counts_signals       |                                                                      |
+-------------+----------------------------+----------------------------------------------------------------------+
| ring        | ring_bound,                | the ring never holds more than 128 entries, its committed part lies  |
|             | drain_only_committed       | inside it, and the drain reads and writes only committed entries     |
|             +----------------------------+----------------------------------------------------------------------+
|             | clear_entry_pending        | a speculative host clear entry keeps the clear pending, so no token  |
|             |                            | meets its commit                                                     |
|             +----------------------------+----------------------------------------------------------------------+
|             | watched_live,              | from allocation until it is drained or released, the watched entry   |
|             | watched_owner_kept         | stays inside the ring and keeps the instrument that allocated it, so |
|             |                            | no allocation takes a live entry                                     |
|             +----------------------------+----------------------------------------------------------------------+
|             | watched_commit_kept,       | a committed entry stays committed until drained, and its drain       |
|             | watched_drain_to_owner     | writes the state row of its own instrument, once                     |
|             +----------------------------+----------------------------------------------------------------------+
|             | released_alone,            | an entry released by an abort lies beyond the tail until it is       |
|             | released_beyond_tail,      | allocated again, and meanwhile it is neither drained nor written     |
|             | released_not_drained,      | back                                                                 |
|             | released_not_written       |                                                                      |
+-------------+----------------------------+----------------------------------------------------------------------+
| map         | map_read_latest            | a lookup read of the watched word that is not flagged bad returns    |
|             |                            | the entry of its latest allocation write, or the empty word that a   |
|             |                            | lookup wrote after finding it bad, under free single and double ECC  |
|             |                            | injections and scrub                                                 |
|             +----------------------------+----------------------------------------------------------------------+
|             | map_fix_never_older        | a corrected write-back or rewrite of the watched word carries its    |
|             |                            | latest allocation, the empty word or the damaged word, never an      |
|             |                            | older allocation                                                     |
|             +----------------------------+----------------------------------------------------------------------+
|             | map_known_after_init,      | the watched word is written by initialization before the first       |
|             | map_fix_after_init,        | lookup, and the stored word, the pending rewrite and the read        |
|             | map_fix_pending_sound,     | register each decode to the latest allocation, nothing or an error   |
|             | map_stored_sound,          | (the last three exist only in the proof)                             |
|             | map_register_sound,        |                                                                      |
|             | map_known_in_init          |                                                                      |
+-------------+----------------------------+----------------------------------------------------------------------+
| ctx         | one_speculative_version    | no two speculative ring entries belong to one instrument, except an  |
|             |                            | entry opened on a lost map word, which supersedes the other          |
|             +----------------------------+----------------------------------------------------------------------+
|             | lookup_finds_youngest      | a lookup of the watched instrument that finds its map word good      |
|             |                            | resolves to the packet's own speculative entry if there is one, else |
|             |                            | to the youngest committed entry not yet drained, else to the state   |
|             |                            | row (section 18 of the specification)                                |
|             +----------------------------+----------------------------------------------------------------------+
|             | read_after_writebacks,     | a speculative version is read from the SCB only when no write-back   |
|             | forward_last_writeback     | to its entry is owed for a response already given, and a response    |
|             |                            | that takes a speculative version without that read takes it from the |
|             |                            | write-back arriving in the same cycle, which is the last one owed to |
|             |                            | the entry                                                            |
|             +----------------------------+----------------------------------------------------------------------+
|             | token_ends_speculation,    | in the cycle after a token or a host clear commit no speculative     |
|             | no_allocation_at_token     | entry is left, so a commit commits every entry of the packet and an  |
|             |                            | abort releases every one, and no allocation meets a token            |
|             +----------------------------+----------------------------------------------------------------------+
|             | row_rewrite_current        | a pending corrected write-back or poisoned rewrite of a state row is |
|             |                            | dropped by any drain write to that row after its read, so a          |
|             |                            | committed version is never overwritten by an older one               |
|             +----------------------------+----------------------------------------------------------------------+
|             | drain_writes_owner,        | a drain writes the state row of the head entry's instrument, and     |
|             | ring_bound,                | only while committed entries wait                                    |
|             | drain_only_committed       |                                                                      |
|             +----------------------------+----------------------------------------------------------------------+
|             | lookup_bound,              | a lookup spends at most 3 cycles between stage B and the load of its |
|             | lookup_cycles_by_phase,    | response (1 for a skipped request), not counting the cycles in which |
|             | lookup_idle_uncounted      | it waits for room in the ring or the tracker, reads the map word     |
|             |                            | again, waits for the response register or waits for a write-back     |
|             |                            | still in flight                                                      |
|             +----------------------------+----------------------------------------------------------------------+
|             | drain_bound,               | a committed entry at the ring head spends at most 3 cycles on its    |
|             | drain_cycles_by_phase      | way to the state RAM (1 for an entry no write-back modified, which   |
|             |                            | is passed over), not counting the cycles in which the lookup holds   |
|             |                            | the SCB read port or the state port, or a corrected write-back holds |
|             |                            | the state port                                                       |
|             +----------------------------+----------------------------------------------------------------------+
|             | scb_port_shared,           | the lookup never takes the SCB read port or the state port in two    |
|             | state_port_shared          | cycles running. With drain_bound, an entry at the ring head without  |
|             |                            | a corrected write-back pending reaches the state RAM within 5        |
|             |                            | cycles, and with token_ends_speculation a commit or abort ends in    |
|             |                            | the cycle after its token                                            |
|             +----------------------------+----------------------------------------------------------------------+
|             | tracker_mirrors_owed,      | the write-back tracker holds exactly the write-backs owed for the    |
|             | owed_speculative,          | responses given, in order, each for a speculative entry of its own   |
|             | lookup_entry_speculative   | instrument                                                           |
|             +----------------------------+----------------------------------------------------------------------+
|             | clear_entry_pending,       | a host clear is alone in the ring and in flight until its write-back |
|             | clear_alone_in_ring,       | commits it                                                           |
|             | clear_one_writeback,       |                                                                      |
|             | clear_alone,               |                                                                      |
|             | clear_pending_owed         |                                                                      |
|             +----------------------------+----------------------------------------------------------------------+
|             | shadow and map invariants  | in the proof only: the shadow entries are live and owned, the map    |
|             | (shadow_*, map_*,          | word of each instrument names its speculative entry, its youngest    |
|             | requests_*,                | committed entry or nothing live within the ring, the map words stay  |
|             | messages_counted,          | clean, the requests in flight match the extractor model, and no      |
|             | open_packet_quiet,         |                                                                      |
|             | host_request_first,        | entry is speculative before the first message of the open packet or  |
|             | idle_before_init and       | ahead of one of its host requests                                    |
|             | others)                    |                                                                      |
+-------------+----------------------------+----------------------------------------------------------------------+
| leaf_token  | token_write_not_full,      | a token arrives on token_valid_i only while the token FIFO holds     |
|             | token_write_ready          | fewer than 16 tokens, so it is never written when full               |
|             +----------------------------+----------------------------------------------------------------------+
|             | token_read_not_empty       | the token FIFO is read only while it holds a token                   |
|             +----------------------------+----------------------------------------------------------------------+
|             | token_count_bound          | the token FIFO never counts more than 16 tokens                      |
|             +----------------------------+----------------------------------------------------------------------+
|             | owed_exact                 | the tokens owed a credit are those in the token FIFO plus the credit |
|             |                            | on token_free_o                                                      |
|             +----------------------------+----------------------------------------------------------------------+
|             | free_for_held_token        | token_free_o is 1 only while a token is owed a credit, the rule that |
|             |                            | the tree_token harness assumes                                       |
+-------------+----------------------------+----------------------------------------------------------------------+
| tree_token  | credit_bound               | tokens_out_q never exceeds LEAF_TOKEN_DEPTH (16)                     |
|             +----------------------------+----------------------------------------------------------------------+
|             | credit_no_underflow        | token_free_i is never 1 while tokens_out_q is 0                      |
|             +----------------------------+----------------------------------------------------------------------+
|             | launch_with_credit         | a token is launched only while tokens_out_q is below 16              |
|             +----------------------------+----------------------------------------------------------------------+
|             | credit_exact               | tokens_out_q equals the tokens in the 9-stage token pipe plus the    |
|             |                            | tokens delivered and not yet returned                                |
|             +----------------------------+----------------------------------------------------------------------+
|             | token_sent_with_credit     | token_valid_o is 1 only while fewer than 16 delivered tokens are     |
|             |                            | owed a credit, the rule that the leaf_token harness assumes          |
+-------------+----------------------------+----------------------------------------------------------------------+

The fault queue harness also carries five cover properties, which its cover task reaches
within 12 cycles of reset: the fault of a corrected entry (step 7), the write pointer wrap
(step 9), a watched fault read after entries that were ahead of it (step 9), a drop (step 9)
and a removal from a full queue (step 10). make formal runs this task beside the proofs and
fails if a cover is not reached. The task writes
no trace files, because each VCD of this harness took more than a minute to write.

The ctx harness carries eight cover properties, which its cover task reached from reset in
115 s: a lookup resolved to a speculative entry (step 13) and to a committed entry (step
14), a response that forwards a write-back in flight (step 12), a commit (step 13) and an abort
(step 13) of a packet with entries, a drain write (step 15), the drain of a whole commit of two
entries or more (step 19) and an allocation past the ring wrap (step 20). make formal runs this
task after the induction and fails if a cover is not reached.

The leaf_token property module carries three cover properties, which its cover task reaches
within 20 cycles of reset: a token written into the last free entry of the token FIFO (step
18), a read of a full FIFO (step 19) and a token written in the cycle of a read while 15 tokens
are owed a credit (step 19).

The map property module carries two cover properties, a write-back of the watched word that
carries its latest allocation (reach_fix_watched, step 8) and a good read of the watched word
after a lookup found it bad (reach_lost_read, step 9). The cover task of the map harness
reaches both within its depth of 12, and make formal fails if one is not reached. The report
of make coverage lists only the cover properties under rtl/ and in tb_top, so the property
modules that the top-level tests bind do not show theirs there.

5.3 Environment
---------------

The assumptions of each harness are given in the following table.

+-------------+----------------------------------------------------------------------------------------+
| Harness     | Assumptions                                                                            |
+=============+========================================================================================+
| fifo        | none                                                                                   |
+-------------+----------------------------------------------------------------------------------------+
| scrub       | the interval is at most INTERVAL_MAX = 4, the port is idle at least once in every      |
|             | IDLE_GAP = 3 cycles, and the watched address is chosen in reset                        |
+-------------+----------------------------------------------------------------------------------------+
| axil        | awvalid, wvalid and arvalid stay asserted with their payload until the handshake, a    |
|             | client raises ready only for its own open request and within CLIENT_BOUND = 3 cycles   |
|             | of it, init_done_i stays 1 once set, and before INIT_DONE the model store's report of  |
|             | the commands it would perform stays unchanged while a write is open                    |
+-------------+----------------------------------------------------------------------------------------+
| fault_queue | a register request stays valid and unchanged up to its ready cycle and lies in the     |
|             | error window. Fault entries and ECC_INJECT writes are free, but a fault that meets an  |
|             | injection armed for the queue (as ECC_INJECT reads it), or an ECC_INJECT write in its  |
|             | own cycle, is not chosen as the watched fault, because the injection corrupts its      |
|             | entry on purpose. The ECC counts and scrub wraps, which feed only the counters, are    |
|             | tied to 0 in the .sby script                                                           |
+-------------+----------------------------------------------------------------------------------------+
| output_fifo | a record is offered only while occupancy_o is below 32, which the decision harness     |
|             | proves, and an ECC injection flips one bit, because a double flip corrupts the record  |
|             | on purpose                                                                             |
+-------------+----------------------------------------------------------------------------------------+
| decision    | packets arrive one after another, each score and token carries the ID of the packet in |
|             | progress, and each token ends that packet. A score has its threshold pair waiting, at  |
|             | most 8 prefetches are outstanding, and a prefetch comes after initialization and names |
|             | an instrument below INSTRUMENTS. An ECC injection flips one bit. Score values and      |
|             | flags, host requests, scrub settings and tready are free                               |
+-------------+----------------------------------------------------------------------------------------+
| map         | the lookup reads and allocates only after initialization and never allocates a damaged |
|             | word. Reads, writes, indices, entries, the scrub setting and ECC injections are free   |
+-------------+----------------------------------------------------------------------------------------+
| ctx         | in the proof, an extractor model numbers each request by the tokens passed before it,  |
|             | keeps at most one closed packet waiting for its token and places host operations       |
|             | before the first message of a packet. The feature unit writes back once for every      |
|             | taken response that is not skipped or a host read, in order, to the response's entry   |
|             | and instrument, and passes a token only after every response of its packet is taken    |
|             | and written back. No ECC error is injected and the register port is idle. The response |
|             | ready, the request contents, the token fields, the write-back data and the scrub       |
|             | setting are free, and the watched ring entries are any two of the four. In simulation  |
|             | only the feature unit rules are checked                                                |
+-------------+----------------------------------------------------------------------------------------+
| ring        | the lookup allocates only into a ring with room, after initialization, never beside a  |
|             | token and never while a host clear is pending, and a host clear opens its own packet   |
|             | group. A token comes after initialization and not while a host clear is pending, a     |
|             | lost token aborts, and a write-back goes to a speculative entry of its own instrument. |
|             | These are the rules that the lookup keeps, and here they are assumed, not proved       |
+-------------+----------------------------------------------------------------------------------------+
| leaf_token  | a token arrives only while fewer than 16 tokens are owed a credit, counted from        |
|             | token_valid_i and token_free_o, which the tree_token harness proves. Leaf slots, leaf  |
|             | indices, token fields, host requests, the scrub setting and ECC injections are free    |
+-------------+----------------------------------------------------------------------------------------+
| tree_token  | token_free_i is 1 only while a delivered token is owed a credit, counted from          |
|             | token_valid_o and token_free_i, which the leaf_token harness proves. Evaluation items, |
|             | slot_usable_i, host requests, leaf_wait_i, the scrub setting and ECC injections are    |
|             | free                                                                                   |
+-------------+----------------------------------------------------------------------------------------+

5.4 Left out
------------

The fault queue is proved at its one size of 64 entries, because the depth is a package
constant (FAULT_QUEUE_DEPTH) and not a parameter of the error manager. The property fixes the
order of a FAULT_HI read and a fault that arrives at a full queue in the same cycle, which
the specification leaves free, to the one the RTL has: the removal makes room from the cycle
after the read is accepted. A fault written while an injection into the queue is armed is
never the watched one, so the correction of a flipped entry and the return of an
uncorrectable entry as read are left to the error_mgr unit test, test_err_fault_queue
and test_err_fault_queue_corrected. The fault that a corrected entry enters is source 10 of
the proof, so its order and its drop at a full queue are proved as for the units' faults, but
its INDEX is checked only by those tests. The ECC counters and the scrub counters of the error
manager carry no property.

The output FIFO and decision harnesses prove the record path with the record RAM replaced,
and the watched record's data only under single-bit injections. ECC reporting from the record
RAM (ecc_ce_o, ecc_ue_o and the fault entries) is not checked by them, and is left to the
decision unit test and test_err_out_fifo. In the decision harness the score and flags are
free, so whether a score signals is not checked against the thresholds, and the threshold
RAM, its scrub and the register port are exercised but carry no property. The decision
harness takes packets strictly in order with one token each, as the units before it deliver
them, and a stream that breaks this is left to the RTL's own assertions in simulation.

The ring harness checks the SCB ring alone, with the rules of the lookup assumed. The harness
does not check the contents of drained rows, ECC counts, epochs, gap declarations or the
packet IDs of drain faults, which the context unit test compares.

The ctx harness runs at four ring entries, not the 128 of the shipped ring, because the ring
depth sets how far a run from reset must go to wrap, and every entry adds its metadata to each
induction step. The 128-entry ring is proved alone by the ring harness, with the rules of the
lookup assumed, and the ctx property module runs at 128 entries in every top-level test. The
same induction at 128 entries passed its base case and was stopped after 13 minutes in its
first induction step. With the present property module, test_basic (both configurations),
test_err_symbol, test_scb_full_ring, test_random_1, test_back_to_back_packets_abort,
test_gap_host_clear and test_aba_min_spacing passed, built at -O1 outside dv/run_tests.py.

The ctx harness checks which version a lookup resolves, from which write-back or SCB read its
response takes it, and how many cycles it takes, not the words it returns (Sutherlin-GBDT Known
Issues, K3). The data of the response (the words, epochs and staleness) carries no property,
and neither do the same_as_prev flag that sends the feature unit to its active context, counts
and faults. The proof injects no ECC error, so the lost map word path, where a second
speculative version is allowed, is checked only in simulation, and the state and SCB data are
free. Its extractor model keeps at most one closed packet waiting for its token. The bounds
leave out the cycles in which the feature unit holds the response or owes a write-back, and
those in which the ring waits for a token or a drain, because no property of the context
manager bounds them. In the top-level tests the shadow watches one instrument at a time, drawn
from the allocations into an empty ring.

The axil harness checks the handshakes, ownership, response bound and address decode, not
the register contents or the behaviour behind the client windows. Its response bound counts
from INIT_DONE, because accesses that reach an array wait for initialization. Before
INIT_DONE it bounds only the accesses listed with write_once_bound. The refusals of
SYMBOL_ENTRY, THR_INSTR and table writes while STATUS.IDLE is 0 are left to the regfile unit
test, because the harness instance has 1,024 instruments and no view of IDLE.

The leaf_token and tree_token harnesses count tokens, and check neither their order nor their
packet IDs, which the reduction and tree unit tests and the top-level tests
test_token_burst_flood and test_token_burst_backlog compare. Because the leaf slots of the
leaf_token proof are free, it also covers slot streams that the tree array never sends. The
tree_token harness has no cover task, because the node banks take 128 cycles to initialize at
16 lanes before the first token can leave. Its Verilator run counts the cycles in which all 16
credits are spent and those in which a token waits for credit, and fails below 1,000 and 500.

The RTL's own assertions use implication, so the proofs define SYNTHESIS and leave them out.
They run in every Verilator simulation.

6. Mutants
==========

Each row of dv/mutants/mutants.tsv is a deliberate one-line fault, given by its file, line
number, original and mutated text, and the test that must fail with it. run_mutants.py
applies a row to a copy of rtl/, dv/ and doc/ under build/mutants and runs the named test in
that copy, so the design never carries a fault. The line is found by its text nearest to the
recorded number, and a row counts as killed when its test fails. A row that no test can catch
is listed in dv/mutants/survivors.tsv, either proved equivalent by dv/mutants/equiv.sh or
waived with its reason, and at most two rows are waived. ``make mutants-ci`` runs the rows of
the units listed in dv/mutants/ci_units.txt, which names every unit, and
``python3 dv/mutants/run_mutants.py --id M31 M32`` runs single rows.

Rows M01 to M30 were drawn by draw.py, which picks lines with shuf on a fixed seed and takes
each fault from a fixed list of operators. Rows M31 to M39 were written for the modules
that the draw left without a row, as faults that a designer could write: a lost qualifier, a
wrong index or bit position, and an off-by-one compare or bound. Rows M40 and M41 were written for
the waiting write-back of sgb_ingress_filter and the queue of declared gaps in
sgb_msg_tracker, which no test reached before the directed cases of section 2.5. Every one of them names a unit test, and the following table
gives the check of that test that fails.

+-------+---------------------+----------------------------------------------------+------------------------+
| Row   | Module              | Fault                                              | Check that fails       |
+=======+=====================+====================================================+========================+
| M31   | sgb_feature_update  | stage 5 forwarded without back_keep_q, so the      | write-back words       |
|       |                     | words of a skipped item reach a following message  |                        |
|       |                     | of another instrument                              |                        |
+-------+---------------------+----------------------------------------------------+------------------------+
| M32   | sgb_feature_results | a copy of an after word decoded from bit 5 of      | missing mask and       |
|       |                     | operand a alone, so operands 48 to 63 copy a word  | features of the        |
|       |                     | instead of reading as missing                      | evaluations            |
+-------+---------------------+----------------------------------------------------+------------------------+
| M33   | sgb_feature_tables  | the wrap of the FEATURE scrub reported as a wrap   | FEATURE scrub pass     |
|       |                     | of UPDATE                                          | under traffic          |
+-------+---------------------+----------------------------------------------------+------------------------+
| M34   | sgb_tree_level      | the half of the node pair taken from the oldest    | leaf indices at 16 and |
|       |                     | bit of the position register instead of the newest | 4 lanes                |
+-------+---------------------+----------------------------------------------------+------------------------+
| M35   | sgb_msg_framer      | every packet skips one message more than its       | items of the first     |
|       |                     | duplicate part, so an ordinary packet loses its    | packet                 |
|       |                     | first message                                      |                        |
+-------+---------------------+----------------------------------------------------+------------------------+
| M36   | sgb_output_fifo     | the packet ID of a record RAM fault taken from     | record FIFO fault      |
|       |                     | beat 1 of the record                               | entries                |
+-------+---------------------+----------------------------------------------------+------------------------+
| M37   | sgb_ingress_buffer  | an overrun fault names the packet of the previous  | packet IDs of the      |
|       |                     | overrun                                            | faults                 |
+-------+---------------------+----------------------------------------------------+------------------------+
| M38   | sgb_context_ring    | later entries of a packet placed in the next       | drain fault of the     |
|       |                     | packet group                                       | second entry of a      |
|       |                     |                                                    | packet                 |
+-------+---------------------+----------------------------------------------------+------------------------+
| M39   | sgb_crc32           | the CRC taken over the low 32 bits of each 64-bit  | CRC of the preloaded   |
|       |                     | word                                               | image                  |
+-------+---------------------+----------------------------------------------------+------------------------+
| M40   | sgb_ingress_filter  | a host write that meets a waiting write-back       | ECC counts of the      |
|       |                     | cancels that write-back instead of its own, so the | lookups after the host |
|       |                     | corrected word is never written                    | write                  |
+-------+---------------------+----------------------------------------------------+------------------------+
| M41   | sgb_msg_tracker     | the queue of declared gaps two entries deep, so a  | assertion              |
|       |                     | third declaration that arrives while two wait is   | declare_never_lost,    |
|       |                     | refused                                            | then the GAP faults    |
+-------+---------------------+----------------------------------------------------+------------------------+

M33, M36, M37 and M38 passed their unit tests as those tests stood, so the tests were
extended. The feature unit test counts the FEATURE scrub passes under traffic beside the
UPDATE passes, and no wrap of another array. The decision unit test arms a single-bit flip in
the data and a double-bit flip in the check bits of two stored records (phase D of its
generator) and compares every record FIFO fault by code, entry and packet ID, and the ECC
counts of the record FIFO. The buffer unit test checks the packet ID of every fault, in any
order. The context unit test arms an SCB flip after the write-back of a packet's first
message, so that the commit drain finds it in the packet's second entry. In the last run of
rows M31 to M39 (run_mutants.py with two build jobs) every row was killed. M33, M36, M37 and
M38 were also run against the unit tests before the extension, and each passed them.

Row M40 was written for the filter's waiting write-back, which no test reached before the
parser unit test was extended, and it passed that test as it stood. The extended test
kills it, together with the filter's and parser's drawn rows M01 and M02.

Row M41 was written for the framer's queue of declared gaps. It
passed the framer unit test before its directed cases were added. It was then run with the
framer rows M05 to M07 and M35, and M05, M07, M35 and M41 were killed and M06 proved
equivalent.

No row was added for the scrub trials of section 2.5, because the faults planted for them
change more than one line.
