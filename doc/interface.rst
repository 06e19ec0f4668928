.. =============================================================================
.. interface.rst : interface specification of sgb_top
.. =============================================================================

======================================
Sutherlin-GBDT Interface Specification
======================================

1. Design
=========

Sutherlin-GBDT (module sgb_top) scores one 10GbE market-data feed with a gradient-boosted
tree ensemble. Ethernet frames arrive as 64-bit AXI4-Stream beats that cannot be stalled.
The block checks the Ethernet, IPv4 and UDP headers, splits the UDP payload into the typed
messages of section 5, and converts the fields that the model reads to IEEE 754 single
precision (FP32). Each message names an instrument through a symbol field. The block keeps
16 FP32 state words per instrument, updates them from the message, derives 64 features, and
scores 128 trees of depth 6. A score above or below the instrument's thresholds produces a
signal record on a 64-bit AXI4-Stream output that the receiver can stall.

A packet is speculative until its last beat. Its state updates are visible to its own later
messages at once, and its signals are sent as soon as they are scored. At the last beat the
packet commits or aborts. A committing packet makes its state updates permanent and its
signals are confirmed. An aborting packet discards its state updates and its signals are
retracted. The host configures the block over 32-bit AXI4-Lite and is told of faults through
one level interrupt.

The block has two parameters, given in the following table. The full configuration is the
product. The reduced one is used for layout trials and some tests, and the performance
figures of section 17 apply to the full configuration only.

+-------------+-------+---------+--------------------------------------------+
| Parameter   | Full  | Reduced | Meaning                                    |
+=============+=======+=========+============================================+
| LANES       | 16    | 4       | tree lanes (128 / LANES trees per lane)    |
+-------------+-------+---------+--------------------------------------------+
| INSTRUMENTS | 1,024 | 256     | instrument slots with state and thresholds |
+-------------+-------+---------+--------------------------------------------+

The following sizes are fixed in both configurations:

+--------------------------------+--------------------------------------------+
| Item                           | Size                                       |
+================================+============================================+
| Symbols (symbol table entries) | 16,384                                     |
+--------------------------------+--------------------------------------------+
| Partitions (sequence streams)  | 16                                         |
+--------------------------------+--------------------------------------------+
| Message types                  | 16, with 16 fields each                    |
+--------------------------------+--------------------------------------------+
| State words per instrument     | 16                                         |
+--------------------------------+--------------------------------------------+
| Features                       | 64                                         |
+--------------------------------+--------------------------------------------+
| Trees                          | 128, depth 6 (63 nodes and 64 leaves each) |
+--------------------------------+--------------------------------------------+
| Evaluation queue               | 4 evaluations                              |
+--------------------------------+--------------------------------------------+
| Output FIFO                    | 32 records                                 |
+--------------------------------+--------------------------------------------+
| Fault queue                    | 64 entries                                 |
+--------------------------------+--------------------------------------------+

2. Ports
========

2.1 Port list
-------------

The block has one clock, one reset, a frame input, a record output, a host port and an
interrupt. Every port is synchronous to the rising edge of clk_i. The ports are listed in the
following table.

+------------------+-----+-------+-------------------------------------------------------------------+
| Port             | Dir | Width | Function                                                          |
+==================+=====+=======+===================================================================+
| clk_i            | in  | 1     | core clock, 320 MHz                                               |
+------------------+-----+-------+-------------------------------------------------------------------+
| rst_ni           | in  | 1     | reset, active low, asynchronous assertion                         |
+------------------+-----+-------+-------------------------------------------------------------------+
| s_axis_tdata_i   | in  | 64    | frame bytes                                                       |
+------------------+-----+-------+-------------------------------------------------------------------+
| s_axis_tkeep_i   | in  | 8     | byte valid, one bit per byte lane                                 |
+------------------+-----+-------+-------------------------------------------------------------------+
| s_axis_tvalid_i  | in  | 1     | beat valid                                                        |
+------------------+-----+-------+-------------------------------------------------------------------+
| s_axis_tlast_i   | in  | 1     | last beat of the frame                                            |
+------------------+-----+-------+-------------------------------------------------------------------+
| s_axis_tuser_i   | in  | 1     | frame error (bad FCS or PHY error), sampled on the last beat only |
+------------------+-----+-------+-------------------------------------------------------------------+
| s_axis_tready_o  | out | 1     | status: 1 when the block is out of reset                          |
+------------------+-----+-------+-------------------------------------------------------------------+
| m_axis_tdata_o   | out | 64    | record beat                                                       |
+------------------+-----+-------+-------------------------------------------------------------------+
| m_axis_tkeep_o   | out | 8     | 0xFF while m_axis_tvalid_o is 1                                   |
+------------------+-----+-------+-------------------------------------------------------------------+
| m_axis_tvalid_o  | out | 1     | record beat valid                                                 |
+------------------+-----+-------+-------------------------------------------------------------------+
| m_axis_tlast_o   | out | 1     | second (last) beat of a record                                    |
+------------------+-----+-------+-------------------------------------------------------------------+
| m_axis_tready_i  | in  | 1     | receiver ready (backpressure)                                     |
+------------------+-----+-------+-------------------------------------------------------------------+
| s_axil_awaddr_i  | in  | 16    | write byte address                                                |
+------------------+-----+-------+-------------------------------------------------------------------+
| s_axil_awprot_i  | in  | 3     | ignored                                                           |
+------------------+-----+-------+-------------------------------------------------------------------+
| s_axil_awvalid_i | in  | 1     | write address valid                                               |
+------------------+-----+-------+-------------------------------------------------------------------+
| s_axil_awready_o | out | 1     | write address ready                                               |
+------------------+-----+-------+-------------------------------------------------------------------+
| s_axil_wdata_i   | in  | 32    | write data                                                        |
+------------------+-----+-------+-------------------------------------------------------------------+
| s_axil_wstrb_i   | in  | 4     | write strobes, must be 0xF                                        |
+------------------+-----+-------+-------------------------------------------------------------------+
| s_axil_wvalid_i  | in  | 1     | write data valid                                                  |
+------------------+-----+-------+-------------------------------------------------------------------+
| s_axil_wready_o  | out | 1     | write data ready                                                  |
+------------------+-----+-------+-------------------------------------------------------------------+
| s_axil_bresp_o   | out | 2     | write response: OKAY 0, SLVERR 2, DECERR 3                        |
+------------------+-----+-------+-------------------------------------------------------------------+
| s_axil_bvalid_o  | out | 1     | write response valid                                              |
+------------------+-----+-------+-------------------------------------------------------------------+
| s_axil_bready_i  | in  | 1     | write response ready                                              |
+------------------+-----+-------+-------------------------------------------------------------------+
| s_axil_araddr_i  | in  | 16    | read byte address                                                 |
+------------------+-----+-------+-------------------------------------------------------------------+
| s_axil_arprot_i  | in  | 3     | ignored                                                           |
+------------------+-----+-------+-------------------------------------------------------------------+
| s_axil_arvalid_i | in  | 1     | read address valid                                                |
+------------------+-----+-------+-------------------------------------------------------------------+
| s_axil_arready_o | out | 1     | read address ready                                                |
+------------------+-----+-------+-------------------------------------------------------------------+
| s_axil_rdata_o   | out | 32    | read data                                                         |
+------------------+-----+-------+-------------------------------------------------------------------+
| s_axil_rresp_o   | out | 2     | read response: OKAY 0, SLVERR 2, DECERR 3                         |
+------------------+-----+-------+-------------------------------------------------------------------+
| s_axil_rvalid_o  | out | 1     | read data valid                                                   |
+------------------+-----+-------+-------------------------------------------------------------------+
| s_axil_rready_i  | in  | 1     | read data ready                                                   |
+------------------+-----+-------+-------------------------------------------------------------------+
| irq_o            | out | 1     | interrupt, level, active high                                     |
+------------------+-----+-------+-------------------------------------------------------------------+

2.2 Clock and reset
-------------------

The block has one clock domain, so a reset always applies to the whole block. Asserting
rst_ni low resets the block at once. The release is synchronized by two flops inside the
block, and the internal reset ends at the second rising edge of clk_i at which rst_ni is
sampled high. In this document "in reset" covers the time rst_ni is low and these two
cycles. No port accepts a transfer while the block is in reset.

The outputs behave during and after reset as given in the following table.

+-------------------------------------+----------------------------+-----------------------------------------+
| Port                                | In reset                   | After the internal reset ends           |
+=====================================+============================+=========================================+
| s_axis_tready_o                     | 0, beats presented are     | 1 from the first cycle on               |
|                                     | lost                       |                                         |
+-------------------------------------+----------------------------+-----------------------------------------+
| m_axis_tvalid_o                     | 0                          | 0 until a record is produced            |
+-------------------------------------+----------------------------+-----------------------------------------+
| m_axis_tdata_o, tkeep, tlast        | don't care                 | meaningful only while tvalid is 1       |
+-------------------------------------+----------------------------+-----------------------------------------+
| s_axil_awready_o, wready_o,         | 0                          | can be 1 from the first cycle on        |
| arready_o                           |                            |                                         |
+-------------------------------------+----------------------------+-----------------------------------------+
| s_axil_bvalid_o, rvalid_o           | 0                          | 0 until an access completes             |
+-------------------------------------+----------------------------+-----------------------------------------+
| irq_o                               | 0                          | 0 until an enabled interrupt source is  |
|                                     |                            | set                                     |
+-------------------------------------+----------------------------+-----------------------------------------+

An AXI4-Lite access presented in the first cycle after the internal reset ends is accepted
and completes normally. A register access completes at once, and an access that reaches an
array waits until initialization is done (section 2.5).

A reset in mid-traffic has the following effects:

* The frame in progress is lost. Its beats that arrive after the internal reset ends are
  treated as a frame that started before the block was ready (DROP_NOT_READY).
* Every packet in flight is lost without a confirm or retract record.
* A record being sent is cut, and m_axis_tvalid_o falls without m_axis_tlast_o. The
  receiver discards a partial record that ends in a reset. The output FIFO is emptied.
* An AXI4-Lite access in progress is abandoned without a response. The host restarts it after
  the reset, as the AXI protocol requires.
* Every register returns to its reset value, every counter to 0, the fault queue is emptied
  and every partition loses its sequence state (section 6).
* Every array is initialized again. Its contents are never trusted after a reset.

After the internal reset ends, the block writes every array word with its empty value
(section 14.1). STATUS.INIT_DONE then rises and IRQ_STATUS.INIT_DONE is set. This takes at
most 20,000 cycles. Until then every frame is dropped (DROP_NOT_READY).

2.3 Frame input
---------------

Frame byte 8k+i is carried in s_axis_tdata_i[8i+7:8i] of beat k of the frame. tkeep must be
contiguous from lane 0 and non-zero, and only the last beat (tlast=1) may be partial.
Frames start with the destination MAC address. The FCS may be present or absent, because
bytes after the IPv4 total length are ignored. s_axis_tuser_i is read only on the last beat.

The input cannot be stalled. s_axis_tready_o is a status output that the MAC never waits for,
and the block takes one beat in every cycle in which s_axis_tvalid_i is 1 and it is out of
reset. Beats presented while s_axis_tready_o is 0 are lost. The performance figures of
section 17 assume that frames arrive at no more than 10GbE line rate. Line rate is 0.256 cycle
for every delivered byte (one beat in about 2.05 cycles), the FCS counted only when it is
delivered, and 20 byte times between frames for the preamble and inter-frame gap.

A frame is the sequence of accepted beats up to and including the next beat with tlast=1.

2.4 Record output
-----------------

Every record is two beats long (section 12.2), and m_axis_tlast_o is 1 on the second beat.
m_axis_tkeep_o is 0xFF whenever m_axis_tvalid_o is 1. Once m_axis_tvalid_o is 1 it stays 1
and the beat stays unchanged until m_axis_tready_i is 1, except at a reset. The two beats of a
record are never separated by a beat of another record, but m_axis_tvalid_o may be 0 between
them. The receiver may hold m_axis_tready_i low for any time. The block never stalls its input
for it, and a record that cannot be queued is dropped (section 12.4).

2.5 Host port
-------------

The host port is an AXI4-Lite slave with a 16-bit byte address space. It accepts one read and
one write at a time, and the read and the write channels work independently. A write needs
both its address (AW) and its data (W), which may arrive in either order or together. A write
takes effect before its response is given, and writes take effect in the order in which the
host issues them, because the host waits for one write's response before the next write is
accepted. A read returns the value at the time of its response.

The responses follow the rules in the following table, checked in the order given.

+---------------------------------------------------------------------------+----------+---------------------+
| Case                                                                      | Response | Effect              |
+===========================================================================+==========+=====================+
| Address outside every register window (section 15.1)                      | DECERR   | none, a read        |
|                                                                           |          | returns 0           |
+---------------------------------------------------------------------------+----------+---------------------+
| Address not a multiple of 4                                               | SLVERR   | none, a read        |
|                                                                           |          | returns 0           |
+---------------------------------------------------------------------------+----------+---------------------+
| Write with s_axil_wstrb_i other than 0xF                                  | SLVERR   | no write            |
+---------------------------------------------------------------------------+----------+---------------------+
| Write to a read-only register, or to an unused address inside a window    | SLVERR   | no write            |
+---------------------------------------------------------------------------+----------+---------------------+
| Write to a table window (type, field, update or feature program) while    | SLVERR   | no write            |
| STATUS.IDLE is 0                                                          |          |                     |
+---------------------------------------------------------------------------+----------+---------------------+
| Register-specific refusals (sections 13.3, 15.3, 15.8, 15.11)             | SLVERR   | no effect           |
+---------------------------------------------------------------------------+----------+---------------------+
| Read of an unused address inside a window, or of a write-only register    | OKAY     | returns 0           |
+---------------------------------------------------------------------------+----------+---------------------+
| Any other access                                                          | OKAY     | performed           |
+---------------------------------------------------------------------------+----------+---------------------+

An access that reaches an array is held without a response until STATUS.INIT_DONE is 1, and
it is then performed and answered. These accesses are the reads and writes of the used
addresses of the filter, type, field, update program and feature program windows, of
SYMBOL_ENTRY and of THR_INSTR, the MODEL_CMD commands WRITE, READ and VERIFY, and the COMMAND
codes HOST_CLEAR and HOST_READ. Each of them is answered within 64 cycles of the later of its
handshake, STATUS.INIT_DONE and the response to an access of the other direction that is being
performed, with two exceptions. A model READ can also wait for free bank cycles of a slot that
evaluations read, which is the active slot (section 13.3) and, after a swap, the inactive slot
while packets that started before the swap are in flight. A read of an UPDATE register can also
wait for the next message or host state operation to enter the feature unit, and a message
enters it only once its handover byte or the end of its frame has arrived (section 7.3).

Every other access is answered at once, before INIT_DONE as after it, with the response of the
table above. This includes the unused addresses of every window (0x0280 to 0x02FF of the
filter window and 0x0440 to 0x04FF of the type window among them), MODEL_CMD ACTIVATE and
REVERT, and every write that a rule of the table refuses, because none of these needs an
array. A refused write to an array register is therefore answered at once as well, for
example SYMBOL_ENTRY with VALID = 1 and a SLOT of INSTRUMENTS or more, THR_INSTR with an
INSTRUMENT of INSTRUMENTS or more, a MODEL_CMD WRITE to the active slot or a WRITE or READ of
node index 63, and an unknown MODEL_CMD code.

An access that is answered at once presents its response (s_axil_bvalid_o or s_axil_rvalid_o)
at most 4 cycles after the clock edge at which it was taken, which for a write is the later
of its AW and W handshakes. The register file performs one access at a time and alternates
the two directions when both wait, so the 4 cycles start only once an access of the other
direction that is being performed has been answered. A read of FAULT_LO or FAULT_HI also
waits while the oldest fault entry is still being written into the fault queue. Reserved bits
of a register read as 0 and are ignored on a write. The protection inputs awprot and arprot
are ignored.

2.6 Interrupt
-------------

irq_o is 1 while any bit of IRQ_STATUS is 1 with the same bit of IRQ_ENABLE set. It follows a
change of either register within two cycles. The interrupt sources are listed with IRQ_STATUS
in section 15.3.

3. Operation
============

3.1 Start-up
------------

After reset the host configures the block before enabling it. The usual order is:

1. Wait for STATUS.INIT_DONE (or the INIT_DONE interrupt).
2. Write the filter table, the type and field tables, the update and feature programs, the
   symbol table and the thresholds.
3. Write the model into slot 1 (slot 0 is active after reset and cannot be written), set
   MODEL_CRC, issue VERIFY and, once it passes, ACTIVATE (section 13).
4. Set CTRL.ENABLE.

Until a verified model slot is active, every evaluation is suppressed (EVAL_SUPPRESSED_MODEL), but
frames are parsed and state is updated as usual.

3.2 Enable and idle
-------------------

CTRL.ENABLE takes effect at a frame start. A frame whose first beat arrives while ENABLE is
0 or STATUS.INIT_DONE is 0 is dropped whole (DROP_NOT_READY), even if ENABLE rises during the
frame. Clearing ENABLE lets a frame in progress complete, and the frames that start after that
are dropped. Packets already accepted are processed to the end.

STATUS.IDLE is 1 when ENABLE is 0, no frame is in progress at the input, and no beat, message,
packet-end token, evaluation, host state operation or committed state version still to be
drained to the state array (section 18) is anywhere in the block. Records waiting
in the output FIFO do not hold IDLE at 0. The type, field, update program and feature program
tables accept writes only while IDLE is 1. Other writes to them get SLVERR and change nothing.
To reprogram these tables, the host clears ENABLE, waits for IDLE, writes the tables and sets
ENABLE again. Reads of these tables are allowed at any time.

4. Frame acceptance
===================

4.1 Checks
----------

Every frame is checked against the reasons in the following table. A frame that fails one is
dropped and counted under the first failing reason in table order, and only there. A dropped
frame produces no message, no record and no change of sequence state.

+-------+------------------+---------------------------------------------------------------------------------+
| Order | Reason (counter) | The frame is dropped when                                                       |
+=======+==================+=================================================================================+
| 1     | DROP_NOT_READY   | its first beat arrived while INIT_DONE or ENABLE was 0, while the block was in  |
|       |                  | reset, or while the ingress buffer was still ending an overrun packet (section  |
|       |                  | 14.3)                                                                           |
+-------+------------------+---------------------------------------------------------------------------------+
| 2     | DROP_RUNT        | it ends before the end of the UDP header, that is before 42 bytes without a     |
|       |                  | VLAN tag or 46 bytes with one                                                   |
+-------+------------------+---------------------------------------------------------------------------------+
| 3     | DROP_ETHERTYPE   | the EtherType is not 0x0800, read at bytes 12-13, or at bytes 16-17 when bytes  |
|       |                  | 12-13 are 0x8100                                                                |
+-------+------------------+---------------------------------------------------------------------------------+
| 4     | DROP_IP_HEADER   | the IPv4 version is not 4 or the IHL is not 5                                   |
+-------+------------------+---------------------------------------------------------------------------------+
| 5     | DROP_IP_CHECKSUM | the ones' complement sum of the ten 16-bit words of the IPv4 header is not      |
|       |                  | 0xFFFF                                                                          |
+-------+------------------+---------------------------------------------------------------------------------+
| 6     | DROP_FRAGMENT    | the MF flag is set or the fragment offset is not 0 (DF is ignored)              |
+-------+------------------+---------------------------------------------------------------------------------+
| 7     | DROP_PROTOCOL    | the IPv4 protocol is not 17 (UDP)                                               |
+-------+------------------+---------------------------------------------------------------------------------+
| 8     | DROP_LENGTH      | the IPv4 total length is below 44 or above 1,500, or the UDP length is not the  |
|       |                  | total length minus 20                                                           |
+-------+------------------+---------------------------------------------------------------------------------+
| 9     | DROP_FILTER      | the pair (IPv4 destination address, UDP destination port) matches no valid      |
|       |                  | filter entry                                                                    |
+-------+------------------+---------------------------------------------------------------------------------+

Only one 802.1Q tag is recognized, with any VLAN ID and priority. A second tag (0x8100 after
the first) or an 802.1ad tag gives DROP_ETHERTYPE. The destination MAC address, the source
addresses and ports, the IPv4 TTL, type of service and identification, and the UDP checksum
are not checked. The frame headers are big-endian, as usual.

A frame that passes every check is a packet. Its UDP payload is UDP length minus 8 bytes
long, at least 16 and at most 1,472 bytes. Bytes of the frame after the IPv4 total length are
padding and are ignored.

4.2 Packet ID and model slot
----------------------------

Every packet gets a 32-bit packet ID. The first packet after reset gets ID 0, and each further
packet gets the next value, wrapping after 0xFFFFFFFF. Dropped frames take no ID. Packets that
are later discarded as duplicates (section 6) do take an ID, so the IDs seen in records can
skip values.

Every packet also gets the model slot that is active at its first beat. All its evaluations
use that slot, whatever happens to the active slot during the packet (section 13.4).

4.3 Frame end
-------------

A packet aborts at its end in the following cases, each counted as given:

+-----------------------------------------------------------------------+------------------+-----------------+
| Case                                                                  | Counter          | Fault           |
+=======================================================================+==================+=================+
| s_axis_tuser_i is 1 on the last beat                                  | PKT_TUSER_ERROR  | none            |
+-----------------------------------------------------------------------+------------------+-----------------+
| The frame ends before the IPv4 total length is reached (length error) | PKT_FORMAT_ERROR | FORMAT          |
+-----------------------------------------------------------------------+------------------+-----------------+
| A format error of the payload (section 5.3)                           | PKT_FORMAT_ERROR | FORMAT          |
+-----------------------------------------------------------------------+------------------+-----------------+
| The ingress buffer overflowed during the packet (section 14.3)        | PKT_OVERRUN      | OVERRUN         |
+-----------------------------------------------------------------------+------------------+-----------------+
| An uncorrectable word was read from the ingress buffer for the packet | PKT_BUFFER_ECC   | ECC_UNCORRECTED |
+-----------------------------------------------------------------------+------------------+-----------------+

A packet with several of these causes counts once under each cause that applies and once in
PKT_ABORTED. The length error and the format errors of the payload are one cause, so a packet
that has several of them counts once in PKT_FORMAT_ERROR and queues one FORMAT fault. A packet
also aborts while a program table is corrupt (section 14.4), counted in PKT_ABORTED only. If
it has none of the causes in the table and is not a duplicate, it also declares a gap
(section 6.2). Every other packet commits (PKT_COMMITTED), except a packet discarded as a
duplicate. A duplicate counts PKT_DUPLICATE, whatever its last beat and length, and neither
PKT_TUSER_ERROR, PKT_FORMAT_ERROR nor PKT_ABORTED, and it queues no FORMAT fault. The ingress
buffer counts its own causes before the packet is classified, so a duplicate that lost beats
to an overrun or read an uncorrectable buffer word also counts PKT_OVERRUN or PKT_BUFFER_ECC
and queues OVERRUN or ECC_UNCORRECTED.

5. Packet and message format
============================

5.1 Packet header
-----------------

The UDP payload of a packet is a 16-byte packet header followed by N messages, back to back
with no padding. Every field of the packet header and of the message header is little-endian.
The packet header is laid out as in the following table.

+--------+------+-----------+-------------------------------------------------------------------------+
| Offset | Size | Field     | Meaning                                                                 |
+========+======+===========+=========================================================================+
| 0      | 1    | PARTITION | sequence stream, 0 to 15                                                |
+--------+------+-----------+-------------------------------------------------------------------------+
| 1      | 1    | FLAGS     | bit 0 RESET (the publisher restarted the partition), other bits ignored |
+--------+------+-----------+-------------------------------------------------------------------------+
| 2      | 2    | COUNT     | number of messages N, 0 for a heartbeat                                 |
+--------+------+-----------+-------------------------------------------------------------------------+
| 4      | 4    | reserved  | ignored                                                                 |
+--------+------+-----------+-------------------------------------------------------------------------+
| 8      | 8    | SEQUENCE  | sequence number S of the first message                                  |
+--------+------+-----------+-------------------------------------------------------------------------+

Message k of the packet (k = 0 to N-1) has sequence number S + k (mod 2^64) and message index
k. The message index appears in signal records.

5.2 Message header
------------------

Every message starts with the 4-byte header in the following table. Message fields follow at
message offsets 4 to L-1.

+--------+------+--------+------------------------------------------------------+
| Offset | Size | Field  | Meaning                                              |
+========+======+========+======================================================+
| 0      | 2    | LENGTH | message length L in bytes, header included, 16 to 64 |
+--------+------+--------+------------------------------------------------------+
| 2      | 1    | TYPE   | message type, 0 to 15 (16 to 255 are unknown types)  |
+--------+------+--------+------------------------------------------------------+
| 3      | 1    | FLAGS  | ignored                                              |
+--------+------+--------+------------------------------------------------------+

A message may start at any byte offset of any beat.

5.3 Format errors
-----------------

A packet with a format error aborts (PKT_FORMAT_ERROR, fault FORMAT). The format errors are:

* PARTITION is 16 or more,
* a message LENGTH below 16 or above 64,
* a message that runs past the end of the payload,
* payload bytes left after message N-1, or a payload that ends before N messages.

The checks apply to every message, including the duplicates that a partial duplicate skips
(section 6). The first three are found at a header. The messages before it have been
processed and stay speculative until the abort retracts them, and no message after it is
processed. The last is found at the end of the payload, after every message was processed. A
packet whose PARTITION is 16 or more processes no message and changes no sequence state.

6. Sequence tracking
====================

6.1 Classification
------------------

The block tracks 16 partitions. For partition p it keeps the expected sequence number E[p] (64
bits), a flag SYNCED[p] and an epoch EPOCH[p] (32 bits). After reset every E[p] and EPOCH[p]
is 0 and every SYNCED[p] is 0. The host reads them in the sequence window (section 15.6).

At the packet header the block computes d = (S - E[p]) mod 2^64, read as a signed 64-bit
number, and classifies the packet by the first matching row of the following table.

+----------------------+-------------------+--------------------+----------------+
| Condition            | Class             | Messages processed | Gapped         |
+======================+===================+====================+================+
| FLAGS.RESET = 1      | restart           | all                | yes            |
+----------------------+-------------------+--------------------+----------------+
| SYNCED[p] = 0        | first packet      | all                | no             |
+----------------------+-------------------+--------------------+----------------+
| d = 0                | in order          | all                | no             |
+----------------------+-------------------+--------------------+----------------+
| d > 0                | gap of d messages | all                | yes            |
+----------------------+-------------------+--------------------+----------------+
| d < 0 and d + N <= 0 | duplicate         | none               | not applicable |
+----------------------+-------------------+--------------------+----------------+
| d < 0 and d + N > 0  | partial duplicate | messages -d to N-1 | no             |
+----------------------+-------------------+--------------------+----------------+

A duplicate is discarded whole. It processes no message, produces no record and changes
nothing, and PKT_DUPLICATE counts it. A partial duplicate skips its first -d messages (each
counted in MSG_DUPLICATE), processes the rest and counts PKT_PARTIAL_DUPLICATE. The skipped
messages keep their indices, so the first processed message has index -d. A skipped message
whose LENGTH fails a check of section 5.3 is not counted in MSG_DUPLICATE. A duplicate is
discarded at its header, so its messages are not checked. A heartbeat (N = 0)
follows the same rules, so it is in order, a gap (which moves E[p]) or a duplicate.
d = -2^63 counts as negative.

6.2 Commit and epoch
--------------------

The sequence state changes only at the end of a packet that aborts for none of the causes in
the table of section 4.3. At the end of such a packet of partition p that is not a duplicate:

* E[p] = S + N (mod 2^64) and SYNCED[p] = 1,
* if the packet is gapped, EPOCH[p] = EPOCH[p] + 1 (mod 2^32), GAPS counts one, the fault
  GAP is queued and IRQ_STATUS.GAP is set.

A packet that aborts for one of those causes changes no sequence state. The next packet of the
partition is therefore classified against the same E[p], and the first packet after reset that
aborts leaves the partition unsynced.

A packet that ends as above but aborts because a program table is corrupt (section 14.4) keeps
its new E[p] and SYNCED[p], although its state updates are discarded. It therefore declares a
gap on its partition. If the packet is not gapped, EPOCH[p] = EPOCH[p] + 1 (mod 2^32), GAPS
counts one, the fault GAP is queued (INDEX the partition, PACKET_ID the packet) and
IRQ_STATUS.GAP is set. A gapped packet has already done so at its end and does not count
again. Either way every instrument of the partition is stale for the messages of later packets
(section 6.3) until a snapshot message or a host clear refreshes it. The declared gap's
GAP fault can follow faults of later packets in the fault queue. Declared gaps take effect in
the order of their packets, so their GAP faults keep that order.

6.3 Staleness
-------------

Every instrument stores an epoch (section 8.2). The effective epoch of a message of partition
p is EPOCH[p] + 1 in a gapped packet and EPOCH[p] otherwise. An instrument is stale for a
message when its stored epoch differs from the message's effective epoch. Inside a gapped
packet every instrument of the partition is therefore stale until a snapshot message in the
packet refreshes it, and after the packet commits the instruments that were not refreshed stay
stale. A stale instrument becomes current again through a snapshot message (section 8.4) or a
host clear (section 8.5). The words of a stale instrument read as missing.

7. Message processing
=====================

7.1 Type table
--------------

Each of the 16 message types has one TYPE register (section 15.7) with the fields in the
following table. A type with ENABLE = 0 is unknown.

+------+--------------+--------------------------------------------------------+
| Bits | Field        | Meaning                                                |
+======+==============+========================================================+
| 0    | ENABLE       | type is known                                          |
+------+--------------+--------------------------------------------------------+
| 1    | EVALUATE     | a message of this type scores the model                |
+------+--------------+--------------------------------------------------------+
| 2    | SNAPSHOT     | a message of this type is a snapshot of its instrument |
+------+--------------+--------------------------------------------------------+
| 7:4  | SYMBOL_FIELD | index of the field that holds the symbol               |
+------+--------------+--------------------------------------------------------+
| 11:8 | MARKER_FIELD | index of the last field the model reads                |
+------+--------------+--------------------------------------------------------+

7.2 Field table
---------------

Each type has 16 FIELD registers, one per field, with the bits in the following table.

+-------+------------+--------------------------------------------------------------------+
| Bits  | Field      | Meaning                                                            |
+=======+============+====================================================================+
| 0     | VALID      | field exists                                                       |
+-------+------------+--------------------------------------------------------------------+
| 6:1   | OFFSET     | byte offset of the field in the message, 4 to 63                   |
+-------+------------+--------------------------------------------------------------------+
| 7     | SIZE8      | 0: 4 bytes, 1: 8 bytes                                             |
+-------+------------+--------------------------------------------------------------------+
| 9:8   | KIND       | 0 unsigned fixed point, 1 signed fixed point, 2 raw FP32, 3 symbol |
+-------+------------+--------------------------------------------------------------------+
| 10    | BIG_ENDIAN | 0: little-endian, 1: big-endian                                    |
+-------+------------+--------------------------------------------------------------------+
| 16:11 | FRAC       | fraction bits, 0 to 63                                             |
+-------+------------+--------------------------------------------------------------------+

A field occupies message bytes OFFSET to OFFSET + size - 1, where size is 4 or 8. A field is
usable when VALID is 1, OFFSET is 4 or more, and the combination of KIND and SIZE8 is legal
(KIND 2 and KIND 3 need SIZE8 = 0). A field that is not usable reads as absent.

7.3 Handover point
------------------

The handover point of a message is H = max(OFFSET + size of the symbol field, OFFSET + size of
the marker field). The message is handed to the model when its byte H - 1 has arrived. Bytes
after it play no part in the message's processing, and they may even be lost to a length
error.

A field is present when it is usable and OFFSET + size <= H. A field that ends after the
handover point is absent even if the message contains it.

The symbol is looked up as soon as the symbol field has arrived, which can be before
byte H - 1. A frame that ends before its IPv4 total length, or loses its end to an ingress
buffer overrun (section 14.3), can therefore cut a message after its lookup. Such a message is
never handed to the model, so it makes no state update and no evaluation and is not counted in
EVAL_SUPPRESSED. Its lookup counts and reports its ECC events as any lookup does (sections
7.5, 8.7 and 14.4). A lookup that resolves also reads the UPDATE and FEATURE words of the
type, and the instrument's version is written into the SCB unchanged, so it can take an armed
SCB flip. The packet aborts at its end, which discards that version. A message cut before its
symbol field has arrived makes no lookup. Once its four header bytes have arrived, a message
is counted in MESSAGES and checked against the first two rows of section 7.5 however little
of it follows.

7.4 Conversion
--------------

A present field is converted to FP32 as in the following table. Multi-byte values are read in
the byte order the field's BIG_ENDIAN bit selects.

+------+-------+-----------------------------------------------------+
| KIND | SIZE8 | Value                                               |
+======+=======+=====================================================+
| 0    | 0     | ui32_to_f32(v) times 2^-FRAC                        |
+------+-------+-----------------------------------------------------+
| 0    | 1     | ui64_to_f32(v) times 2^-FRAC                        |
+------+-------+-----------------------------------------------------+
| 1    | 0     | i32_to_f32(v) times 2^-FRAC                         |
+------+-------+-----------------------------------------------------+
| 1    | 1     | i64_to_f32(v) times 2^-FRAC                         |
+------+-------+-----------------------------------------------------+
| 2    | 0     | the 32 bits unchanged (FRAC ignored), NaNs included |
+------+-------+-----------------------------------------------------+
| 3    | 0     | ui32_to_f32(v) times 2^-FRAC                        |
+------+-------+-----------------------------------------------------+

The integer conversion rounds to nearest, ties to even. The scaling by 2^-FRAC is exact
because the result is zero or a normal number, so it only lowers the exponent. Zero converts to
+0. The conversion raises no flag that is seen at the ports.

7.5 Message outcome
-------------------

A message that the framing rules deliver (not a duplicate and not after a format error) is
checked in the order of the following table. A message skipped under one of these reasons
counts there and has no further effect, so it makes no lookup, no state update and no
evaluation.

+-------+------------------------+---------------------------------------------------------------------------+
| Order | Counter                | The message is skipped when                                               |
+=======+========================+===========================================================================+
| 1     | MSG_UNKNOWN_TYPE       | TYPE is 16 or more, or the type's ENABLE is 0                             |
+-------+------------------------+---------------------------------------------------------------------------+
| 2     | MSG_FORMAT             | the symbol field or the marker field is not usable, the symbol field is   |
|       |                        | not KIND 3, or H > L                                                      |
+-------+------------------------+---------------------------------------------------------------------------+
| 3     | MSG_UNKNOWN_SYMBOL     | the symbol value is 16,384 or more, or its symbol table entry is not      |
|       |                        | valid                                                                     |
+-------+------------------------+---------------------------------------------------------------------------+
| 4     | MSG_PARTITION_MISMATCH | the entry's PARTITION differs from the packet's PARTITION                 |
+-------+------------------------+---------------------------------------------------------------------------+

The symbol value is the raw 32-bit value of the symbol field. A message that passes these
checks resolves to the instrument slot of its symbol table entry. The symbol field is also a
field value like the others (section 7.4).

8. Instrument state
===================

8.1 Symbol table
----------------

The symbol table has 16,384 entries, each with VALID, SLOT (10 bits) and PARTITION (4 bits).
It maps a symbol to an instrument slot below INSTRUMENTS and to the partition that publishes
it. After reset every entry is invalid. The host writes entries through SYMBOL_INDEX and
SYMBOL_ENTRY (section 15.8), at any time.

8.2 State
---------

Each instrument has 16 FP32 state words w[0] to w[15], a valid bit per word and a 32-bit
stored epoch. After reset every word is invalid with value 0 and every epoch is 0. A state
word is missing for a message when it is invalid or the instrument is stale (section 6.3).

8.3 Update program
------------------

Each type has an update program of 16 entries, one per state word. Each entry holds an
operation, a source field and two BF16 coefficients (section 15.9), as follows:

+--------+-------+------------------------------------------------------------------+
| OP     | Name  | New value of w when x is present and s is not missing            |
+========+=======+==================================================================+
| 0      | none  | w is unchanged                                                   |
+--------+-------+------------------------------------------------------------------+
| 1      | store | x                                                                |
+--------+-------+------------------------------------------------------------------+
| 2      | min   | x if x <tot s, else s                                            |
+--------+-------+------------------------------------------------------------------+
| 3      | max   | x if s <tot x, else s                                            |
+--------+-------+------------------------------------------------------------------+
| 4      | ewma  | f32_mulAdd(bf16_to_f32(BETA), s, f32_mul(bf16_to_f32(ALPHA), x)) |
+--------+-------+------------------------------------------------------------------+
| 5 to 7 | none  | w is unchanged                                                   |
+--------+-------+------------------------------------------------------------------+

Here x is the value of field SRC of the message and s is the value of w before the message.
The rules around the table are:

* If x is absent, w is unchanged.
* If x is present and s is missing, w = x for every operation from 1 to 4.
* Every word that an operation from 1 to 4 writes becomes valid.
* Every entry reads the value of its own word before the message, so the 16 entries act at
  once.
* The EWMA is rounded twice. f32_mul rounds ALPHA times x, and f32_mulAdd rounds
  BETA times s plus that product once. ALPHA and BETA are not required to sum to 1.

A message that is not a snapshot and whose instrument is stale updates nothing, and its
instrument's words read as missing before and after the message. A message that is not a
snapshot and whose instrument is not stale applies its type's update program.

8.4 Snapshot
------------

A snapshot message (type with SNAPSHOT = 1) first makes every word of its instrument invalid.
It then applies its type's update program with every s missing, so each present source is
stored as is. Finally it sets the instrument's stored epoch to the message's effective epoch.
This happens whether or not the instrument was stale.

8.5 Host operations
-------------------

The host clears or reads one instrument through the COMMAND register, with the symbol in
COMMAND_ARG (section 15.3). A host operation looks up the symbol like a message but ignores
the partition check. For an unknown symbol it does nothing and a HOST_READ returns
RESULT_VALID = 0.

* HOST_CLEAR makes every word of the instrument invalid and sets its stored epoch to the
  current EPOCH of the partition in its symbol table entry. It counts one state write.
* HOST_READ returns the instrument's committed state in STATE_VALID, STATE_EPOCH and
  STATE_WORD (section 15.8). An invalid word reads as 0. It counts one state read.

A host operation is placed between two packets, never inside one, in order with the
messages. It acts on the newest committed state, including packets that have committed but
whose state is still being written to memory. COMMAND_STATUS.BUSY is 1 from the command until
the operation is done. Every packet that was completely framed when the command was written
comes before the operation, and every packet whose first beat arrives after BUSY falls comes
after it. Packets between these two points may fall on either side. A packet whose last beat
arrived 1,000 cycles or more before the command was written has always been framed by then.
Host operations are performed whether or not ENABLE is set. HOST_OPS counts every HOST_CLEAR
and HOST_READ that is performed, unknown symbols included.

8.6 Speculation, commit and abort
---------------------------------

The state updates of a packet are visible to the later messages of the same packet at once. A
packet's first state lookup waits until the previous packet has committed or aborted, so a
packet only reads committed state and its own updates. When a packet commits, all its updates
become committed together. When it aborts, all its updates are discarded and its instruments
return to the state they had before the packet. Seen at the ports:

* committed state changes only at the end of a committing packet, by a host clear, or by the
  rewrite of an uncorrectable state row (section 14.4),
* a host read never returns a speculative value,
* the signals of a packet are sent as soon as they are scored, without waiting for the
  packet's end, and its confirm or retract record follows them (section 12.3).

8.7 State access counting
-------------------------

STATE_READS and STATE_WRITES count the state memory accesses by the following rule, which
depends only on the message sequence and never on timing:

* One read for each pair of a packet and an instrument, made by the first message of the
  packet that resolves to that instrument (section 7.5), whatever its type, in committing and
  aborting packets alike. Later messages of the same packet for that instrument do not read.
* One read for each HOST_READ of a known symbol.
* One write for each pair of a committing packet and an instrument that the packet modified.
  A packet modifies an instrument when one of its messages for it is a snapshot, or applies an
  update entry with OP 1 to 4 whose source field is present to an instrument that is not stale.
* One write for each HOST_CLEAR of a known symbol.
* Aborting packets write nothing. Scrub reads, scrub write-backs and rewrites after errors are
  not counted.

A message that finds its MAP word lost (section 14.4) counts one read even when it is not the
first of its pair, and in a committing packet the version it opens counts one write, besides
the write of the pair's earlier version if the packet modified that one before. A snapshot
counts as modifying only when its version was readable. The repeated reads of a lookup that
waits for room are not counted.

8.8 Versions in flight
----------------------

Every message that resolves writes its instrument's new version into the speculative context
buffer (SCB), and a later message of the same packet for that instrument continues from it.
The later message takes the version from the active context (section 18), from the write
still in flight, or by reading the SCB entry. The words are the same in each case, so the
choice is seen only through a flip injected into that entry (section 14.6). A read of the
entry finds the flip and acts as section 14.4 gives for an SCB entry, while the other two
ways leave it unread. Either way the later message's own version then replaces the entry.

The choice depends on the messages between the two that make a lookup. These are the
messages that pass the first two checks of section 7.5, whether they then resolve or are
skipped as MSG_UNKNOWN_SYMBOL or MSG_PARTITION_MISMATCH. The rule is given in the following
table.

+----------------------------------------------+----------------------------------------------+
| Messages between that make a lookup          | The later message takes the version          |
+==============================================+==============================================+
| none that resolves to another instrument     | from the active context, never from the SCB  |
+----------------------------------------------+----------------------------------------------+
| exactly one, resolving to another instrument | in flight or from the SCB, order free        |
+----------------------------------------------+----------------------------------------------+
| two or more, at least one resolving to       | from the SCB                                 |
| another instrument                           |                                              |
+----------------------------------------------+----------------------------------------------+

Once two lookups lie between them, the later message therefore always reads the written
version. With exactly one lookup between, the outcome depends on the lengths of the three
messages, the input rate and internal stalls. The bound is counted in lookups and
not in cycles at the input, because messages that wait in the ingress buffer reach the
context manager closer together than they arrived. A message whose MAP word is lost (section
14.4) opens a new version and takes none of these.

9. Arithmetic
=============

Every FP32 operation of the block rounds to nearest, ties to even, handles subnormal inputs and
outputs, and detects tininess after rounding. Its results and flags are those of Berkeley
SoftFloat 3 with the RISC-V specialization (f32_add, f32_sub, f32_mul, f32_mulAdd,
bf16_to_f32, ui32_to_f32, i32_to_f32, ui64_to_f32, i64_to_f32). In particular:

* Every NaN that an arithmetic operation produces is the quiet NaN 0x7FC00000, whatever NaNs
  it was given. A signalling NaN input raises invalid.
* Store, min, max, copy and the raw FP32 field kind move bits unchanged and never quieten a NaN.
* bf16_to_f32 is exact for every BF16 value that is not a NaN. A NaN coefficient makes the
  EWMA result 0x7FC00000.

The total order <tot is that of IEEE 754 totalOrder, made strict. For an FP32 bit pattern a,
let key(a) be a with bit 31 set when bit 31 of a is 0, and the bitwise complement of a when
bit 31 of a is 1. Then a <tot b exactly when key(a) < key(b) as unsigned numbers. The order
runs from negative NaNs through -inf, the negative numbers, -0, +0, the positive numbers and
+inf to positive NaNs.

The 5-bit IEEE flag vector is {invalid, infinite, overflow, underflow, inexact}, with invalid in
bit 4 and inexact in bit 0, as SoftFloat orders its flags (infinite is the divide-by-zero flag).

10. Features
============

10.1 Feature program
--------------------

Every message that resolves and whose type has EVALUATE = 1 computes 64 features from its
fields and its instrument's state. Each feature j has one FEATURE register (section 15.9) with
an operation OP and two operands A and B. The operand codes are given in the following table.

+----------+-------------------------------------------+-------------------------------------------+
| Code     | A                                         | B                                         |
+==========+===========================================+===========================================+
| 0 to 15  | field (code)                              | field (code)                              |
+----------+-------------------------------------------+-------------------------------------------+
| 16 to 31 | state word (code - 16) before the message | state word (code - 16) before the message |
+----------+-------------------------------------------+-------------------------------------------+
| 32 to 47 | state word (code - 32) after the message  | not available (B has 5 bits)              |
+----------+-------------------------------------------+-------------------------------------------+
| 48 to 63 | always missing                            | not available                             |
+----------+-------------------------------------------+-------------------------------------------+

"Before the message" is the value that the message's update program reads, and "after the
message" the value that it leaves, which for an entry that changed nothing is the value
before. For a snapshot every word before the message is missing. A state word is missing when
it is missing in the sense of section 8.2 at that point.

The operations are given in the following table.

+------+-----------+-----------------------+---------------+
| OP   | Name      | Value                 | Operands read |
+======+===========+=======================+===============+
| 0    | off       | missing               | none          |
+------+-----------+-----------------------+---------------+
| 1    | copy      | A                     | A             |
+------+-----------+-----------------------+---------------+
| 2    | delta     | f32_sub(A, B)         | A, B          |
+------+-----------+-----------------------+---------------+
| 3    | min       | A if A <tot B, else B | A, B          |
+------+-----------+-----------------------+---------------+
| 4    | max       | A if B <tot A, else B | A, B          |
+------+-----------+-----------------------+---------------+
| 5    | imbalance | see below             | A, B          |
+------+-----------+-----------------------+---------------+
| 6, 7 | off       | missing               | none          |
+------+-----------+-----------------------+---------------+

A feature is missing in each of the following cases, and in no other:

* its operation is off (OP 0, 6 or 7),
* its operation is 2 to 5 and A is 32 or more, or A is 48 to 63,
* an operand it reads is a field that is absent (not usable, or ending after the handover
  point, section 7.3),
* an operand it reads is a state word that is invalid at that point, which includes every
  word before a snapshot and every word that a snapshot's program does not write,
* an operand it reads is a state word and the instrument is stale (for a message that is not
  a snapshot),
* it is an imbalance whose sum is a zero, a subnormal, an infinity or a NaN (section 10.2).

A missing feature has value 0 and its missing bit set. NaN is a value, not a missing feature.
A message that is skipped (section 7.5) computes no features at all.

The program words that a message reads (section 14.5) are corrected for that message, and
each correctable word is written back in the following cycle. A host access to the UPDATE or
FEATURE registers waits for that write-back, so a host write to the same word is performed
after it and stands.

10.2 Imbalance
--------------

The imbalance feature approximates (A - B) / (A + B), scaling the difference by a power of
two instead of dividing it. With d = f32_sub(A, B) and t = f32_add(A, B):

* If t is a zero, a subnormal, an infinity or a NaN, the feature is missing.
* Otherwise let e be the biased exponent of t (1 to 254) and P the FP32 power of two 2^(127-e),
  whose bit pattern is (254 - e) << 23 for e up to 253 and 0x00400000 for e = 254. The feature
  is f32_mul(d, P).

The result lies within a factor of two of the true ratio and keeps its sign.

10.3 Evaluation requests
------------------------

Each evaluating message that resolves produces one evaluation request carrying its 64
features and missing bits, its instrument, symbol, packet ID, message index and model slot.
The request enters the evaluation queue of 4 entries. If the queue is full, the evaluation is
dropped (EVAL_DROPPED, fault EVAL_QUEUE_FULL), while the message's state update is kept. An
evaluating message whose state version is unreadable (an uncorrectable STATE row, SCB entry or
MAP word, section 14.4), or that arrives while a program table is corrupt, produces no request
and counts EVAL_SUPPRESSED.

Packet-end tokens pass through the same queue in order with the requests, in a token FIFO
of 4 beside it that holds the feature unit when it is full. A token leaves the queue once the
requests ahead of it have been issued and the leaf and reduction unit has room for it (section
18), and the requests behind it wait until it has left. A burst of packet ends behind
evaluations can therefore fill the queue and drop later requests by the rule above.

EVALUATIONS counts every request produced, dropped ones included. Each counted request then
ends in exactly one of three ways. It is dropped (EVAL_DROPPED), it is suppressed
(EVAL_SUPPRESSED_MODEL when its model slot cannot be used or its evaluation queue entry is
uncorrectable, EVAL_SUPPRESSED_ECC when an uncorrectable node, leaf or threshold word was read
for it), or its score is compared with the thresholds (section 12.1).

11. Trees and score
===================

11.1 Node and leaf format
-------------------------

The ensemble has 128 trees of depth 6. Tree t has nodes 0 to 62 in heap order, where node i is
at level floor(log2(i+1)) and its children are node 2i+1 (left) and node 2i+2 (right). Each node
holds a threshold (FP32), a feature index (6 bits) and a default direction (DEFAULT_RIGHT). The
64 leaves of a tree are numbered 0 to 63 from left to right at level 6, and each holds an FP32
value.

11.2 Traversal
--------------

Each tree starts at node 0. At a node whose FEATURE field is j, let f be feature j and T the
node's threshold. Then:

* if f is missing or f is a NaN, the tree goes right when DEFAULT_RIGHT is 1 and left when it
  is 0,
* otherwise the tree goes left when f <tot T and right otherwise.

So -0 goes left at a threshold of +0, a value equal to the threshold goes right, and a NaN
threshold sends every non-NaN feature left when it is positive and right when it is negative.
If the node at level k sits at position p of its level, the next node sits at position 2p
(left) or 2p+1 (right) of level k+1, and after six levels the position is the leaf index.

11.3 Score
----------

The score is the sum of the 128 leaf values L[0] to L[127] (L[t] from tree t) as a balanced
binary tree in tree order:

* s1[i] = L[2i] + L[2i+1] for i = 0 to 63,
* s2[i] = s1[2i] + s1[2i+1] for i = 0 to 31, and so on to s6[0] and s6[1],
* score = s6[0] + s6[1].

Every addition is f32_add, rounded to nearest even. The order is never rearranged. The score's
flags are the OR of the flags of all 127 additions. A tree whose model has fewer levels is
padded by the host software, because the block always walks six levels.

12. Decision and records
========================

12.1 Signal rule
----------------

Each instrument has an upper threshold UPPER and a lower threshold LOWER (FP32). After reset
UPPER is +inf (0x7F800000) and LOWER is -inf (0xFF800000), so nothing signals. A score that is
compared (section 10.3) signals as follows, with ordinary IEEE comparisons:

* if the score is a NaN, there is no signal, and NAN_SCORES counts it,
* else if score > UPPER, a signal with SIDE 0 (high),
* else if score < LOWER, a signal with SIDE 1 (low),
* otherwise no signal.

A NaN threshold therefore never signals, +0 and -0 compare equal, and +inf is not above an
UPPER of +inf.

12.2 Record formats
-------------------

Each record is two 64-bit beats. Beat 0 has the fields in the following table.

+-------+------------+---------------------------------------------------------------+-----------------------+
| Bits  | Field      | Signal                                                        | Confirm and retract   |
+=======+============+===============================================================+=======================+
| 7:0   | KIND       | 0x01                                                          | 0x02 confirm, 0x03    |
|       |            |                                                               | retract               |
+-------+------------+---------------------------------------------------------------+-----------------------+
| 8     | DROPPED    | one or more records were dropped since the previous record    | same                  |
|       |            | was queued                                                    |                       |
+-------+------------+---------------------------------------------------------------+-----------------------+
| 9     | SIDE       | 0 high, 1 low                                                 | 0                     |
+-------+------------+---------------------------------------------------------------+-----------------------+
| 10    | MODEL_SLOT | slot used for the score                                       | 0                     |
+-------+------------+---------------------------------------------------------------+-----------------------+
| 15:11 | FLAGS      | score flags, bit 15 invalid, 14 infinite, 13 overflow, 12     | 0                     |
|       |            | underflow, 11 inexact                                         |                       |
+-------+------------+---------------------------------------------------------------+-----------------------+
| 23:16 | MSG_INDEX  | index of the message in its packet                            | 0                     |
+-------+------------+---------------------------------------------------------------+-----------------------+
| 31:24 | reserved   | 0                                                             | 0                     |
+-------+------------+---------------------------------------------------------------+-----------------------+
| 63:32 | PACKET_ID  | packet ID                                                     | packet ID             |
+-------+------------+---------------------------------------------------------------+-----------------------+

Beat 1 of a signal record has the fields in the following table.

+-------+------------+---------------------------------------+
| Bits  | Field      | Meaning                               |
+=======+============+=======================================+
| 31:0  | SCORE      | FP32 score                            |
+-------+------------+---------------------------------------+
| 45:32 | SYMBOL     | symbol value of the message (14 bits) |
+-------+------------+---------------------------------------+
| 47:46 | reserved   | 0                                     |
+-------+------------+---------------------------------------+
| 57:48 | INSTRUMENT | instrument slot                       |
+-------+------------+---------------------------------------+
| 63:58 | reserved   | 0                                     |
+-------+------------+---------------------------------------+

Beat 1 of a confirm or retract record carries in bits 7:0 the number of signal records of the
packet that were queued. Its other bits are 0.

12.3 Record order
-----------------

Records leave in packet order, and the records of a packet leave in message order. A packet
that queued at least one signal gets exactly one confirm (the packet committed) or retract
(it aborted) after its last signal, when its end has passed through the block. A packet with
no queued signal gets no confirm and no retract, even if some of its signals were dropped.
SIGNALS, CONFIRMS and RETRACTS count the records queued.

12.4 Output FIFO and drops
--------------------------

The output FIFO holds 32 records. A record occupies its entry until its second beat has been
transferred. One entry is reserved for every packet that has queued a signal and whose confirm
or retract is not yet queued. With free = 32 minus the number of occupied entries and reserved
the number of reserved entries:

* a packet's first signal is queued only if free - reserved >= 2,
* a later signal of the packet is queued only if free - reserved >= 1,
* a confirm or retract is always queued, using its packet's reservation.

A signal that cannot be queued is dropped. RECORDS_DROPPED counts it, the fault OUTPUT_FULL is
queued, and the next record queued (of any kind) has DROPPED = 1.

13. Model store
===============

13.1 Slots
----------

The block holds two model slots, 0 and 1. One is active, and a packet's evaluations use the
slot that was active at its first beat. After reset slot 0 is active, neither slot is verified
and every slot holds zeros. A slot can be used for evaluation while it is verified and not
retired, and an evaluation whose slot cannot be used is suppressed (EVAL_SUPPRESSED_MODEL).

The host writes the inactive slot only, one node or leaf per MODEL_CMD write (section 15.10).
A node is written as its threshold (MODEL_DATA0) and its control word (MODEL_DATA1, FEATURE in
bits 5:0 and DEFAULT_RIGHT in bit 8). The other bits of the control word are not stored and
read back as 0. A leaf is written as its value (MODEL_DATA0). Any write to a slot clears its
VERIFIED flag, fails a verify of it that is running, and cancels a pending activation of it
at once (ACTIVATE_PENDING clears and ACTIVATE_REFUSED is set).

13.2 CRC walk
-------------

VERIFY computes a CRC-32 over the inactive slot and compares it with MODEL_CRC. The CRC is that
of zlib crc32 (polynomial 0x04C11DB7 reflected, initial value and final XOR 0xFFFFFFFF) over
97,280 bytes in the following order:

* for tree 0 to 127:

  * for node 0 to 62: the threshold (4 bytes, little-endian), then the control word (4 bytes,
    little-endian, with the reserved bits 0),
  * then for leaf 0 to 63: the value (4 bytes, little-endian).

The CRC of a slot of all zeros is therefore that of 97,280 zero bytes.

13.3 Commands
-------------

The model commands are written to MODEL_CMD. Their effects are given in the following table.

+-------+----------+-----------------------------------------------------+-----------------------------------+
| Code  | Command  | Effect                                              | Refused with SLVERR when          |
+=======+==========+=====================================================+===================================+
| 1     | WRITE    | writes MODEL_DATA0 (and MODEL_DATA1 for a node) to  | the slot in MODEL_ADDR is active, |
|       |          | the node or leaf at MODEL_ADDR, before the write    | or still has evaluations in       |
|       |          | response                                            | flight, or a node index is 63     |
+-------+----------+-----------------------------------------------------+-----------------------------------+
| 2     | READ     | reads the node or leaf at MODEL_ADDR into           | a node index is 63                |
|       |          | MODEL_DATA0 and MODEL_DATA1 before the write        |                                   |
|       |          | response, and sets READ_UE when the word was        |                                   |
|       |          | uncorrectable. A READ of a leaf sets MODEL_DATA1    |                                   |
|       |          | to 0.                                               |                                   |
+-------+----------+-----------------------------------------------------+-----------------------------------+
| 3     | VERIFY   | clears VERIFIED, VERIFY_DONE and VERIFY_PASS of the | a verify is running, or an        |
|       |          | inactive slot and starts the walk (BUSY = 1)        | activation is pending, or the     |
|       |          |                                                     | inactive slot still has           |
|       |          |                                                     | evaluations in flight             |
+-------+----------+-----------------------------------------------------+-----------------------------------+
| 4     | ACTIVATE | the inactive slot becomes active at the next frame  | never (see below)                 |
|       |          | start, if it is verified                            |                                   |
+-------+----------+-----------------------------------------------------+-----------------------------------+
| 5     | REVERT   | the same as ACTIVATE, used to go back to the        | never (see below)                 |
|       |          | previous slot while it is still verified            |                                   |
+-------+----------+-----------------------------------------------------+-----------------------------------+
| other |          | none                                                | always                            |
+-------+----------+-----------------------------------------------------+-----------------------------------+

A read of the active slot waits for free cycles of its banks, which can take a few hundred
cycles at line rate (section 14.2). A verify walk ends with VERIFY_DONE = 1, sets IRQ_STATUS.VERIFY_DONE and
writes the CRC it computed to MODEL_CRC_RESULT. VERIFY_PASS and VERIFIED are set when the CRC
matches MODEL_CRC as it stands when the walk ends, so a write of MODEL_CRC during the walk
applies to it. A walk that finds an uncorrectable word, or that a write to the slot cancels,
ends at once with VERIFY_DONE = 1, VERIFY_PASS = 0 and MODEL_CRC_RESULT = 0. A failed verify
queues the fault VERIFY_FAILED.

An uncorrectable word of the slot that another reader finds while the walk runs (a READ or
the scrub) ends the walk in the same way. The walk reads
no word after it ends, so a word that it has not reached is counted once in ECC_UNCORRECTABLE
and enters one ECC_UNCORRECTED fault, both from the reader that found it. The failed walk adds
VERIFY_FAILED, and the two entries can enter the fault queue in either order. VERIFIED stays
clear, as VERIFY cleared it. No activation can be pending while a walk runs, and an ACTIVATE
of the slot is refused until a later walk passes. A word found after the walk has ended clears
VERIFIED (section 13.5) and leaves VERIFY_PASS and MODEL_CRC_RESULT as the walk set them.

A node or leaf shares its stored word with its sibling (nodes 2i + 1 and 2i + 2, leaves 2i and
2i + 1), so a WRITE other than of the root node reads the word and writes it back with the new
node or leaf. When that read finds the word uncorrectable, the sibling is stored as its empty
value (a node as threshold +0 with control word 0, a leaf as +0), and the word is written with
valid check bits. The read is counted in ECC_UNCORRECTABLE of its array and queues
ECC_UNCORRECTED with ARRAY NODE or LEAF, the INDEX of the first node or leaf of the word in
MODEL_ADDR layout and PACKET_ID 0, as a READ that finds an uncorrectable word does. The WRITE
is answered with OKAY, clears VERIFIED as every write does, and leaves READ_UE unchanged. A
correctable sibling is stored corrected.

13.4 Activation
---------------

ACTIVATE and REVERT check the inactive slot when they are written. If it is not verified, or
is retired, ACTIVATE_REFUSED is set and nothing else changes. Otherwise ACTIVATE_PENDING is set
and ACTIVATE_REFUSED cleared. A further ACTIVATE or REVERT while one is pending changes
nothing. The swap takes place at the first frame start at the input (the first beat of any
frame, dropped or not) after the command was performed, and the frame that starts there uses
the new slot. VERIFIED is checked again at that moment. If the slot has lost it, the swap does
not take place, ACTIVATE_PENDING clears and ACTIVATE_REFUSED is set. A successful swap clears
ACTIVATE_PENDING and RETIRED.

The slot that was active keeps its VERIFIED flag and becomes the inactive slot. Packets already
in flight keep the slot they started with. A slot has evaluations in flight from the first beat
of a packet that uses it until the end of that packet has passed the tree array, behind the
packet's last evaluation, or until the packet is discarded as a duplicate. This holds for a
packet without evaluations as well. WRITE and VERIFY of the slot are refused until then, and
software observes the end as a WRITE or VERIFY that no longer gets SLVERR.

13.5 Retire
-----------

An uncorrectable node or leaf word, found by an evaluation, the scrubber, a READ, the read of
a WRITE or a verify walk, affects its slot as follows:

* In the active slot, the slot is retired: VERIFIED is cleared, RETIRED is set, the fault
  SLOT_RETIRED is queued and IRQ_STATUS.RETIRED is set. The evaluation that found it is
  suppressed, and every later evaluation of that slot is suppressed, including one that had
  already started in the trees. Evaluations stay suppressed until the host activates a
  verified slot.
* In the inactive slot, VERIFIED is cleared, and a running verify walk of the slot fails
  (section 13.3). A pending activation of that slot is refused at the next frame start
  (section 13.4).

A packet keeps its slot after a swap (section 13.4), so its evaluations can read a slot that
has just become inactive. An evaluation that finds an uncorrectable word there is suppressed
(EVAL_SUPPRESSED_ECC), and the word is counted and queued as ECC_UNCORRECTED with the packet's
ID, as for any reader. The slot is affected as an inactive slot. It loses VERIFIED but is not
retired, and neither SLOT_RETIRED nor IRQ_STATUS.RETIRED follows. The packet's later
evaluations, including those that had already started in the trees, are suppressed
(EVAL_SUPPRESSED_MODEL).

SLOT_RETIRED carries the packet ID of the evaluation whose read found the word, and 0 when a
scrub, host or walk read found it. When several uncorrectable words of the slot are found in
one cycle, the packet is taken from the NODE words before the LEAF words. Among NODE words an
evaluation's word is taken before a scrub, host or walk read, and among evaluations the lowest
lane, then the lowest level.

A correctable word is corrected for its use and written back (section 14.2).

14. Memory protection and errors
================================

14.1 Arrays
-----------

Every array word of the block carries SECDED check bits (an extended Hamming code that
corrects one bit and detects two). Every read checks and corrects the word. The arrays, their
identifiers (used in fault entries, the ECC counters and error injection) and their values
after initialization are given in the following table.

+----+-------------+------------------------------------------------+----------+
| Id | Array       | Empty value after reset                        | Scrubbed |
+====+=============+================================================+==========+
| 0  | FILTER      | every entry invalid, address 0                 | yes      |
+----+-------------+------------------------------------------------+----------+
| 1  | INGRESS_BUF | not initialized, holds no data between packets | no       |
+----+-------------+------------------------------------------------+----------+
| 2  | TYPE        | 0 (every type unknown)                         | yes      |
+----+-------------+------------------------------------------------+----------+
| 3  | FIELD       | 0 (every field absent)                         | yes      |
+----+-------------+------------------------------------------------+----------+
| 4  | SYMBOL      | 0 (every entry invalid, SLOT and PARTITION 0)  | yes      |
+----+-------------+------------------------------------------------+----------+
| 5  | STATE       | every word invalid with value 0, epoch 0       | yes      |
+----+-------------+------------------------------------------------+----------+
| 6  | SCB         | not initialized, holds no data between packets | no       |
+----+-------------+------------------------------------------------+----------+
| 7  | UPDATE      | 0 (every operation none)                       | yes      |
+----+-------------+------------------------------------------------+----------+
| 8  | FEATURE     | 0 (every feature off)                          | yes      |
+----+-------------+------------------------------------------------+----------+
| 9  | EVAL_QUEUE  | not initialized                                | no       |
+----+-------------+------------------------------------------------+----------+
| 10 | NODE        | 0 (threshold +0, feature 0, default left)      | yes      |
+----+-------------+------------------------------------------------+----------+
| 11 | LEAF        | +0                                             | yes      |
+----+-------------+------------------------------------------------+----------+
| 12 | THRESHOLD   | UPPER +inf, LOWER -inf                         | yes      |
+----+-------------+------------------------------------------------+----------+
| 13 | OUT_FIFO    | not initialized                                | no       |
+----+-------------+------------------------------------------------+----------+
| 14 | FAULT_QUEUE | not initialized                                | no       |
+----+-------------+------------------------------------------------+----------+
| 15 | MAP         | every word empty                               | yes      |
+----+-------------+------------------------------------------------+----------+

The arrays that are not initialized are written before they are read. MAP holds one word per
instrument that names the instrument's newest entries in the speculative context buffer (SCB).
A lookup reads the instrument's MAP word and STATE row together.

14.2 Scrub and write-back
-------------------------

Each scrubbed array is read in the background, one word every SCRUB_INTERVAL cycles (64 after
reset), using cycles in which its port is free. SCRUB_INTERVAL = 0 stops the scrub. The UPDATE
array is read at most one word every 2 cycles, because the cycle after each read is kept for
its write-back, and the FEATURE array is not scrubbed in that cycle either.

The NODE and LEAF arrays are read in steps that cover every lane at once. A NODE step reads
pair word i of the six node banks of one slot in every lane, level k in the k-th cycle after
the step starts, and skips the levels whose banks hold i words or fewer. A LEAF step reads word
i of the leaf bank of one slot in every lane. The index i runs over the words of the largest
bank, slot 0 first. A NODE step starts in a cycle in which level 0 of its slot is not read by
a tree, and a LEAF step in a cycle in which no issue slot of its slot is fetching leaves, so a
step follows an issue cycle down the levels and meets no evaluation read. The steps of a pass
are given in the following table.

+--------------------------------------+------------+-----------+
| Steps of one pass                    | LANES = 16 | LANES = 4 |
+======================================+============+===========+
| NODE, per slot (level 5 bank words)  | 128        | 512       |
+--------------------------------------+------------+-----------+
| LEAF, per slot (leaf bank words)     | 256        | 1,024     |
+--------------------------------------+------------+-----------+

The inactive slot's banks are free in nearly every cycle. The active slot's banks are free only
in issue cycles that carry no tree, and the tree array leaves one free when it must. When a
scrub step, a host read or a write-back of the active slot's node or leaf banks has waited 512
cycles, the next evaluation start is delayed by one cycle (a bubble, counted in SCRUB_BUBBLES).
A waiting host read or write-back takes the bubble before the scrub. Bubbles are at least 512
cycles apart, so they take at most one issue cycle in 512. A host read of the active slot
waits at most 512 + 128 / LANES + 16 cycles for its bank unless a write-back of the same bank
waits beside it.

With every issue cycle wanted and SCRUB_INTERVAL = S, a step of the active slot starts at most
S + 128 / LANES + 530 cycles after the one before it. A LEAF step of the inactive slot starts S
cycles after the one before it and a NODE step max(S, 8) cycles after it, while no other access
of the array waits and no evaluation reads the slot. A pass of the LEAF array, the longer one,
therefore takes at most the number of cycles in the following table, which is below 10 ms at
both sizes. Each host read and write-back of the active slot's banks can add one step time.

+--------------------------------------+----------------------+----------------------+
| Longest NODE or LEAF pass            | LANES = 16           | LANES = 4            |
+======================================+======================+======================+
| any S                                | 256 (2S + 538)       | 1,024 (2S + 562)     |
+--------------------------------------+----------------------+----------------------+
| S = 64, at 320 MHz                   | 170,496 (0.53 ms)    | 706,560 (2.21 ms)    |
+--------------------------------------+----------------------+----------------------+

A correctable word found by any read is corrected for that read, and the corrected word is
written back. The write-back is cancelled when any other write reached the same word between
the read and the write-back (a host write, a commit, a rewrite after an error), so a
write-back never restores old data. The same rule applies to the rewrites after an
uncorrectable word in the next section. The node and the leaf banks each hold one write-back
at a time (for NODE one pair word in any set of lanes). A correctable word found while it is
occupied, or beside a lower lane's word in one LEAF step, is corrected for its read only and is
written back when a later read finds it again.

14.3 Ingress buffer overrun
---------------------------

The ingress buffer (256 beats) absorbs internal stalls. Within the rates of section 17 it
never fills. If it does fill, the beat that finds it full and the rest of that frame are lost,
and the packet aborts (PKT_OVERRUN, fault OVERRUN). A frame that starts before that packet's
end has been passed on is dropped whole (DROP_NOT_READY).

14.4 Error actions
------------------

Every error is counted, and the ones with a fault code in the following table also enter the
fault queue. The table gives the action for each.

+------------------+--------------------------------------------------------------------+--------------------+
| Event            | Action                                                             | Fault              |
+==================+====================================================================+====================+
| Correctable word | corrected inline, written back unless cancelled                    | ECC_CORRECTED      |
| in any array     |                                                                    |                    |
+------------------+--------------------------------------------------------------------+--------------------+
| Uncorrectable    | the entry misses until the host rewrites it                        | TABLE_CORRUPT      |
| FILTER entry     |                                                                    |                    |
+------------------+--------------------------------------------------------------------+--------------------+
| Uncorrectable    | the table is corrupt until the host rewrites that word: every      | TABLE_CORRUPT      |
| TYPE, FIELD,     | packet aborts and every evaluation is suppressed. A message that   |                    |
| UPDATE or        | reads the uncorrectable word uses it as read.                      |                    |
| FEATURE word     |                                                                    |                    |
+------------------+--------------------------------------------------------------------+--------------------+
| Uncorrectable    | the packet goes on from the words as read and aborts at its end    | ECC_UNCORRECTED    |
| INGRESS_BUF word | (PKT_BUFFER_ECC), so its signals are retracted. The start and end  |                    |
|                  | of the packet, its model slot and the tuser, length and overrun    |                    |
|                  | marks of its last beat are stored five times and taken by          |                    |
|                  | majority, and its packet ID is not stored in the word but counted  |                    |
|                  | from the packet starts, so a double-bit error never changes them   |                    |
+------------------+--------------------------------------------------------------------+--------------------+
| Uncorrectable    | the entry is rewritten with its empty value 0, the message is      | ECC_UNCORRECTED    |
| SYMBOL entry     | skipped (MSG_UNKNOWN_SYMBOL)                                       |                    |
+------------------+--------------------------------------------------------------------+--------------------+
| Uncorrectable    | the version reads as every word invalid with a stored epoch equal  | ECC_UNCORRECTED    |
| STATE row or SCB | to the complement of the reader's effective epoch, so the          |                    |
| entry            | instrument is stale until a snapshot or host clear. A STATE row is |                    |
|                  | rewritten so (poisoned), and an SCB entry is written back so by    |                    |
|                  | the message. The message that found it makes no update, a snapshot |                    |
|                  | included, and its evaluation is suppressed.                        |                    |
+------------------+--------------------------------------------------------------------+--------------------+
| Uncorrectable    | the word is rewritten empty and the instrument is treated as lost, | ECC_UNCORRECTED    |
| MAP word         | as described after this table                                      |                    |
+------------------+--------------------------------------------------------------------+--------------------+
| Uncorrectable    | the evaluation is suppressed, packet-end tokens are kept           | ECC_UNCORRECTED    |
| EVAL_QUEUE entry |                                                                    |                    |
+------------------+--------------------------------------------------------------------+--------------------+
| Uncorrectable    | section 13.5. A MODEL_CMD WRITE into the word stores its sibling   | ECC_UNCORRECTED,   |
| NODE or LEAF     | empty (section 13.3).                                              | and SLOT_RETIRED   |
| word             |                                                                    | for the active     |
|                  |                                                                    | slot               |
+------------------+--------------------------------------------------------------------+--------------------+
| Uncorrectable    | the evaluation is suppressed and the pair is rewritten as +inf and | ECC_UNCORRECTED    |
| THRESHOLD pair   | -inf, so the instrument never signals until the host rewrites it   |                    |
+------------------+--------------------------------------------------------------------+--------------------+
| Uncorrectable    | the record is sent as read                                         | ECC_UNCORRECTED    |
| OUT_FIFO word    |                                                                    |                    |
+------------------+--------------------------------------------------------------------+--------------------+
| Correctable      | the entry is returned corrected and not written back, because the  | ECC_CORRECTED      |
| FAULT_QUEUE word | read removes it (section 14.5)                                     |                    |
+------------------+--------------------------------------------------------------------+--------------------+
| Uncorrectable    | the entry is returned as read, counted only                        | none               |
| FAULT_QUEUE word |                                                                    |                    |
+------------------+--------------------------------------------------------------------+--------------------+
| Fault queue full | the fault is dropped, OVERFLOW is set                              | none               |
+------------------+--------------------------------------------------------------------+--------------------+

The sequence state and all control registers are flops, not arrays, and carry no check bits.

A packet that aborts because a table is corrupt after its sequence state advanced declares a
gap on its partition (section 6.2), so the instruments whose updates it discarded read as
stale until they are refreshed. Software that sees TABLE_CORRUPT clears ENABLE, waits for
STATUS.IDLE, rewrites the word and sets ENABLE again.

A MAP word is checked by the first read of a lookup. A lookup that finds its MAP word
uncorrectable, or marked damaged by the scrub, first waits until every committed version has
been written to the state memory, so its STATE row is the newest committed version. A HOST_READ
or HOST_CLEAR then proceeds normally. A message instead opens a new version of its instrument
that reads as an uncorrectable STATE row does (every word invalid, the complement of the
message's effective epoch as stored epoch, evaluation suppressed, no update, a snapshot
included). The later messages of the packet for the instrument read that version, so only a
snapshot among them refreshes it. If the packet commits, this version supersedes the packet's
earlier updates of the instrument and is stored poisoned, so the instrument is stale until a
snapshot or host clear. If the packet aborts, the committed state is unchanged. An
uncorrectable MAP word found by the scrub enters its fault and is rewritten as damaged, so
that the next lookup of the instrument acts as above without a second fault.

The context manager's fault entry of a cycle is for an uncorrectable event before a
correctable one, then in array order SYMBOL, STATE, SCB (a lookup's SCB read before the
drain's) and MAP. A STATE row and an SCB entry are stored as 18 codewords (the 16 words, the
epoch and the metadata), each of which counts as one ECC event, and the row's fault entry is
uncorrectable when any codeword is. An SCB entry that the commit drain finds in error carries
the PACKET_ID of the packet that wrote it, or 0 for a host clear. A lookup that must wait for
room in the SCB or for the
drain reads its MAP word and STATE row again, and these repeated reads are not checked. A
message reads every UPDATE word of its type (OP and COEF words, 32 codewords) and all 64
FEATURE words, and a host read reads one. This holds also for a message whose state version
cannot be read (an uncorrectable STATE row or SCB entry, or a lost MAP word), and the ECC
events of these reads are counted and reported as for any message. UPDATE and FEATURE words enter TABLE_CORRUPT once,
like the words below, and their other reads are counted only. The feature unit's entry names a
newly uncorrectable word before a correctable one, the UPDATE array before the FEATURE array,
and then the lowest word, OP before COEF.

A FILTER, TYPE or FIELD word enters TABLE_CORRUPT once, when it is first found uncorrectable.
Later reads of it until the host rewrites it count in ECC_UNCORRECTABLE but enter no fault. A
frame's filter lookup reads all 32 FILTER words (FILTER_ADDR[i] is word 2i and FILTER_PORT[i]
word 2i + 1), and a message whose TYPE is below 16 reads its TYPE word and the 16 FIELD words
of its type, whether the type is enabled or not. Every correctable word that a read finds is
written back. The field extractor's entry names a newly uncorrectable word before a
correctable one, the TYPE array before the FIELD array, and then the lowest word. The ingress
parser's entry follows the same rule over the FILTER words.

In the tree array the fault entry of a cycle is chosen in this order: EVAL_QUEUE_FULL, an
uncorrectable EVAL_QUEUE entry, an uncorrectable NODE word, a correctable EVAL_QUEUE entry and
a correctable NODE word. Among NODE words found in one cycle (by evaluation, host, CRC walk and
scrub reads) the lowest lane comes first, then the lowest level, then slot 0. Every tree of an
evaluation reads the same upper words until a write-back lands. To keep one word from filling
the queue, the correctable words that evaluations find in a cycle do not compete for the entry
when the first of them is the word of the previous such entry and no NODE word has been written
since. A NODE fault found by an evaluation carries that evaluation's packet ID. The leaf banks
choose an uncorrectable LEAF word before a correctable one, then the lowest lane, then slot 0.
The decision unit chooses an uncorrectable THRESHOLD pair, then OUTPUT_FULL, an uncorrectable
OUT_FIFO record, a correctable THRESHOLD pair and a correctable OUT_FIFO record. An OUT_FIFO
record is stored as one codeword per beat, and each codeword in error counts once in the ECC
counters. The entry of an OUT_FIFO record is the number of records queued before it since
reset, modulo 32. An OUT_FIFO fault carries the PACKET_ID of the record as read, and a
THRESHOLD fault that an evaluation's prefetch found carries that evaluation's packet ID.

14.5 Fault queue
----------------

The fault queue holds 64 entries of 64 bits. Each unit enters at most one fault per cycle,
and the faults of one unit enter in the order of their events. The event of a declared gap is
its application in the message framer, so its GAP fault can follow faults of later packets
(section 6.2). Faults of different units in
the same cycle enter in the order of their source numbers, lowest first, as given in the
following table.

+--------+-------------------------+-------------------------------------+------------------------------------+
| Source | Unit                    | Faults                              | Other faults against ECC faults    |
+========+=========================+=====================================+====================================+
| 0      | ingress parser          | FILTER words                        | none                               |
+--------+-------------------------+-------------------------------------+------------------------------------+
| 1      | ingress buffer          | INGRESS_BUF words, OVERRUN          | the ECC fault first, OVERRUN in a  |
|        |                         |                                     | later cycle                        |
+--------+-------------------------+-------------------------------------+------------------------------------+
| 2      | message framer          | GAP, FORMAT                         | none                               |
+--------+-------------------------+-------------------------------------+------------------------------------+
| 3      | field extractor         | TYPE and FIELD words                | none                               |
+--------+-------------------------+-------------------------------------+------------------------------------+
| 4      | context manager         | SYMBOL, STATE, SCB and MAP words    | none                               |
+--------+-------------------------+-------------------------------------+------------------------------------+
| 5      | feature unit            | UPDATE and FEATURE words            | none                               |
+--------+-------------------------+-------------------------------------+------------------------------------+
| 6      | tree array              | EVAL_QUEUE and NODE words,          | EVAL_QUEUE_FULL first              |
|        |                         | EVAL_QUEUE_FULL                     |                                    |
+--------+-------------------------+-------------------------------------+------------------------------------+
| 7      | leaf and reduction unit | LEAF words                          | none                               |
+--------+-------------------------+-------------------------------------+------------------------------------+
| 8      | decision unit           | THRESHOLD and OUT_FIFO words,       | an uncorrectable THRESHOLD pair    |
|        |                         | OUTPUT_FULL                         | first, then OUTPUT_FULL, then the  |
|        |                         |                                     | other ECC faults                   |
+--------+-------------------------+-------------------------------------+------------------------------------+
| 9      | model store             | SLOT_RETIRED, VERIFY_FAILED         | SLOT_RETIRED first                 |
+--------+-------------------------+-------------------------------------+------------------------------------+
| 10     | error manager           | FAULT_QUEUE words                   | none                               |
+--------+-------------------------+-------------------------------------+------------------------------------+

Every codeword read that finds a correctable or an uncorrectable error is an ECC event, from
any lane, level, bank or port and for any reader (evaluation, lookup, scrub, write-back check
or host access). Every ECC event is counted in its array's ECC_CORRECTED or ECC_UNCORRECTABLE
(section 15.12), whether or not it enters the queue. When one unit has several ECC events in
a cycle, its entry is for an uncorrectable event before a correctable one and, among equal
ones, for the lowest lane, then the lowest level or bank, then the lowest address. The other
events of that cycle are counted only.

A fault is taken while fewer than 64 entries are held, and it is held from the cycle in which
it is taken until the host removes it. A fault that finds 64 entries held is dropped and sets
OVERFLOW, so of the faults of one cycle the lowest sources fill the room that is left and the
others are dropped. A fault is never dropped while the queue has room. The host reads the
oldest entry through FAULT_LO and FAULT_HI, and reading FAULT_HI removes it.

The queue checks an entry when the read of FAULT_HI removes it, and an entry in error is
counted then. A correctable entry is returned corrected, and its ECC_CORRECTED fault (source 10)
arrives in the cycle after the removal has freed its place. That fault is dropped only when
faults of other units in its cycle take the room first. IRQ_STATUS.FAULT stays set while the
fault of a corrected last entry is on its way.

An entry is laid out as in the following table.

+-------+-----------+-----------------------------------------+
| Bits  | Field     | Meaning                                 |
+=======+===========+=========================================+
| 7:0   | CODE      | fault code                              |
+-------+-----------+-----------------------------------------+
| 15:8  | ARRAY     | array id for memory faults, otherwise 0 |
+-------+-----------+-----------------------------------------+
| 31:16 | INDEX     | see the next table                      |
+-------+-----------+-----------------------------------------+
| 63:32 | PACKET_ID | packet concerned, or 0                  |
+-------+-----------+-----------------------------------------+

The fault codes are listed in the following table.

+------+-----------------+-----------------------------------------------+-----------------------------------+
| Code | Name            | INDEX                                         | PACKET_ID                         |
+======+=================+===============================================+===================================+
| 0x01 | GAP             | partition                                     | the gapped packet                 |
+------+-----------------+-----------------------------------------------+-----------------------------------+
| 0x02 | FORMAT          | the packet's PARTITION byte, 0 when the       | the packet                        |
|      |                 | payload ends before that byte                 |                                   |
+------+-----------------+-----------------------------------------------+-----------------------------------+
| 0x03 | OVERRUN         | 0                                             | the packet                        |
+------+-----------------+-----------------------------------------------+-----------------------------------+
| 0x04 | EVAL_QUEUE_FULL | instrument                                    | the packet                        |
+------+-----------------+-----------------------------------------------+-----------------------------------+
| 0x05 | OUTPUT_FULL     | instrument                                    | the packet                        |
+------+-----------------+-----------------------------------------------+-----------------------------------+
| 0x06 | ECC_CORRECTED   | word (below)                                  | the packet whose access found it, |
|      |                 |                                               | 0 for scrub and host              |
+------+-----------------+-----------------------------------------------+-----------------------------------+
| 0x07 | ECC_UNCORRECTED | word (below)                                  | as ECC_CORRECTED                  |
+------+-----------------+-----------------------------------------------+-----------------------------------+
| 0x08 | SLOT_RETIRED    | slot                                          | as ECC_CORRECTED                  |
+------+-----------------+-----------------------------------------------+-----------------------------------+
| 0x09 | VERIFY_FAILED   | slot                                          | 0                                 |
+------+-----------------+-----------------------------------------------+-----------------------------------+
| 0x0A | TABLE_CORRUPT   | word (below)                                  | as ECC_CORRECTED                  |
+------+-----------------+-----------------------------------------------+-----------------------------------+

For memory faults INDEX names the word. It holds the filter entry (0 to 15) for FILTER, the
entry for TYPE and FEATURE, 16 times the type plus the field for FIELD, 16 times the type plus
the word for UPDATE, the symbol for SYMBOL, the instrument for STATE, SCB, MAP and THRESHOLD,
and the entry or beat position for INGRESS_BUF, EVAL_QUEUE, OUT_FIFO and FAULT_QUEUE. The
position of a FAULT_QUEUE entry is the number of faults taken into the queue before it since
reset, modulo 64. For NODE and LEAF, INDEX has the layout of MODEL_ADDR (section 15.10) for the
first node or leaf of the word, because each word holds two siblings. A FILTER fault found by a
frame's lookup carries the packet ID that the frame takes if it is accepted.

14.6 Error injection
--------------------

ECC_INJECT (section 15.12) arms the flip of one or two bits of the next codeword written into
one array, by any writer of that array. The writers of each array are given in the following
table. Every writer marked yes takes an armed flip exactly as a host write does, and none
marks a writer that the array does not have. The write-back column covers the corrected words
written back after a use (a lookup, a message, an evaluation or a verify walk) or a host read,
and the scrub column those written back after a scrub read (section 14.2).

+----+-------------+----------------+------------+--------+------------+------------+-----------------------------+
| Id | Array       | Initialization | Host write | Commit | Write-back | Scrub      | Other writers               |
|    |             |                |            |        |            | write-back |                             |
+====+=============+================+============+========+============+============+=============================+
| 0  | FILTER      | yes            | yes        | none   | yes        | yes        | none                        |
+----+-------------+----------------+------------+--------+------------+------------+-----------------------------+
| 1  | INGRESS_BUF | none           | none       | none   | none       | none       | every stored beat           |
+----+-------------+----------------+------------+--------+------------+------------+-----------------------------+
| 2  | TYPE        | none (reset)   | yes        | none   | yes        | yes        | none                        |
+----+-------------+----------------+------------+--------+------------+------------+-----------------------------+
| 3  | FIELD       | yes            | yes        | none   | yes        | yes        | none                        |
+----+-------------+----------------+------------+--------+------------+------------+-----------------------------+
| 4  | SYMBOL      | yes            | yes        | none   | yes        | yes        | rewrite of an uncorrectable |
|    |             |                |            |        |            |            | entry                       |
+----+-------------+----------------+------------+--------+------------+------------+-----------------------------+
| 5  | STATE       | yes            | none       | yes    | yes        | yes        | poisoned rewrite            |
+----+-------------+----------------+------------+--------+------------+------------+-----------------------------+
| 6  | SCB         | none           | none       | none   | none       | none       | the version of every        |
|    |             |                |            |        |            |            | message and HOST_CLEAR      |
+----+-------------+----------------+------------+--------+------------+------------+-----------------------------+
| 7  | UPDATE      | yes            | yes        | none   | yes        | yes        | none                        |
+----+-------------+----------------+------------+--------+------------+------------+-----------------------------+
| 8  | FEATURE     | none (reset)   | yes        | none   | yes        | yes        | none                        |
+----+-------------+----------------+------------+--------+------------+------------+-----------------------------+
| 9  | EVAL_QUEUE  | none           | none       | none   | none       | none       | every stored request        |
+----+-------------+----------------+------------+--------+------------+------------+-----------------------------+
| 10 | NODE        | yes            | yes        | none   | yes        | yes        | none                        |
+----+-------------+----------------+------------+--------+------------+------------+-----------------------------+
| 11 | LEAF        | yes            | yes        | none   | yes        | yes        | none                        |
+----+-------------+----------------+------------+--------+------------+------------+-----------------------------+
| 12 | THRESHOLD   | yes            | yes        | none   | yes        | yes        | rewrite of an uncorrectable |
|    |             |                |            |        |            |            | pair                        |
+----+-------------+----------------+------------+--------+------------+------------+-----------------------------+
| 13 | OUT_FIFO    | none           | none       | none   | none       | none       | every stored record         |
+----+-------------+----------------+------------+--------+------------+------------+-----------------------------+
| 14 | FAULT_QUEUE | none           | none       | none   | none       | none       | every fault entry           |
+----+-------------+----------------+------------+--------+------------+------------+-----------------------------+
| 15 | MAP         | yes            | none       | none   | yes        | yes        | allocation by a lookup,     |
|    |             |                |            |        |            |            | rewrite of an uncorrectable |
|    |             |                |            |        |            |            | word                        |
+----+-------------+----------------+------------+--------+------------+------------+-----------------------------+

The commit of the STATE array is the commit drain, which also performs HOST_CLEAR. The TYPE
and FEATURE arrays are cleared by the reset itself and get no initialization write, so a flip
armed for them waits for the next host write or write-back.

The bit positions count from bit 0 of the stored codeword, which is data bit 0, and the check
bits sit above the data. Where one entry is stored as several codewords, the positions refer to
the codeword that holds data bit 0 of the entry. A position at or beyond the codeword's width
flips nothing. A FILTER_ADDR or FILTER_PORT word is stored as one codeword of 39 bits, the 32
bits of the register with 7 check bits above them, so a flip in the reserved bits of a
FILTER_PORT word is corrected like any other.
A message that finds several correctable UPDATE or FEATURE words writes them all back in that
cycle, and an armed flip lands in the lowest of them in its array (OP before COEF). A message
that finds several correctable FIELD words writes them all back in one cycle, and an armed flip
lands in the lowest of them. The write-back of the TYPE word that a message found and that of a
TYPE word found by a host read or the scrub can fall in one cycle, and an armed flip then lands
in the lower of the two words.

The UPDATE and FIELD arrays are initialized one type per cycle in the first 16 cycles after the
internal reset ends, type 0 first. A flip armed while this runs lands in UPDATE_OP[t][0] or
FIELD[t][0] of the type t initialized in the cycle in which the arming reaches the array.
Which type that is depends on the cycles that the ECC_INJECT write takes through the register
file, so it is not defined at the ports. A flip armed after these 16 cycles lands in the next
host write or write-back of the array, even before STATUS.INIT_DONE.

An initialization write stores its word into many banks in one cycle, and the flip lands in
one of them: in the NODE array the level 5 bank of slot 0 in lane 0, and in the LEAF array the
bank of slot 0 in lane 0, each at the address initialized in that cycle. A NODE write-back to
several lanes takes the flip in its lowest lane. An evaluation request that finds the
evaluation queue empty, and a record that finds the output FIFO empty, normally pass by the
array. While an injection is armed for EVAL_QUEUE or OUT_FIFO, requests or records are written
into that array, so the next one takes the flip. The ingress buffer works the same way: a beat
that finds it empty passes by the array, and while an injection is armed for INGRESS_BUF every
beat is written into the array, so the next beat of a packet takes the flip. The buffer holds
the frame's beats from the one with the first payload byte to the last, and an INGRESS_BUF
codeword holds byte k of its beat at bits 8k to 8k + 7, with the beat's control bits above
bit 63. Of the faults written into the FAULT_QUEUE in
one cycle, the first in source order takes the flip.
ARM clears itself when the flip has been applied. A write of ECC_INJECT replaces the arming
even in the cycle in which the previous arming's flip is applied or reported, and the new
arming then lands in a later codeword.

15. Registers
=============

15.1 Windows
------------

The 16-bit address space is divided into the windows in the following table. An address
outside every window gets DECERR. Every register is 32 bits wide at a byte address that is a
multiple of 4.

+--------+-------+-------------------------------+-----------------+
| Base   | Size  | Content                       | Writes          |
+========+=======+===============================+=================+
| 0x0000 | 0x100 | global registers              | at any time     |
+--------+-------+-------------------------------+-----------------+
| 0x0100 | 0x100 | counters                      | read only       |
+--------+-------+-------------------------------+-----------------+
| 0x0200 | 0x100 | filter table                  | at any time     |
+--------+-------+-------------------------------+-----------------+
| 0x0300 | 0x100 | sequence state                | read only       |
+--------+-------+-------------------------------+-----------------+
| 0x0400 | 0x100 | type table                    | only while IDLE |
+--------+-------+-------------------------------+-----------------+
| 0x0800 | 0x400 | field table                   | only while IDLE |
+--------+-------+-------------------------------+-----------------+
| 0x0C00 | 0x100 | symbol table and state access | at any time     |
+--------+-------+-------------------------------+-----------------+
| 0x1000 | 0x800 | update program                | only while IDLE |
+--------+-------+-------------------------------+-----------------+
| 0x1800 | 0x100 | feature program               | only while IDLE |
+--------+-------+-------------------------------+-----------------+
| 0x2000 | 0x100 | model store                   | at any time     |
+--------+-------+-------------------------------+-----------------+
| 0x2100 | 0x100 | thresholds and output         | at any time     |
+--------+-------+-------------------------------+-----------------+
| 0x2200 | 0x100 | faults, ECC and scrub         | at any time     |
+--------+-------+-------------------------------+-----------------+

In the register tables that follow, RW registers read back what was written (defined bits
only), RO registers ignore writes with SLVERR, WO registers read as 0, and W1C bits are
cleared by writing 1.

15.2 Reset values
-----------------

Every register takes the reset value in its table at every reset. The counters, the ECC
counters and the scrub pass counters reset to 0. The array contents are listed in section 14.1.

15.3 Global registers
---------------------

The global registers are given in the following table.

+--------+----------------+--------+------------+------------------------------------------------------------+
| Offset | Name           | Access | Reset      | Bits                                                       |
+========+================+========+============+============================================================+
| 0x00   | ID             | RO     | 0x53474244 | block identifier                                           |
+--------+----------------+--------+------------+------------------------------------------------------------+
| 0x04   | VERSION        | RO     | 0x00010000 | interface version 1.0                                      |
+--------+----------------+--------+------------+------------------------------------------------------------+
| 0x08   | CTRL           | RW     | 0x0        | 0 ENABLE                                                   |
+--------+----------------+--------+------------+------------------------------------------------------------+
| 0x0C   | STATUS         | RO     | 0x2        | 0 INIT_DONE, 1 IDLE, 2 RUNNING (ENABLE and INIT_DONE both  |
|        |                |        |            | 1)                                                         |
+--------+----------------+--------+------------+------------------------------------------------------------+
| 0x10   | IRQ_STATUS     | W1C    | 0x0        | 0 FAULT, 1 OVERFLOW, 2 GAP, 3 RETIRED, 4 VERIFY_DONE, 5    |
|        |                |        |            | INIT_DONE                                                  |
+--------+----------------+--------+------------+------------------------------------------------------------+
| 0x14   | IRQ_ENABLE     | RW     | 0x0        | same bits as IRQ_STATUS                                    |
+--------+----------------+--------+------------+------------------------------------------------------------+
| 0x18   | COMMAND        | WO     |            | 7:0 CODE: 1 STATS_SNAPSHOT, 2 HOST_CLEAR, 3 HOST_READ      |
+--------+----------------+--------+------------+------------------------------------------------------------+
| 0x1C   | COMMAND_ARG    | RW     | 0x0        | 31:0 symbol for HOST_CLEAR and HOST_READ                   |
+--------+----------------+--------+------------+------------------------------------------------------------+
| 0x20   | COMMAND_STATUS | RO     | 0x0        | 0 BUSY (a host state operation is pending)                 |
+--------+----------------+--------+------------+------------------------------------------------------------+

The interrupt sources behave as follows:

+-----+-------------+--------------------------------------+-------------------------------------------------+
| Bit | Source      | Set when                             | Cleared                                         |
+=====+=============+======================================+=================================================+
| 0   | FAULT       | the fault queue is not empty (level) | when the queue is empty, writing 1 has no       |
|     |             |                                      | effect                                          |
+-----+-------------+--------------------------------------+-------------------------------------------------+
| 1   | OVERFLOW    | a fault was dropped for a full queue | by writing 1                                    |
+-----+-------------+--------------------------------------+-------------------------------------------------+
| 2   | GAP         | a gapped packet committed            | by writing 1                                    |
+-----+-------------+--------------------------------------+-------------------------------------------------+
| 3   | RETIRED     | the active slot was retired          | by writing 1                                    |
+-----+-------------+--------------------------------------+-------------------------------------------------+
| 4   | VERIFY_DONE | a verify walk ended                  | by writing 1                                    |
+-----+-------------+--------------------------------------+-------------------------------------------------+
| 5   | INIT_DONE   | initialization after reset ended     | by writing 1                                    |
+-----+-------------+--------------------------------------+-------------------------------------------------+

An event in the same cycle as a write of 1 to its bit leaves the bit set.

COMMAND performs the following operations:

* STATS_SNAPSHOT copies every counter into its shadow in one cycle, before the write
  response. An event counted in that cycle may fall on either side of the copy.
* HOST_CLEAR and HOST_READ take the symbol in COMMAND_ARG at the time of the write, set
  COMMAND_STATUS.BUSY and return the write response at once. The operation is performed as in
  section 8.5, and BUSY falls when it is done (for HOST_READ, when the result registers hold the
  result). A HOST_CLEAR or HOST_READ written while BUSY is 1 gets SLVERR and is not performed.
  COMMAND_ARG may be changed while BUSY is 1.
* A HOST_CLEAR or HOST_READ written before STATUS.INIT_DONE is 1 gets no write response and
  has no effect until INIT_DONE is 1 (section 2.5). It is then performed as above: BUSY is set,
  the write response follows at once, and the operation is performed.
* Any other code gets SLVERR.

15.4 Counters
-------------

Counter id n is read at 0x0100 + 4n. Every counter is 32 bits wide, counts up by one per event
and wraps. Reads return the shadow copy taken by the last STATS_SNAPSHOT, so all counters are
read as of one cycle. Ids 40 to 63 read as 0. An event is counted within a few cycles of its
occurrence, and every count of a packet's events is complete once the block is idle again
(STATUS.IDLE with ENABLE cleared, or no input for 2,000 cycles). The counters are given in the
following table.

+----+------------------------+------------------------------------------------------------------------------+
| Id | Name                   | Counts                                                                       |
+====+========================+==============================================================================+
| 0  | FRAMES                 | frames that reached their last beat, dropped ones included                   |
+----+------------------------+------------------------------------------------------------------------------+
| 1  | PACKETS                | frames accepted as packets                                                   |
+----+------------------------+------------------------------------------------------------------------------+
| 2  | DROP_NOT_READY         | frames dropped, section 4.1                                                  |
+----+------------------------+------------------------------------------------------------------------------+
| 3  | DROP_RUNT              | frames dropped, section 4.1                                                  |
+----+------------------------+------------------------------------------------------------------------------+
| 4  | DROP_ETHERTYPE         | frames dropped, section 4.1                                                  |
+----+------------------------+------------------------------------------------------------------------------+
| 5  | DROP_IP_HEADER         | frames dropped, section 4.1                                                  |
+----+------------------------+------------------------------------------------------------------------------+
| 6  | DROP_IP_CHECKSUM       | frames dropped, section 4.1                                                  |
+----+------------------------+------------------------------------------------------------------------------+
| 7  | DROP_FRAGMENT          | frames dropped, section 4.1                                                  |
+----+------------------------+------------------------------------------------------------------------------+
| 8  | DROP_PROTOCOL          | frames dropped, section 4.1                                                  |
+----+------------------------+------------------------------------------------------------------------------+
| 9  | DROP_LENGTH            | frames dropped, section 4.1                                                  |
+----+------------------------+------------------------------------------------------------------------------+
| 10 | DROP_FILTER            | frames dropped, section 4.1                                                  |
+----+------------------------+------------------------------------------------------------------------------+
| 11 | PKT_COMMITTED          | packets that committed                                                       |
+----+------------------------+------------------------------------------------------------------------------+
| 12 | PKT_ABORTED            | packets that aborted (duplicates excluded)                                   |
+----+------------------------+------------------------------------------------------------------------------+
| 13 | PKT_TUSER_ERROR        | aborted packets with tuser set on the last beat                              |
+----+------------------------+------------------------------------------------------------------------------+
| 14 | PKT_FORMAT_ERROR       | aborted packets with a format or length error                                |
+----+------------------------+------------------------------------------------------------------------------+
| 15 | PKT_OVERRUN            | packets that lost beats to an ingress buffer overrun (section 4.3)           |
+----+------------------------+------------------------------------------------------------------------------+
| 16 | PKT_DUPLICATE          | packets discarded as duplicates                                              |
+----+------------------------+------------------------------------------------------------------------------+
| 17 | PKT_PARTIAL_DUPLICATE  | packets with leading duplicate messages                                      |
+----+------------------------+------------------------------------------------------------------------------+
| 18 | MSG_DUPLICATE          | messages skipped as duplicates                                               |
+----+------------------------+------------------------------------------------------------------------------+
| 19 | GAPS                   | gapped packets that committed                                                |
+----+------------------------+------------------------------------------------------------------------------+
| 20 | MESSAGES               | messages whose header was received and passed the format checks, duplicates  |
|    |                        | excluded                                                                     |
+----+------------------------+------------------------------------------------------------------------------+
| 21 | MSG_UNKNOWN_TYPE       | messages skipped, section 7.5                                                |
+----+------------------------+------------------------------------------------------------------------------+
| 22 | MSG_UNKNOWN_SYMBOL     | messages skipped, section 7.5, including uncorrectable symbol entries        |
+----+------------------------+------------------------------------------------------------------------------+
| 23 | MSG_PARTITION_MISMATCH | messages skipped, section 7.5                                                |
+----+------------------------+------------------------------------------------------------------------------+
| 24 | MSG_FORMAT             | messages skipped, section 7.5                                                |
+----+------------------------+------------------------------------------------------------------------------+
| 25 | EVALUATIONS            | evaluation requests produced, section 10.3                                   |
+----+------------------------+------------------------------------------------------------------------------+
| 26 | EVAL_DROPPED           | evaluations dropped for a full evaluation queue                              |
+----+------------------------+------------------------------------------------------------------------------+
| 27 | EVAL_SUPPRESSED        | evaluations not requested (uncorrectable state row, corrupt program table)   |
+----+------------------------+------------------------------------------------------------------------------+
| 28 | SIGNALS                | signal records queued                                                        |
+----+------------------------+------------------------------------------------------------------------------+
| 29 | CONFIRMS               | confirm records queued                                                       |
+----+------------------------+------------------------------------------------------------------------------+
| 30 | RETRACTS               | retract records queued                                                       |
+----+------------------------+------------------------------------------------------------------------------+
| 31 | RECORDS_DROPPED        | signal records dropped for a full output FIFO                                |
+----+------------------------+------------------------------------------------------------------------------+
| 32 | NAN_SCORES             | compared scores that were NaN                                                |
+----+------------------------+------------------------------------------------------------------------------+
| 33 | STATE_READS            | state reads, section 8.7                                                     |
+----+------------------------+------------------------------------------------------------------------------+
| 34 | STATE_WRITES           | state writes, section 8.7                                                    |
+----+------------------------+------------------------------------------------------------------------------+
| 35 | PKT_BUFFER_ECC         | packets with an uncorrectable ingress buffer word (section 4.3)              |
+----+------------------------+------------------------------------------------------------------------------+
| 36 | HOST_OPS               | HOST_CLEAR and HOST_READ operations performed, section 8.5                   |
+----+------------------------+------------------------------------------------------------------------------+
| 37 | EVAL_SUPPRESSED_MODEL  | evaluations not issued to the trees (no usable model slot, uncorrectable     |
|    |                        | evaluation queue entry)                                                      |
+----+------------------------+------------------------------------------------------------------------------+
| 38 | EVAL_SUPPRESSED_ECC    | scores discarded for an uncorrectable node, leaf or threshold word           |
+----+------------------------+------------------------------------------------------------------------------+
| 39 | SCRUB_BUBBLES          | issue cycles that the tree array left empty for a scrub or host access of    |
|    |                        | the active slot's banks (section 14.2)                                       |
+----+------------------------+------------------------------------------------------------------------------+

When the block is idle the counts satisfy PACKETS = PKT_COMMITTED + PKT_ABORTED +
PKT_DUPLICATE, and the FRAMES count is PACKETS plus the nine drop counters.

15.5 Filter table
-----------------

The filter table has 16 entries. A frame passes the filter when its IPv4 destination address
and UDP destination port equal those of a valid entry. The registers of entry i (0 to 15) are
given in the following table.

+-----------+----------------+--------+-------+-----------------------------------------------------------+
| Offset    | Name           | Access | Reset | Bits                                                      |
+===========+================+========+=======+===========================================================+
| 0x00 + 8i | FILTER_ADDR[i] | RW     | 0x0   | 31:0 IPv4 destination address (192.168.1.2 is 0xC0A80102) |
+-----------+----------------+--------+-------+-----------------------------------------------------------+
| 0x04 + 8i | FILTER_PORT[i] | RW     | 0x0   | 15:0 UDP destination port, 31 VALID                       |
+-----------+----------------+--------+-------+-----------------------------------------------------------+

15.6 Sequence state
-------------------

The sequence state of partition p (0 to 15) is read in the registers of the following table,
all read only with reset value 0.

+------------+----------------+-----------------+
| Offset     | Name           | Bits            |
+============+================+=================+
| 0x00 + 16p | EXPECTED_LO[p] | E[p] bits 31:0  |
+------------+----------------+-----------------+
| 0x04 + 16p | EXPECTED_HI[p] | E[p] bits 63:32 |
+------------+----------------+-----------------+
| 0x08 + 16p | EPOCH[p]       | EPOCH[p]        |
+------------+----------------+-----------------+
| 0x0C + 16p | SYNCED[p]      | 0 SYNCED        |
+------------+----------------+-----------------+

The two halves of E[p] are read separately. Software reads HI, LO and HI again and repeats if
the two HI values differ.

15.7 Type and field tables
--------------------------

The type and field tables are written only while STATUS.IDLE is 1. Their registers are given in
the following table, with the bits of sections 7.1 and 7.2.

+-------------------+-------------+--------+-------+
| Address           | Name        | Access | Reset |
+===================+=============+========+=======+
| 0x0400 + 4t       | TYPE[t]     | RW     | 0x0   |
+-------------------+-------------+--------+-------+
| 0x0800 + 64t + 4f | FIELD[t][f] | RW     | 0x0   |
+-------------------+-------------+--------+-------+

15.8 Symbol table and state access
----------------------------------

The context window holds the registers in the following table.

+-----------+---------------+--------+-------+----------------------------------------------+
| Offset    | Name          | Access | Reset | Bits                                         |
+===========+===============+========+=======+==============================================+
| 0x00      | SYMBOL_INDEX  | RW     | 0x0   | 13:0 symbol table entry                      |
+-----------+---------------+--------+-------+----------------------------------------------+
| 0x04      | SYMBOL_ENTRY  | RW     | 0x0   | 9:0 SLOT, 13:10 PARTITION, 31 VALID          |
+-----------+---------------+--------+-------+----------------------------------------------+
| 0x10      | STATE_VALID   | RO     | 0x0   | 15:0 valid bit of each word, 31 RESULT_VALID |
+-----------+---------------+--------+-------+----------------------------------------------+
| 0x14      | STATE_EPOCH   | RO     | 0x0   | stored epoch                                 |
+-----------+---------------+--------+-------+----------------------------------------------+
| 0x40 + 4w | STATE_WORD[w] | RO     | 0x0   | word w (0 to 15), 0 when invalid             |
+-----------+---------------+--------+-------+----------------------------------------------+

A write of SYMBOL_ENTRY writes the entry selected by SYMBOL_INDEX before its response, and a
write with VALID = 1 and SLOT of INSTRUMENTS or more gets SLVERR. A read of SYMBOL_ENTRY returns
that entry as stored, and the reset value holds for every entry not written since reset.
STATE_VALID, STATE_EPOCH and STATE_WORD hold the result of the last completed HOST_READ.
RESULT_VALID is 0 when that read found an unknown symbol or an uncorrectable STATE row or SCB
entry, and the other bits of the three registers then read 0. A poisoned row (section 14.4) is
not uncorrectable, so its read gives RESULT_VALID = 1 with every word invalid and the complement
of the partition's EPOCH as STATE_EPOCH.

15.9 Update and feature programs
--------------------------------

The update and feature programs are written only while STATUS.IDLE is 1. Their registers are
given in the following table, all RW with reset value 0.

+--------------------+-------------------+--------------------------------------+
| Address            | Name              | Bits                                 |
+====================+===================+======================================+
| 0x1000 + 128t + 8w | UPDATE_OP[t][w]   | 2:0 OP, 7:4 SRC (field index)        |
+--------------------+-------------------+--------------------------------------+
| 0x1004 + 128t + 8w | UPDATE_COEF[t][w] | 15:0 ALPHA (BF16), 31:16 BETA (BF16) |
+--------------------+-------------------+--------------------------------------+
| 0x1800 + 4j        | FEATURE[j]        | 2:0 OP, 8:3 A, 13:9 B                |
+--------------------+-------------------+--------------------------------------+

Entry w of the update program of type t updates state word w.

15.10 Model store
-----------------

The model store window holds the registers in the following table.

+--------+------------------+--------+-------+---------------------------------------------------------------+
| Offset | Name             | Access | Reset | Bits                                                          |
+========+==================+========+=======+===============================================================+
| 0x00   | MODEL_ADDR       | RW     | 0x0   | 5:0 INDEX (node 0 to 62 or leaf 0 to 63), 12:6 TREE, 13 LEAF, |
|        |                  |        |       | 14 SLOT                                                       |
+--------+------------------+--------+-------+---------------------------------------------------------------+
| 0x04   | MODEL_DATA0      | RW     | 0x0   | threshold of a node or value of a leaf                        |
+--------+------------------+--------+-------+---------------------------------------------------------------+
| 0x08   | MODEL_DATA1      | RW     | 0x0   | node control word: 5:0 FEATURE, 8 DEFAULT_RIGHT               |
+--------+------------------+--------+-------+---------------------------------------------------------------+
| 0x0C   | MODEL_CMD        | WO     |       | 7:0 CODE: 1 WRITE, 2 READ, 3 VERIFY, 4 ACTIVATE, 5 REVERT     |
+--------+------------------+--------+-------+---------------------------------------------------------------+
| 0x10   | MODEL_STATUS     | RO     | 0x0   | see below                                                     |
+--------+------------------+--------+-------+---------------------------------------------------------------+
| 0x14   | MODEL_CRC        | RW     | 0x0   | expected CRC-32 of the inactive slot                          |
+--------+------------------+--------+-------+---------------------------------------------------------------+
| 0x18   | MODEL_CRC_RESULT | RO     | 0x0   | CRC-32 of the last verify walk                                |
+--------+------------------+--------+-------+---------------------------------------------------------------+

The bits of MODEL_STATUS are given in the following table.

+-----+------------------+-----------------------------------------------------------------------------------+
| Bit | Name             | Meaning                                                                           |
+=====+==================+===================================================================================+
| 0   | ACTIVE_SLOT      | the active slot                                                                   |
+-----+------------------+-----------------------------------------------------------------------------------+
| 1   | VERIFIED0        | slot 0 is verified                                                                |
+-----+------------------+-----------------------------------------------------------------------------------+
| 2   | VERIFIED1        | slot 1 is verified                                                                |
+-----+------------------+-----------------------------------------------------------------------------------+
| 3   | RETIRED          | the active slot was retired, cleared by the next swap                             |
+-----+------------------+-----------------------------------------------------------------------------------+
| 4   | BUSY             | a verify walk is running                                                          |
+-----+------------------+-----------------------------------------------------------------------------------+
| 5   | VERIFY_DONE      | the last verify walk has ended, cleared when a VERIFY starts                      |
+-----+------------------+-----------------------------------------------------------------------------------+
| 6   | VERIFY_PASS      | the last verify walk passed                                                       |
+-----+------------------+-----------------------------------------------------------------------------------+
| 7   | ACTIVATE_PENDING | an ACTIVATE or REVERT waits for a frame start                                     |
+-----+------------------+-----------------------------------------------------------------------------------+
| 8   | ACTIVATE_REFUSED | the last ACTIVATE or REVERT was refused, cleared by the next one that is accepted |
+-----+------------------+-----------------------------------------------------------------------------------+
| 9   | READ_UE          | the last READ found an uncorrectable word                                         |
+-----+------------------+-----------------------------------------------------------------------------------+

15.11 Thresholds and output
---------------------------

The decision window holds the registers in the following table.

+--------+----------------+--------+------------+------------------------------------------------------------+
| Offset | Name           | Access | Reset      | Bits                                                       |
+========+================+========+============+============================================================+
| 0x00   | THR_UPPER      | RW     | 0x7F800000 | upper threshold to be written                              |
+--------+----------------+--------+------------+------------------------------------------------------------+
| 0x04   | THR_LOWER      | RW     | 0xFF800000 | lower threshold to be written                              |
+--------+----------------+--------+------------+------------------------------------------------------------+
| 0x08   | THR_INSTR      | RW     | 0x0        | 9:0 INSTRUMENT, 31 READ                                    |
+--------+----------------+--------+------------+------------------------------------------------------------+
| 0x0C   | OUT_STATUS     | RO     | 0x0        | 5:0 OCCUPANCY (records in the output FIFO), 13:8 RESERVED  |
|        |                |        |            | (reserved entries)                                         |
+--------+----------------+--------+------------+------------------------------------------------------------+
| 0x10   | THR_READ_UPPER | RO     | 0x0        | upper threshold read back                                  |
+--------+----------------+--------+------------+------------------------------------------------------------+
| 0x14   | THR_READ_LOWER | RO     | 0x0        | lower threshold read back                                  |
+--------+----------------+--------+------------+------------------------------------------------------------+

A write of THR_INSTR with READ = 0 writes THR_UPPER and THR_LOWER together to instrument
INSTRUMENT before its response. A write with READ = 1 only selects the instrument and loads
its pair into THR_READ_UPPER and THR_READ_LOWER. A read of THR_INSTR returns INSTRUMENT (READ
reads as 0) and loads the pair of that instrument into THR_READ_UPPER and THR_READ_LOWER before
its response. An INSTRUMENT of INSTRUMENTS or more gets SLVERR.

15.12 Faults, ECC and scrub
---------------------------

The error window holds the registers in the following table. Array ids a are those of section
14.1.

+----------+-----------------------+--------+-------+--------------------------------------------------------+
| Offset   | Name                  | Access | Reset | Bits                                                   |
+==========+=======================+========+=======+========================================================+
| 0x00     | FAULT_COUNT           | RO     | 0x0   | 6:0 entries in the fault queue (0 to 64)               |
+----------+-----------------------+--------+-------+--------------------------------------------------------+
| 0x04     | FAULT_LO              | RO     | 0x0   | oldest entry bits 31:0, 0 when empty                   |
+----------+-----------------------+--------+-------+--------------------------------------------------------+
| 0x08     | FAULT_HI              | RO     | 0x0   | oldest entry bits 63:32, 0 when empty; the read        |
|          |                       |        |       | removes the entry                                      |
+----------+-----------------------+--------+-------+--------------------------------------------------------+
| 0x0C     | FAULT_FLAGS           | W1C    | 0x0   | 0 OVERFLOW (a fault was dropped)                       |
+----------+-----------------------+--------+-------+--------------------------------------------------------+
| 0x10     | SCRUB_INTERVAL        | RW     | 0x40  | 15:0 cycles between scrub reads of one array, 0 stops  |
|          |                       |        |       | the scrub                                              |
+----------+-----------------------+--------+-------+--------------------------------------------------------+
| 0x14     | ECC_INJECT            | RW     | 0x0   | 0 ARM, 5:1 ARRAY, 13:6 BIT_A, 21:14 BIT_B, 22 DOUBLE   |
+----------+-----------------------+--------+-------+--------------------------------------------------------+
| 0x20     | SCRUB_PASSES          | RO     | 0x0   | rounds in which every scrubbed array completed a pass  |
+----------+-----------------------+--------+-------+--------------------------------------------------------+
| 0x40 +   | ECC_CORRECTED[a]      | RO     | 0x0   | correctable words found in array a                     |
| 8a       |                       |        |       |                                                        |
+----------+-----------------------+--------+-------+--------------------------------------------------------+
| 0x44 +   | ECC_UNCORRECTABLE[a]  | RO     | 0x0   | uncorrectable words found in array a                   |
| 8a       |                       |        |       |                                                        |
+----------+-----------------------+--------+-------+--------------------------------------------------------+
| 0xC0 +   | SCRUB_PASSES_ARRAY[a] | RO     | 0x0   | passes completed over array a                          |
| 4a       |                       |        |       |                                                        |
+----------+-----------------------+--------+-------+--------------------------------------------------------+

The ECC counters and scrub counters are live (not shadowed), 32 bits wide and wrapping. The ECC
counters count every ECC event of section 14.5, including events that entered no fault and
faults that the full queue dropped, and an event reaches its counter a few cycles after the read.
A word read again before its write-back lands is counted again. ECC_UNCORRECTABLE also counts
the words that give TABLE_CORRUPT. With DOUBLE = 0 only BIT_A is flipped, and with DOUBLE = 1
and BIT_B equal to BIT_A that one bit is flipped, which gives a correctable word.

A write of ECC_INJECT with ARM = 1 and an ARRAY of 16 or more, which names no array, gets
SLVERR and changes nothing, so an arming already in place stays armed. With ARM = 0 every ARRAY
value is taken and reads back.

16. Concurrent requests
=======================

The following table gives the outcome wherever two requests can meet on one address or
resource, or states that their order is free.

+------------------------------------------+-----------------------------------------------------------------+
| Requests that meet                       | Outcome                                                         |
+==========================================+=================================================================+
| Host write of a symbol table entry and a | Order free for messages in flight. Each lookup sees the old or  |
| lookup of that symbol                    | the new entry, never a mix. Messages of frames whose first beat |
|                                          | arrives after the write response see the new entry.             |
+------------------------------------------+-----------------------------------------------------------------+
| The version that a message writes into   | Section 8.8. The later message reads the SCB entry when two or  |
| the SCB and a later lookup of that       | more lookups lie between them, and the order is free when       |
| instrument in the same packet            | exactly one does.                                               |
+------------------------------------------+-----------------------------------------------------------------+
| The commit drain of a packet's SCB entry | Order free. Either may read the entry first, and every read     |
| of an instrument and the first lookup of | that finds an error counts (section 14.5). When the drain reads |
| that instrument in the next packet       | first, an error in the entry is counted once and its fault      |
|                                          | carries the committing packet's PACKET_ID. When the lookup      |
|                                          | reads first, both reads count it, and the lookup's fault        |
|                                          | carries the next packet's PACKET_ID. When both reads fall in    |
|                                          | one cycle, only the lookup's fault is queued, because a unit    |
|                                          | enters one fault per cycle. A double flip leaves the instrument |
|                                          | poisoned in the state memory in both orders. The next packet's  |
|                                          | message makes no update and is not evaluated when the lookup    |
|                                          | reads first, and finds the instrument stale when the drain      |
|                                          | reads first.                                                    |
+------------------------------------------+-----------------------------------------------------------------+
| Host write of a filter entry and a frame | Order free. FILTER_ADDR and FILTER_PORT are separate writes, so |
| being checked                            | software clears VALID first, then writes the address, then the  |
|                                          | port with VALID.                                                |
+------------------------------------------+-----------------------------------------------------------------+
| Host threshold write (THR_INSTR) and an  | Order free. The evaluation uses the old or the new pair, never  |
| evaluation of that instrument            | a mix. Evaluations of frames whose first beat arrives after the |
|                                          | write response use the new pair.                                |
+------------------------------------------+-----------------------------------------------------------------+
| Scrub or lookup write-back of a          | The write-back is cancelled, and the newer write stands.        |
| corrected word and a host write, commit  |                                                                 |
| drain or error rewrite of the same word  |                                                                 |
+------------------------------------------+-----------------------------------------------------------------+
| Model write to a slot and a verify walk  | The verify fails (VERIFY_DONE = 1, VERIFY_PASS = 0), whatever   |
| of that slot                             | the data written.                                               |
+------------------------------------------+-----------------------------------------------------------------+
| Uncorrectable word of a slot found by    | The verify fails at once, and the walk reads no further word    |
| another reader and a verify walk of that | (section 13.3).                                                 |
| slot                                     |                                                                 |
+------------------------------------------+-----------------------------------------------------------------+
| Model write to a slot and a pending      | The activation is cancelled and ACTIVATE_REFUSED is set.        |
| activation of that slot                  |                                                                 |
+------------------------------------------+-----------------------------------------------------------------+
| ACTIVATE or REVERT and a packet in       | The packet keeps the slot it started with. Only frames that     |
| flight                                   | start after the command use the new slot.                       |
+------------------------------------------+-----------------------------------------------------------------+
| ACTIVATE or REVERT and a frame start in  | Order free, the frame uses the old or the new slot.             |
| the cycle the command is performed       |                                                                 |
+------------------------------------------+-----------------------------------------------------------------+
| Uncorrectable word in the active slot    | Both take effect. The active slot is retired, and the swap      |
| and a pending activation of the other    | still happens at the next frame start.                          |
| slot                                     |                                                                 |
+------------------------------------------+-----------------------------------------------------------------+
| Uncorrectable node or leaf word found by | Order free for an evaluation issued to the trees before the     |
| an evaluation of a packet in flight and  | frame start of the swap. A read before the swap finds the word  |
| the swap away from that packet's slot    | in the active slot, which is retired, and the swap still takes  |
|                                          | place. A read after it finds the word in the inactive slot,     |
|                                          | which is not retired (section 13.5). In both orders the         |
|                                          | evaluation is suppressed (EVAL_SUPPRESSED_ECC), the word enters |
|                                          | one ECC_UNCORRECTED fault with the packet's ID, and the slot    |
|                                          | loses VERIFIED.                                                 |
+------------------------------------------+-----------------------------------------------------------------+
| HOST_CLEAR or HOST_READ and traffic on   | The operation is placed between two packets in order with the   |
| the same instrument                      | messages (section 8.5).                                         |
+------------------------------------------+-----------------------------------------------------------------+
| HOST_CLEAR or HOST_READ and a gap on the | A clear stores the partition's EPOCH at the time it is          |
| instrument's partition                   | performed, between packets.                                     |
+------------------------------------------+-----------------------------------------------------------------+
| Two HOST_CLEAR or HOST_READ commands     | The second gets SLVERR while the first is pending.              |
+------------------------------------------+-----------------------------------------------------------------+
| A state command and a model command      | They are independent. The host issues one write at a time, so   |
|                                          | they never arrive in the same cycle.                            |
+------------------------------------------+-----------------------------------------------------------------+
| VERIFY while a verify is running, an     | SLVERR. A running walk or a pending activation continues, and   |
| activation is pending or the inactive    | the packets in flight keep their slot verified.                 |
| slot has evaluations in flight           |                                                                 |
+------------------------------------------+-----------------------------------------------------------------+
| Two writes on the host port              | Performed in issue order, each before its response.             |
+------------------------------------------+-----------------------------------------------------------------+
| A read and a write of the same register  | Order free, the read returns the old or the new value.          |
| in the same cycle                        |                                                                 |
+------------------------------------------+-----------------------------------------------------------------+
| STATS_SNAPSHOT and a counted event in    | Order free for that event, which is never lost from the live    |
| the same cycle                           | counter.                                                        |
+------------------------------------------+-----------------------------------------------------------------+
| A write of 1 to an IRQ_STATUS or         | The bit stays set.                                              |
| FAULT_FLAGS bit and its event in the     |                                                                 |
| same cycle                               |                                                                 |
+------------------------------------------+-----------------------------------------------------------------+
| A read of FAULT_HI and a fault arriving  | Order free, the new fault is stored or dropped with OVERFLOW.   |
| at a full queue in the same cycle        |                                                                 |
+------------------------------------------+-----------------------------------------------------------------+
| Clearing CTRL.ENABLE and a frame start   | Order free, the frame is accepted or dropped whole.             |
| in the same cycle                        |                                                                 |
+------------------------------------------+-----------------------------------------------------------------+
| ECC_INJECT armed and a write of that     | Order free, the flip applies to that write or to the next one.  |
| array in the same cycle                  |                                                                 |
+------------------------------------------+-----------------------------------------------------------------+
| Table window write and traffic           | Refused with SLVERR unless STATUS.IDLE is 1, so a table never   |
|                                          | changes under a packet.                                         |
+------------------------------------------+-----------------------------------------------------------------+

17. Performance
===============

17.1 Figures
------------

The figures in the following table hold for the full configuration (LANES = 16, 128 trees of
depth 6) at 320 MHz.

+------------+------------------------------------------------+----------------------------------------------+
| Figure     | Value                                          | Conditions                                   |
+============+================================================+==============================================+
| Latency    | at most 56 cycles from the input beat carrying | m_axis_tready_i held at 1, input at line     |
|            | byte H - 1 of a message to the first beat of   | rate, 32-byte messages back to back or       |
|            | its signal record on m_axis_tvalid_o           | isolated messages, a verified model active   |
+------------+------------------------------------------------+----------------------------------------------+
| Evaluation | every message evaluated, none dropped, for     | input at line rate in frames of up to 1,500  |
| throughput | 20,000 back-to-back 32-byte evaluating         | bytes of IPv4 total length (45 messages per  |
|            | messages                                       | frame)                                       |
+------------+------------------------------------------------+----------------------------------------------+
| State      | one message every 4 cycles into the state path | 16-byte messages at line rate never overrun  |
| update     | for any sequence of instruments, one           | the ingress buffer                           |
| rate       | instrument back to back included               |                                              |
+------------+------------------------------------------------+----------------------------------------------+
| Tree issue | one evaluation every 8 cycles (128 / LANES),   |                                              |
|            | less at most one issue cycle in 512 for        |                                              |
|            | bubbles (section 14.2)                         |                                              |
+------------+------------------------------------------------+----------------------------------------------+
| Scrub      | every word of every scrubbed array read within | evaluation at line rate, SCRUB_INTERVAL =    |
|            | 10 ms, the NODE and LEAF arrays within the     | 64, measured at reduced array sizes and      |
|            | bound of section 14.2 under any issue load     | scaled                                       |
+------------+------------------------------------------------+----------------------------------------------+

Latency is counted in clock cycles between the edge at which the input beat is taken and the
edge at which beat 0 of the record is first presented.

17.2 Stated limit
-----------------

The tree array issues one evaluation every 8 cycles, and 32-byte messages at
line rate arrive about 8.2 cycles apart. Evaluating messages shorter than 32 bytes can arrive
faster than that, for example 16-byte messages about 4.1 cycles apart. They then queue in the
evaluation queue, and their latency exceeds 56 cycles by the time spent queueing. When the
queue is full, the evaluation is dropped (EVAL_DROPPED, fault EVAL_QUEUE_FULL) and the state
update is kept. The reduced configuration issues one evaluation every 32 cycles, and neither
the latency nor the throughput figure applies to it.

18. Architecture
================

The units form one chain of ingress parser, ingress buffer, message framer, field extractor,
context manager, feature unit, evaluation queue, tree array, leaf and reduction unit, and
decision unit with the output FIFO. The model store, the error manager and the register file
sit beside the chain. A packet-end token follows each packet's last message through every
unit, and each unit acts on the packet's outcome when the token reaches it, so the commit
never overtakes an update or a score.

A token takes no issue slot of the tree array and leaves it in the first free issue cycle,
one per cycle. The leaf and reduction unit releases it only after the last score ahead of it
has left, 16 cycles after that evaluation's last issue slot reached the unit. Tokens that
come faster wait there in a FIFO of 16 tokens, which cannot stall the tree array's pipe of 9
cycles. The tree array therefore counts the tokens that it has launched and the unit has not
yet released, and it launches a token only while fewer than 16 are counted, so no token is
lost.

One active context beside the feature unit holds the state of the instrument being updated.
When a message names another instrument, the context retires through a second register that
collects its update results still in flight, and then into a speculative context buffer of
128 entries, enough for the 91 instruments that one packet can name and the previous packet's
entries still being written back. A lookup is resolved in message order against every version
in flight, the youngest first, then the buffer, then the state memory. At commit the packet's
entries drain to the state memory in commit order. These ordering rules are checked by the
Murphi models of the context protocol (make model).

Tree t runs in lane t mod LANES at issue slot t div LANES, and all lanes move in lockstep, one
level per cycle. Each node bank holds sibling pairs, so the pair that the next level needs is
read while the current level compares. The leaves of an issue slot enter the reduction
together, which adds them in the order of section 11.3 with the first log2(LANES) levels
across lanes and the rest across issue slots.
