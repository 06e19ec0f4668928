# =============================================================================
# seq_version_tests.py : top-level tests of sequence state and versions
# =============================================================================

import random

from . import fp
from . import profile as pf
from . import regs
from .engine import KIND_FP32, KIND_SYMBOL
from .error_tests import check_irq, drain_faults
from .frames import MODE_BURST, MODE_FLOOD, MODE_LINE, Message, build_frame, packet_payload
from .tests import ALWAYS_HIGH, close, test, thresholds

IRQ_ERRORS = regs.IRQ_FAULT | regs.IRQ_OVERFLOW | regs.IRQ_GAP | regs.IRQ_RETIRED
WORD = 2**32
HALF_RANGE = 2**63
SEQUENCE_SETTLE = 400
GAP_DISTANCES = [1, 2, 3, 90, WORD - 1, WORD, WORD + 1, 2**40, HALF_RANGE - 1]

# T_LATE names its symbol in its last bytes and stores its price into words 2 and 5,
# which the trees read before and after the message. T_PROBE evaluates and updates
# nothing, so a stale and an empty instrument score alike.
T_LATE = 10
T_PROBE = 11
LATE_SYMBOL_OFFSET = 56


# -----------------------------------------------------------------------------
# Shared steps
# -----------------------------------------------------------------------------


def start(sc, tables=None):
    sc.write(regs.IRQ_ENABLE, IRQ_ERRORS)
    pf.bring_up(sc, [], tables=tables)


def new_items(sc, base, partitions):
    """One instrument per entry of partitions, each on a slot no other test step uses."""
    taken = sc.__dict__.setdefault("taken_slots", set())
    items = []
    for k, partition in enumerate(partitions):
        slot = (53 * len(taken) + 7) % sc.instruments
        while slot in taken:
            slot = (slot + 1) % sc.instruments
        taken.add(slot)
        items.append(pf.Instrument(base + k, slot, partition))
    return items


def enroll(sc, items, signaling=()):
    for item in items:
        pf.map_symbol(sc, item.symbol, item.slot, item.partition)
    for item in signaling:
        thresholds(sc, item, ALWAYS_HIGH)


def sequence_point(sc, partitions, label):
    """Sequence state, GAP and FORMAT entries and IRQ_STATUS once a batch has ended."""
    sc.wait_records()
    sc.idle(SEQUENCE_SETTLE)
    sc.comment(label)
    sc.check_sequence(partitions)
    check_irq(sc, label)
    drain_faults(sc, label)
    sc.write(regs.IRQ_STATUS, regs.IRQ_GAP)


class TaggedFeed(pf.Feed):
    """Every other frame carries a VLAN tag, so the packet header takes both of its byte
    alignments."""

    def __init__(self, start=1):
        super().__init__(start)
        self.frames = 0

    def frame(self, partition, messages, **frame_args):
        self.frames += 1
        if self.frames % 2:
            frame_args.setdefault("vlan", 100 + self.frames)
        return super().frame(partition, messages, **frame_args)


def flagged(feed, partition, messages, flags, reserved=0xFFFFFFFF, message_flags=0xFF,
            sequence=None, advance=True, **frame_args):
    """A packet whose header FLAGS byte, reserved word and message FLAGS bytes are set as
    given, RESET being bit 0 of flags."""
    for message in messages:
        message.data[3] = message_flags
    seq = feed.next[partition] if sequence is None else sequence
    payload = bytearray(packet_payload(partition, seq, messages))
    payload[1] = flags
    payload[4:8] = reserved.to_bytes(4, "little")
    if advance:
        feed.next[partition] = seq + len(messages)
    return build_frame(bytes(payload), **frame_args)


def padded(frame, length):
    frame.data = frame.data + bytes(k & 0xFF for k in range(length))
    return frame


def late_tables(scenario):
    write = scenario.write
    write(regs.type_addr(T_LATE), regs.encode_type(1, 1, 0, 0, 0))
    write(regs.field_addr(T_LATE, 0),
          regs.encode_field(1, LATE_SYMBOL_OFFSET, False, KIND_SYMBOL, 0, 0))
    write(regs.field_addr(T_LATE, 1), regs.encode_field(1, 8, False, KIND_FP32, 0, 0))
    for word in (2, 5):
        write(regs.update_addr(T_LATE, word), regs.encode_update0(pf.U["store"], 1))
    write(regs.type_addr(T_PROBE), regs.encode_type(1, 1, 0, 0, 1))
    write(regs.field_addr(T_PROBE, 0), regs.encode_field(1, 4, False, KIND_SYMBOL, 0, 0))
    write(regs.field_addr(T_PROBE, 1), regs.encode_field(1, 8, False, KIND_FP32, 0, 0))


def late(item, rng):
    msg = Message(T_LATE, 64, rng.randint(0, 255))
    msg.put(8, 4, fp.from_float(item.price + rng.uniform(-1.0, 1.0)))
    msg.put(LATE_SYMBOL_OFFSET, 4, item.symbol)
    return msg


def probe(item, rng):
    msg = Message(T_PROBE, 16, rng.randint(0, 255))
    msg.put(4, 4, item.symbol)
    msg.put(8, 4, fp.from_float(item.price + rng.uniform(-1.0, 1.0)))
    return msg


# =============================================================================
# Distances, counts and header bits
# =============================================================================


def word_distances(sc, rng, feed):
    """Distances whose low or high 32-bit words alone would classify the packet wrongly,
    borrows across bit 32 and bit 63, a partial duplicate that keeps only its last
    message, one whose COUNT exceeds its messages, and unsynced partitions after an
    abort and a restart."""
    items = new_items(sc, 4000, range(4))
    a0, a1, a2, a3 = items
    enroll(sc, items, items)
    partitions = range(4)

    sc.comment("first packets: E[0] carries into the high word, p1 aborts unsynced")
    sc.send([feed.frame(0, [pf.quote(a0, rng), pf.status(a0, rng), pf.quote(a0, rng)],
                        sequence=WORD - 3),
             feed.frame(1, [pf.quote(a1, rng)], sequence=HALF_RANGE - 1, tuser=True,
                        advance=False),
             feed.frame(2, [pf.quote(a2, rng), pf.snapshot(a2, rng), pf.quote(a2, rng)],
                        sequence=0x1234_5678_9ABC_DEF0, reset=True),
             feed.frame(3, [pf.quote(a3, rng) for _ in range(4)], sequence=2**64 - 2)])
    sequence_point(sc, partitions, "first packets")

    sc.comment("borrows across bit 32 and bit 63")
    expected = WORD
    frames = [
        # d = -1: messages 1 and 2
        feed.frame(0, [pf.snapshot(a0, rng), pf.quote(a0, rng), pf.trade(a0, rng)],
                   sequence=WORD - 1, advance=False, mode=MODE_BURST),
        # d = -4, d + N = 0: whole duplicate
        feed.frame(0, [pf.snapshot(a0, rng), pf.quote(a0, rng), pf.quote(a0, rng),
                       pf.quote(a0, rng)], sequence=WORD - 2, advance=False, mode=MODE_BURST),
        # d = -4, d + N = 1: message 4 alone
        feed.frame(0, [pf.snapshot(a0, rng), pf.quote(a0, rng), pf.quote(a0, rng),
                       pf.quote(a0, rng), pf.tick(a0, rng)], sequence=WORD - 2, advance=False,
                   mode=MODE_BURST),
        # unsynced after the abort, so a first packet and no gap
        feed.frame(1, [pf.quote(a1, rng), pf.status(a1, rng)], sequence=HALF_RANGE,
                   mode=MODE_BURST),
        # d = -3 across bit 63: messages 3 and 4
        feed.frame(1, [pf.snapshot(a1, rng), pf.quote(a1, rng), pf.quote(a1, rng),
                       pf.quote(a1, rng), pf.trade(a1, rng)], sequence=HALF_RANGE - 1,
                   advance=False, mode=MODE_BURST),
        # d = -3 across the wrap: message 3 alone
        feed.frame(3, [pf.snapshot(a3, rng), pf.quote(a3, rng), pf.quote(a3, rng),
                       pf.quote(a3, rng)], sequence=2**64 - 1, advance=False, mode=MODE_BURST),
        feed.frame(2, [], mode=MODE_BURST),
    ]
    sc.send(frames)
    expected += 3
    feed.next[1] = HALF_RANGE + 4
    feed.next[3] = 3
    sequence_point(sc, partitions, "after the borrows")

    sc.comment("distances with equal low words, and a gap with a smaller low word")
    frames = [
        # d = +2^32: a gap that a low-word compare would take as in order
        feed.frame(0, [pf.quote(a0, rng), pf.snapshot(a0, rng), pf.quote(a0, rng)],
                   sequence=expected + WORD, mode=MODE_BURST),
        # d = -2^32: a duplicate that a low-word compare would take as in order
        feed.frame(0, [pf.snapshot(a0, rng), pf.quote(a0, rng)], sequence=expected,
                   advance=False, mode=MODE_BURST),
        # d = 2^32 - 1: the low word is one behind
        feed.frame(0, [pf.quote(a0, rng)], sequence=expected + WORD + 3 + WORD - 1,
                   mode=MODE_BURST),
        feed.frame(0, [pf.quote(a0, rng), pf.status(a0, rng)], mode=MODE_BURST),
        # d = -2^32 on partition 3, whose high word is 0
        feed.frame(3, [pf.snapshot(a3, rng), pf.quote(a3, rng)], sequence=3 - WORD,
                   advance=False, mode=MODE_BURST),
        feed.frame(3, [pf.quote(a3, rng)], mode=MODE_BURST),
        # d = +2^32 on a heartbeat of partition 2
        feed.frame(2, [], sequence=feed.next[2] + WORD, mode=MODE_BURST),
        feed.frame(2, [pf.quote(a2, rng)], mode=MODE_BURST),
    ]
    sc.send(frames)
    sequence_point(sc, partitions, "after the equal low words")

    sc.comment("a partial duplicate whose COUNT exceeds its messages aborts")
    expected = feed.next[0]
    frames = [
        feed.frame(0, [pf.quote(a0, rng), pf.quote(a0, rng), pf.snapshot(a0, rng)],
                   sequence=expected - 2, count=6, advance=False),
        feed.frame(0, [pf.quote(a0, rng)]),
        # COUNT far above the distance: still a whole duplicate, never checked
        feed.frame(0, [pf.snapshot(a0, rng)], sequence=expected - WORD, count=0xFFFF,
                   advance=False),
        feed.frame(1, [pf.quote(a1, rng)], sequence=feed.next[1] - 1, count=2, advance=False),
        feed.frame(1, [pf.quote(a1, rng)]),
    ]
    sc.send(frames)
    sequence_point(sc, partitions, "after the long counts")

    sc.comment("restarts behind E and beyond it")
    frames = [
        feed.frame(0, [pf.snapshot(a0, rng), pf.quote(a0, rng)], sequence=feed.next[0] - 10,
                   reset=True, mode=MODE_FLOOD),
        feed.frame(0, [pf.quote(a0, rng)], mode=MODE_FLOOD),
        feed.frame(1, [pf.quote(a1, rng)], sequence=feed.next[1] + WORD, reset=True,
                   mode=MODE_FLOOD),
        feed.frame(1, [pf.quote(a1, rng)], mode=MODE_FLOOD),
        feed.frame(3, [pf.quote(a3, rng), pf.snapshot(a3, rng)], sequence=feed.next[3],
                   reset=True, mode=MODE_FLOOD),
        feed.frame(3, [pf.quote(a3, rng)], mode=MODE_FLOOD),
    ]
    sc.send(frames)
    sequence_point(sc, partitions, "after the restarts")
    return items


def long_skips(sc, rng, feed):
    """Partial duplicates whose COUNT lets them skip more messages than a frame can
    hold, so every message present is skipped and the short payload aborts them, whole
    duplicates one message short of that, and a skip of 90 in a full packet."""
    items = new_items(sc, 4400, [4, 5])
    a, b = items
    enroll(sc, items, items)
    partitions = [4, 5]
    sc.send([feed.frame(4, [pf.quote(a, rng)], sequence=0x0000_0001_0000_FF00),
             feed.frame(5, [pf.quote(b, rng)], sequence=2**64 - 70)])

    sc.comment("skips of 128 to 65534 messages, each one short of COUNT")
    frames = []
    for skip in (128, 129, 256, 300, 0x8000, 0xFFFE):
        expected = feed.next[4]
        frames.append(feed.frame(4, [pf.quote(a, rng), pf.snapshot(a, rng), pf.quote(a, rng)],
                                 sequence=expected - skip, count=skip + 1, advance=False))
        frames.append(feed.frame(4, [pf.quote(a, rng)]))
    sc.send(frames)
    sequence_point(sc, partitions, "after the long skips")

    sc.comment("whole duplicates that a narrow distance would take as partial")
    frames = []
    for distance, count in ((0xFFFF, 0xFFFF), (70000, 0xFFFF), (0x10001, 3), (0x10000, 0xFFFF),
                            (2**32 + 1, 3), (2**48 + 2, 3)):
        frames.append(feed.frame(4, [pf.quote(a, rng), pf.snapshot(a, rng), pf.quote(a, rng)],
                                 sequence=feed.next[4] - distance, count=count,
                                 advance=False))
        frames.append(feed.frame(5, [pf.quote(b, rng)], sequence=feed.next[5] - distance,
                                 count=count, advance=False))
    frames.append(feed.frame(4, [pf.quote(a, rng)]))
    frames.append(feed.frame(5, [pf.quote(b, rng)]))
    sc.send(frames)
    sequence_point(sc, partitions, "after the whole duplicates")

    sc.comment("full packets that keep only their last messages")
    messages = [pf.status(a, rng) for _ in range(90)] + [pf.tick(a, rng)]
    first = feed.next[4] - 90
    sc.send([feed.frame(4, messages, sequence=first, advance=False),
             feed.frame(5, [pf.status(b, rng) for _ in range(90)] + [pf.tick(b, rng)],
                        sequence=feed.next[5] - 89, advance=False)])
    feed.next[4] = first + 91
    feed.next[5] += 2
    sc.send([feed.frame(4, [pf.quote(a, rng)]), feed.frame(5, [pf.quote(b, rng)])])
    sequence_point(sc, partitions, "after the full partial duplicates")
    return items


def header_bits(sc, rng):
    """Packet FLAGS bits 1 to 7, the reserved word and the message FLAGS bytes are
    ignored, so only bit 0 restarts a partition."""
    items = new_items(sc, 4800, [6, 7])
    a, b = items
    enroll(sc, items, items)
    feed = pf.Feed()
    partitions = [6, 7]
    sc.comment("first packets with every ignored bit set")
    sc.send([flagged(feed, 6, [pf.quote(a, rng), pf.status(a, rng)], 0xFE),
             flagged(feed, 7, [pf.quote(b, rng)], 0x80, reserved=0x00000001)])
    sequence_point(sc, partitions, "after the flagged first packets")
    sc.comment("in order, duplicate and gapped packets with bits 1 to 7 set")
    frames = [
        flagged(feed, 6, [pf.quote(a, rng)], 0xFE),
        flagged(feed, 6, [pf.snapshot(a, rng), pf.quote(a, rng)], 0x02,
                sequence=feed.next[6] - 2, advance=False),
        flagged(feed, 6, [pf.quote(a, rng), pf.snapshot(a, rng)], 0x7E,
                sequence=feed.next[6] + 4),
        flagged(feed, 6, [pf.quote(a, rng)], 0xAA, message_flags=0x01),
        flagged(feed, 7, [pf.quote(b, rng), pf.quote(b, rng)], 0x40,
                sequence=feed.next[7] - 1, advance=False),
    ]
    feed.next[7] += 1
    sc.send(frames)
    sequence_point(sc, partitions, "after the ignored bits")
    sc.comment("restarts with other bits set beside bit 0")
    sc.send([flagged(feed, 6, [pf.quote(a, rng)], 0xFF, sequence=feed.next[6] - 3),
             flagged(feed, 6, [pf.quote(a, rng)], 0x00, reserved=0x80000000),
             flagged(feed, 7, [], 0x81, sequence=feed.next[7]),
             flagged(feed, 7, [pf.quote(b, rng)], 0x10)])
    sequence_point(sc, partitions, "after the flagged restarts")
    return items


@test
def test_seq_word_boundaries(sc):
    """Sequence distances and message counts at the limits of their fields, in frames
    with and without a VLAN tag, and the header bits that classification ignores. The
    sequence registers are read after every batch."""
    rng = random.Random(360)
    start(sc)
    feed = TaggedFeed()
    items = word_distances(sc, rng, feed)
    items += long_skips(sc, rng, feed)
    items += header_bits(sc, rng)
    close(sc, items, partitions=range(8))


# =============================================================================
# Epochs across partitions and packet boundaries
# =============================================================================


def partition_mix(sc, rng, feed):
    """Packets of three partitions interleaved back to back, each naming instruments of
    its own partition and of others. Gaps, partial and whole duplicates, a gapped
    heartbeat, a failing gapped packet and a restart change the epochs, and one slot
    reached by symbols of two partitions is refreshed by one and used by the other."""
    a, b, c, d, e, shared = new_items(sc, 4100, [0, 0, 1, 1, 2, 0])
    alias = pf.Instrument(4150, shared.slot, 1)
    items = [a, b, c, d, e, shared, alias]
    enroll(sc, items, items)
    partitions = range(3)

    sc.comment("first packets")
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.quote(b, rng), pf.status(shared, rng)]),
             feed.frame(1, [pf.quote(c, rng), pf.quote(d, rng)]),
             feed.frame(2, [pf.quote(e, rng)])])
    sequence_point(sc, partitions, "first packets")

    sc.comment("gap on p0, partial duplicate on p1, duplicate on p2, gapped heartbeat on p1")
    feed.next[0] += 3
    first = feed.next[1] - 2
    frames = [
        feed.frame(0, [pf.quote(a, rng), pf.quote(c, rng), pf.snapshot(a, rng),
                       pf.quote(a, rng), pf.quote(b, rng), pf.snapshot(shared, rng),
                       pf.status(shared, rng)], mode=MODE_BURST),
        feed.frame(1, [pf.snapshot(c, rng), pf.status(c, rng), pf.quote(d, rng),
                       pf.quote(a, rng), pf.trade(d, rng)], sequence=first, advance=False,
                   mode=MODE_BURST),
        feed.frame(2, [pf.snapshot(e, rng), pf.quote(e, rng)], sequence=feed.next[2] - 3,
                   advance=False, mode=MODE_BURST),
        feed.frame(0, [pf.quote(b, rng), pf.quote(a, rng), pf.quote(shared, rng)],
                   mode=MODE_BURST),
    ]
    feed.next[1] = first + 5 + 4
    frames += [
        feed.frame(1, [], mode=MODE_BURST),
        # the shared slot carries the epoch of p0, which p1 now has too
        feed.frame(1, [pf.status(alias, rng), pf.quote(alias, rng), pf.quote(c, rng),
                       pf.trade(d, rng)], mode=MODE_BURST),
        feed.frame(2, [pf.quote(e, rng), pf.quote(b, rng)], mode=MODE_BURST),
    ]
    sc.send(frames)
    sequence_point(sc, partitions, "after the first round")

    sc.comment("failing gapped packet on p0, restart on p1")
    frames = [
        feed.frame(0, [pf.snapshot(b, rng), pf.quote(b, rng), pf.quote(a, rng),
                       pf.snapshot(shared, rng)], sequence=feed.next[0] + 2, tuser=True,
                   advance=False, mode=MODE_BURST),
        feed.frame(0, [pf.quote(b, rng), pf.quote(a, rng), pf.quote(shared, rng)],
                   mode=MODE_BURST),
        feed.frame(1, [pf.snapshot(c, rng), pf.quote(c, rng), pf.quote(d, rng),
                       pf.status(alias, rng)], sequence=rng.getrandbits(64), reset=True,
                   mode=MODE_BURST),
        feed.frame(0, [pf.quote(shared, rng), pf.quote(a, rng)], mode=MODE_BURST),
        feed.frame(1, [pf.quote(c, rng), pf.quote(alias, rng)], mode=MODE_BURST),
    ]
    sc.send(frames)
    sequence_point(sc, partitions, "after the second round")

    sc.comment("host clears after the gaps, then every instrument again")
    sc.host_clear(d.symbol)
    sc.host_clear(b.symbol, settle=0)
    sc.check_state(alias.symbol, "state of the shared slot through p1", settle=0)
    sc.send([feed.frame(1, [pf.quote(d, rng), pf.quote(alias, rng), pf.quote(c, rng)]),
             feed.frame(0, [pf.quote(b, rng), pf.quote(shared, rng), pf.quote(a, rng)]),
             feed.frame(2, [pf.quote(e, rng)])])
    sequence_point(sc, partitions, "after the clears")
    return items


def boundary_round(sc, rng, feed, p, q, a, b, shared, alias, mode):
    """Each pair of packets ends the first with an instrument that the second names
    first, while the second packet's effective epoch differs from the first's."""
    frames = [
        feed.frame(p, [pf.quote(b, rng), pf.quote(a, rng)], mode=mode),
        feed.frame(p, [pf.quote(a, rng), pf.status(a, rng)], sequence=feed.next[p] + 2,
                   mode=mode),
        feed.frame(p, [pf.status(b, rng), pf.snapshot(a, rng)], sequence=feed.next[p] + 1,
                   mode=mode),
        feed.frame(p, [pf.quote(a, rng), pf.quote(b, rng)], mode=mode),
        # the failing gapped snapshot leaves a one epoch behind the next gapped packet
        feed.frame(p, [pf.quote(b, rng), pf.snapshot(a, rng)], sequence=feed.next[p] + 3,
                   tuser=True, advance=False, mode=mode),
        feed.frame(p, [pf.quote(a, rng), pf.snapshot(b, rng)], sequence=feed.next[p] + 5,
                   mode=mode),
        # a duplicate snapshot between two packets of a, then a gapped heartbeat
        feed.frame(p, [pf.snapshot(a, rng), pf.quote(a, rng)], sequence=feed.next[p] - 2,
                   advance=False, mode=mode),
        feed.frame(p, [pf.quote(a, rng)], mode=mode),
        feed.frame(p, [], sequence=feed.next[p] + 1, mode=mode),
        feed.frame(p, [pf.quote(a, rng), pf.snapshot(a, rng)], mode=mode),
        # one slot through two partitions
        feed.frame(p, [pf.status(b, rng), pf.snapshot(shared, rng)], mode=mode),
        feed.frame(q, [pf.quote(alias, rng), pf.status(alias, rng)], mode=mode),
        feed.frame(q, [pf.snapshot(alias, rng)], sequence=feed.next[q] + 1, reset=True,
                   mode=mode),
        feed.frame(p, [pf.quote(shared, rng), pf.quote(a, rng)], mode=mode),
        feed.frame(q, [pf.quote(alias, rng)], mode=mode),
    ]
    sc.send(frames)


def epoch_boundaries(sc, rng, feed):
    """The last instrument of a packet is the first of the next one, which is gapped,
    in order after a gapped snapshot, gapped again after a failing one, behind a
    duplicate or a gapped heartbeat, or of another partition through a shared slot.
    Host clears of the shared slot through either symbol set the epoch of that
    symbol's partition."""
    p, q = 3, 4
    a, b, c, shared = new_items(sc, 4300, [p, p, q, p])
    alias = pf.Instrument(4350, shared.slot, q)
    items = [a, b, c, shared, alias]
    enroll(sc, items, items)
    partitions = [p, q]
    sc.send([feed.frame(p, [pf.snapshot(a, rng), pf.snapshot(b, rng), pf.snapshot(shared, rng)]),
             feed.frame(q, [pf.quote(c, rng)])])
    for mode, name in ((MODE_LINE, "line rate"), (MODE_BURST, "bursts"),
                       (MODE_FLOOD, "one beat per cycle")):
        sc.comment(f"packet boundaries at {name}")
        boundary_round(sc, rng, feed, p, q, a, b, shared, alias, mode)
        sequence_point(sc, partitions, f"after the boundaries at {name}")
        for item in (a, b, alias):
            sc.check_state(item.symbol, f"state of symbol {item.symbol} at {name}", settle=0)

    sc.comment("host clears of the shared slot through each partition")
    sc.host_clear(alias.symbol, settle=0)
    sc.send([feed.frame(p, [pf.quote(shared, rng)]), feed.frame(q, [pf.quote(alias, rng)])])
    sc.host_clear(shared.symbol)
    sc.send([feed.frame(q, [pf.quote(alias, rng)]), feed.frame(p, [pf.quote(shared, rng)])])
    sequence_point(sc, partitions, "after the clears of the shared slot")
    return items


@test
def test_seq_partition_mix(sc):
    """Gaps, duplicates, restarts and host clears change the epochs of five partitions
    while their packets interleave, while packets name instruments of other partitions
    and while one packet hands its last instrument to the next."""
    rng = random.Random(361)
    start(sc)
    feed = pf.Feed()
    items = partition_mix(sc, rng, feed)
    items += epoch_boundaries(sc, rng, feed)
    close(sc, items, partitions=range(5))


# =============================================================================
# Failing frames after speculative updates
# =============================================================================


def abort_chain(sc, rng, feed, a, b, mode):
    """Consecutive packets update a several times each, and the failing ones among them
    must leave the version of the last committing packet."""
    p = a.partition
    frames = [
        feed.frame(p, [pf.quote(a, rng), pf.trade(a, rng), pf.status(a, rng)], mode=mode),
        feed.frame(p, [pf.status(a, rng), pf.quote(a, rng), pf.status(b, rng),
                       pf.trade(a, rng), pf.status(a, rng)], tuser=True, advance=False,
                   mode=mode),
        feed.frame(p, [pf.status(a, rng), pf.tick(a, rng), pf.status(a, rng)],
                   trailer=bytes(4), advance=False, mode=mode),
        feed.frame(p, [pf.trade(a, rng), pf.status(a, rng)], count=3, advance=False,
                   mode=mode),
        feed.frame(p, [pf.quote(a, rng), pf.status(b, rng)], mode=mode),
        feed.frame(p, [pf.snapshot(a, rng), pf.quote(a, rng), pf.status(a, rng)],
                   sequence=feed.next[p] + 4, tuser=True, advance=False, mode=mode),
        feed.frame(p, [pf.status(a, rng), pf.trade(a, rng)], mode=mode),
        feed.frame(p, [pf.status(a, rng), pf.status(b, rng), pf.status(a, rng),
                       pf.status(a, rng), pf.tick(a, rng)], tuser=True, advance=False,
                   mode=mode),
        feed.frame(p, [pf.status(a, rng), pf.status(a, rng), pf.quote(a, rng)],
                   count=2, advance=False, mode=mode),
        feed.frame(p, [pf.tick(a, rng), pf.status(a, rng)], mode=mode),
    ]
    sc.send(frames)


def abort_chains(sc, rng, feed):
    """Runs of failing packets of every cause at the frame end, a failing gapped
    snapshot among them, each after several speculative updates of one instrument."""
    a, b = new_items(sc, 4200, [0, 0])
    enroll(sc, [a, b], [a])
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.status(a, rng), pf.status(b, rng)])])
    for mode, name in ((MODE_LINE, "line rate"), (MODE_BURST, "bursts"),
                       (MODE_FLOOD, "one beat per cycle")):
        sc.comment(f"abort chain at {name}")
        abort_chain(sc, rng, feed, a, b, mode)
        sequence_point(sc, [0], f"after the chain at {name}")
        sc.check_state(a.symbol, f"state of a after the chain at {name}", settle=0)
        sc.check_state(b.symbol, f"state of b after the chain at {name}", settle=0)
    return [a, b]


def aborts_behind_drain(sc, rng, feed):
    """A packet of 91 instruments commits, and short packets that update one of them
    follow at one beat per cycle while its committed entry may still wait for the
    drain. Failing ones among them must leave that entry as the newest version."""
    p = 1
    items = new_items(sc, 7000, [p] * 92)
    watched = {0: items[90], 1: items[0], 2: items[45], 3: items[91]}
    places = {0: 90, 1: 0, 2: 45, 3: 90}
    enroll(sc, items, watched.values())

    def long_packet(position):
        group = [item for item in items[:91] if item is not watched[position]]
        order = rng.sample(group, len(group)) if position == 2 else group
        place = places[position]
        order = order[:place] + [watched[position]] + order[place:90]
        return feed.frame(p, [pf.status(item, rng) for item in order])

    for position in range(4):
        a = watched[position]
        sc.comment(f"watched instrument at position {places[position]}")
        sc.send([
            long_packet(position),
            feed.frame(p, [pf.status(a, rng), pf.quote(a, rng), pf.status(a, rng)],
                       tuser=True, advance=False, mode=MODE_FLOOD),
            feed.frame(p, [pf.quote(a, rng)], mode=MODE_FLOOD),
            long_packet(position),
            feed.frame(p, [pf.status(a, rng), pf.trade(a, rng)], trailer=bytes(8),
                       advance=False, mode=MODE_FLOOD),
            feed.frame(p, [pf.snapshot(a, rng), pf.status(a, rng)],
                       sequence=feed.next[p] + 2, tuser=True, advance=False, mode=MODE_FLOOD),
            feed.frame(p, [pf.status(a, rng), pf.quote(a, rng)], mode=MODE_FLOOD),
            long_packet(position),
            feed.frame(p, [pf.quote(a, rng), pf.status(a, rng)], mode=MODE_FLOOD),
            feed.frame(p, [pf.status(a, rng), pf.tick(a, rng)], count=3, advance=False,
                       mode=MODE_FLOOD),
            feed.frame(p, [pf.trade(a, rng)], mode=MODE_FLOOD),
        ])
        sequence_point(sc, [p], f"after position {places[position]}")
        sc.check_state(a.symbol, f"state of the watched instrument {position}", settle=0)
    return items[0:92:7] + list(watched.values())


def padded_ends(sc, rng, feed):
    """Packets whose last beat, and with it the tuser flag, comes long after the IPv4
    total length, and the next packet naming the same instrument at once."""
    p = 2
    a, b = new_items(sc, 4700, [p, p])
    enroll(sc, [a, b], [a])
    sc.send([feed.frame(p, [pf.quote(a, rng), pf.status(a, rng), pf.quote(b, rng)])])
    for mode, name in ((MODE_LINE, "line rate"), (MODE_FLOOD, "one beat per cycle")):
        sc.comment(f"padded packet ends at {name}")
        frames = [
            padded(feed.frame(p, [pf.quote(a, rng), pf.status(a, rng)], tuser=True,
                              advance=False, mode=mode), 1000),
            feed.frame(p, [pf.quote(a, rng), pf.trade(a, rng)], mode=mode),
            padded(feed.frame(p, [pf.snapshot(a, rng), pf.quote(a, rng)],
                              sequence=feed.next[p] + 3, tuser=True, advance=False,
                              mode=mode), 3000),
            feed.frame(p, [pf.quote(a, rng)], mode=mode),
            padded(feed.frame(p, [pf.quote(a, rng), pf.status(a, rng)], mode=mode), 1500),
            feed.frame(p, [pf.quote(a, rng)], mode=mode),
            padded(feed.frame(p, [pf.quote(a, rng), pf.quote(a, rng), pf.tick(a, rng)],
                              sequence=feed.next[p] - 1, tuser=True, advance=False,
                              mode=mode), 700),
            padded(feed.frame(p, [pf.snapshot(a, rng)], sequence=feed.next[p] - 1,
                              tuser=True, advance=False, mode=mode), 900),
            padded(feed.frame(p, [], sequence=feed.next[p] + 2, tuser=True, advance=False,
                              mode=mode), 2500),
            feed.frame(p, [pf.quote(a, rng), pf.quote(b, rng)], mode=mode),
        ]
        sc.send(frames)
        sequence_point(sc, [p], f"after the padded ends at {name}")
        sc.check_state(a.symbol, f"state of a after the padded ends at {name}", settle=0)
    return [a, b]


@test
def test_seq_abort_after_chain(sc):
    """Failing packets after several speculative updates of one instrument by the
    packets before them, behind the drain of a full packet and after long padding.
    The committed state and the sequence state are read after every run."""
    rng = random.Random(362)
    start(sc)
    feed = pf.Feed()
    checked = abort_chains(sc, rng, feed)
    checked += aborts_behind_drain(sc, rng, feed)
    checked += padded_ends(sc, rng, feed)
    close(sc, checked, partitions=range(3))


# =============================================================================
# Buffer limit with older versions pending
# =============================================================================


@test
def test_seq_ring_overlap(sc):
    """Packets of 91 instruments back to back, each naming many instruments of the
    packet before it while that packet's versions still drain, so lookups resolve
    against pending versions while they wait for room. A packet of repeated
    instruments fails between them. Then HOST_CLEAR and HOST_READ fall among such
    packets, and the clear's own version needs an entry too. Their targets are named
    only by a packet that ended long before, so the results do not depend on where
    the operations fall."""
    rng = random.Random(363)
    start(sc)
    items = new_items(sc, 5000, [0] * 200)
    enroll(sc, items, (items[0], items[60], items[95], items[100], items[190]))
    feed = pf.Feed()

    def packet(group, **frame_args):
        return feed.frame(0, [pf.status(item, rng) for item in group], **frame_args)

    repeated = rng.sample(items[20:130], 46)
    repeated = repeated + rng.sample(repeated, 45)
    sc.comment("packets overlapping the one before, a failing one of repeats among them")
    sc.send([
        packet(items[0:91]),
        packet(items[45:136]),
        packet(repeated, tuser=True, advance=False),
        packet(items[100:191]),
        packet(items[0:45] + items[150:196]),
        packet(rng.sample(items[0:196], 91)),
    ])
    sc.comment("scores read the state that the packets left")
    sc.send([feed.frame(0, [pf.quote(items[0], rng), pf.trade(items[100], rng),
                            pf.quote(items[60], rng), pf.tick(items[190], rng)])])
    sequence_point(sc, [0], "after the overlapping packets")

    targets = new_items(sc, 5300, [0, 0, 0])
    cleared, read, spare = targets
    enroll(sc, targets, targets)
    sc.send([feed.frame(0, [pf.quote(cleared, rng), pf.status(cleared, rng),
                            pf.quote(read, rng), pf.trade(read, rng), pf.quote(spare, rng)])])
    sc.idle(2000)
    sc.comment("full packets with two clears and two reads among them")
    frames = [packet(items[0:91]), packet(items[91:182]),
              packet(items[40:131], tuser=True, advance=False), packet(items[0:91]),
              packet(items[99:190]), packet(items[0:45] + items[140:186]),
              packet(items[50:141])]
    batch = sc.send(frames, wait=False)
    sc.wait_beat(frames[1], 120)
    sc.host_clear(cleared.symbol, settle=0)
    sc.wait_beat(frames[3], 60)
    sc.check_state(read.symbol, "state read among the full packets", settle=0)
    sc.wait_beat(frames[5], 180)
    sc.host_clear(spare.symbol, settle=0)
    sc.check_state(cleared.symbol, "state of the cleared instrument among the packets",
                   settle=0)
    sc.wait_sent(batch)

    sc.comment("scores of the targets and of the full packets")
    sc.send([feed.frame(0, [pf.quote(cleared, rng), pf.quote(read, rng), pf.quote(spare, rng),
                            pf.quote(items[0], rng), pf.trade(items[95], rng)])])
    sequence_point(sc, [0], "after the full packets")
    sc.set_enable(False)
    sc.check_counters()
    for item in targets + items[0:200:11] + [items[60], items[95], items[135], items[186]]:
        sc.check_state(item.symbol, f"state of symbol {item.symbol}", settle=0)
    sc.finish()


# =============================================================================
# Epoch of every partition and reset
# =============================================================================


def partition_epochs(sc, rng, feed):
    """Partition p takes p + 1 gaps, so every EPOCH differs. A host clear and a gapped
    snapshot of one instrument in each partition must store that partition's epoch,
    also for a slot last written through a symbol of another partition."""
    items = new_items(sc, 5100, range(16))
    movers = [pf.Instrument(5200 + p, items[(p + 5) % 16].slot, p) for p in range(16)]
    enroll(sc, items + movers, items)
    sc.send([feed.frame(item.partition, [pf.quote(item, rng)]) for item in items])
    sequence_point(sc, range(16), "first packets")

    sc.comment("p + 1 gapped heartbeats on partition p")
    for step in range(16):
        frames = []
        for item in items[step:]:
            feed.next[item.partition] += 1 + step
            frames.append(feed.frame(item.partition, [], mode=MODE_BURST))
        sc.send(frames)
        if step % 3 == 2 or step == 15:
            sequence_point(sc, range(16), f"after gap step {step}")

    sc.comment("host clears through each partition's symbol, then quotes")
    for item in items:
        sc.host_clear(item.symbol, settle=0)
    for item in items:
        sc.check_state(item.symbol, f"cleared state of partition {item.partition}", settle=0)
    sc.send([feed.frame(item.partition, [pf.quote(item, rng), pf.quote(item, rng)])
             for item in items])
    sequence_point(sc, range(16), "after the clears")

    sc.comment("gapped snapshots through a symbol of another partition on the same slot")
    frames = []
    for mover in movers:
        feed.next[mover.partition] += 2
        frames.append(feed.frame(mover.partition, [pf.snapshot(mover, rng),
                                                   pf.status(mover, rng)], mode=MODE_BURST))
    sc.send(frames)
    sequence_point(sc, range(16), "after the gapped snapshots")
    for mover in movers:
        sc.check_state(mover.symbol, f"state through symbol {mover.symbol}", settle=0)
    sc.send([feed.frame(item.partition, [pf.quote(item, rng)]) for item in items]
            + [feed.frame(mover.partition, [pf.status(mover, rng)]) for mover in movers[:8]])
    sequence_point(sc, range(16), "after the last quotes")


@test
def test_seq_reset_state(sc):
    """Every partition ends with its own EPOCH, E and SYNCED, and a reset then falls
    while a packet of 91 instruments is draining and the next one arrives. Every
    partition must read 0 and unsynced afterwards, packets behind the old E must be
    first packets, and a restart heartbeat of an unsynced partition must be gapped."""
    rng = random.Random(364)
    start(sc)
    feed = pf.Feed()
    partition_epochs(sc, rng, feed)

    items = new_items(sc, 4500, [0, 1, 2])
    a, b, c = items
    others = new_items(sc, 8000, [0] * 90)
    enroll(sc, items + others, items)
    sc.comment("E, EPOCH and SYNCED moved once more on three partitions")
    sc.send([feed.frame(0, [pf.quote(a, rng)], sequence=2**40),
             feed.frame(1, [pf.quote(b, rng)], sequence=WORD + 7),
             feed.frame(2, [pf.quote(c, rng)])])
    feed.next[0] += 9
    sc.send([feed.frame(0, [pf.snapshot(a, rng), pf.quote(a, rng)]),
             feed.frame(1, [], sequence=feed.next[1] + 2),
             feed.frame(2, [pf.snapshot(c, rng), pf.quote(c, rng)], reset=True,
                        sequence=feed.next[2] - 4)])
    feed.next[0] += 1
    sc.send([feed.frame(0, [pf.quote(a, rng)])])
    sequence_point(sc, range(16), "before the reset")

    sc.comment("reset while the versions of a full packet drain")
    sc.send([feed.frame(0, [pf.status(item, rng) for item in others] + [pf.quote(a, rng)])],
            wait=False)
    sc.send([feed.frame(0, [pf.status(item, rng) for item in others[:60]])], wait=False,
            process=False)
    sc.wait_beat(sc.frames[-1], 40)
    sc.reset(200, 0)
    sc.wait_init()
    sc.comment("sequence state and counters after the reset")
    sc.check_sequence(range(16))
    sc.check_counters("after the reset")
    check_irq(sc, "after the reset")
    start(sc)
    enroll(sc, items + others, items)
    for item in items:
        sc.check_state(item.symbol, f"state of symbol {item.symbol} after the reset", settle=0)

    sc.comment("packets behind and ahead of the old E are first packets")
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.status(a, rng)], sequence=2**40 - 5),
             feed.frame(1, [], sequence=WORD + 100, reset=True),
             feed.frame(1, [pf.quote(b, rng)]),
             feed.frame(2, [pf.quote(c, rng)], sequence=3)])
    sequence_point(sc, range(16), "first packets after the reset")
    feed.next[0] += 2
    sc.send([feed.frame(0, [pf.quote(a, rng)]),
             feed.frame(2, [pf.quote(c, rng)], sequence=2, advance=False),
             feed.frame(2, [pf.quote(c, rng)])])
    sequence_point(sc, range(3), "after the first gap")
    close(sc, items, partitions=range(16))


# =============================================================================
# Host clear at a gapped packet end, and random traffic
# =============================================================================


def clears_at_gap_end(sc, rng, feed):
    """HOST_CLEAR of an instrument written while a gapped packet that updates it ends.
    The clear may fall before or after that packet, and either way the gapped packet
    and the next one score the instrument as missing. A clear performed before the
    packet with the epoch that the packet's gap gives would let its update through."""
    x, other = new_items(sc, 4600, [0, 1])
    enroll(sc, [x, other], [x])
    round_ = 0
    for beat in range(16):
        for delay in (0, 3):
            sc.comment(f"round {round_}: clear after beat {beat} of the gapped packet "
                       f"and {delay} cycles")
            sc.send([feed.frame(0, [pf.snapshot(x, rng), probe(x, rng)])])
            sc.idle(300)
            gapped = feed.frame(0, [late(x, rng)], sequence=feed.next[0] + 1,
                                reset=(round_ % 4 == 3))
            frames = [gapped, feed.frame(0, [probe(x, rng)]),
                      feed.frame(1, [pf.status(other, rng)])]
            batch = sc.send(frames, wait=False)
            sc.wait_beat(gapped, beat)
            if delay:
                sc.idle(delay)
            sc.host_clear(x.symbol, settle=0)
            sc.wait_sent(batch)
            sc.wait_records()
            round_ += 1
    sequence_point(sc, [0, 1], "after the clears")

    # the clears fell on either side, so x is made current again before it is read
    sc.send([feed.frame(0, [pf.snapshot(x, rng), probe(x, rng)])])
    return [x, other]


def random_packet(sc, rng, partition, pool, strangers):
    """One packet of a random class and ending, drawn against the model's own E."""
    engine = sc.engine
    expected = engine.expected[partition]
    count = rng.choice([0, 1, 2, 3, 4, 5])
    kind = rng.choices(["in order", "gap", "duplicate", "partial", "restart"],
                       [8, 3, 2, 2, 1])[0]
    if not engine.synced[partition] and kind in ("duplicate", "partial"):
        kind = "in order"
    if kind == "partial" and count < 2:
        count = 2
    mode = rng.choice([MODE_LINE, MODE_LINE, MODE_BURST, MODE_FLOOD])
    messages = []
    evaluations = 0
    for _ in range(count):
        roll = rng.random()
        item = rng.choice(strangers) if roll < 0.15 else rng.choice(pool)
        if roll > 0.85:
            messages.append(pf.snapshot(item, rng))
        elif evaluations < 2 and mode != MODE_FLOOD and rng.random() < 0.6:
            messages.append(pf.evaluating(item, rng, rng.choice([pf.T_QUOTE, pf.T_TRADE,
                                                                 pf.T_TICK])))
            evaluations += 1
        else:
            messages.append(pf.status(item, rng))
    if kind == "in order":
        sequence = expected
    elif kind == "gap":
        sequence = expected + rng.choice(GAP_DISTANCES)
    elif kind == "duplicate":
        sequence = expected - count - rng.choice([0, 1, 5, WORD])
    elif kind == "partial":
        sequence = expected - rng.randint(1, count - 1)
    else:
        sequence = rng.getrandbits(64)
    ending = rng.choices(["commit", "tuser", "trailer", "short", "long", "cut"],
                         [12, 2, 1, 1, 1, 1])[0]
    args = dict(sequence=sequence & (2**64 - 1), advance=False, reset=(kind == "restart"),
                mode=mode)
    if ending == "tuser":
        args["tuser"] = True
    elif ending == "trailer":
        args["trailer"] = bytes(rng.choice([1, 4, 15]))
    elif ending == "short" and count:
        args["count"] = count - 1
    elif ending == "long":
        args["count"] = count + rng.choice([1, 2, 300])
    frame = pf.Feed().frame(partition, messages, **args)
    if ending == "cut" and count:
        frame = pf.Feed().frame(partition, messages,
                                truncate=len(frame.data) - rng.randint(1, 12), **args)
    return frame


def random_mix(sc, rng):
    """Random packets of four partitions against the model's sequence state, with
    messages of other partitions, unknown symbols and two slots shared across
    partitions. Host clears and reads fall between batches."""
    items = new_items(sc, 5500, [p for p in range(4) for _ in range(3)])
    shared = [pf.Instrument(5590 + k, items[k].slot, (k + 1) % 4) for k in range(2)]
    unknown = pf.Instrument(5599, 0, 0)
    everyone = items + shared
    enroll(sc, everyone, everyone)
    pools = {p: [item for item in everyone if item.partition == p] for p in range(4)}
    for batch in range(14):
        sc.comment(f"random batch {batch}")
        for _ in range(18):
            p = rng.randrange(4)
            strangers = [item for item in everyone if item.partition != p] + [unknown]
            sc.send([random_packet(sc, rng, p, pools[p], strangers)], wait=False)
        sc.wait_sent(sc.batch)
        sequence_point(sc, range(4), f"after random batch {batch}")
        if batch % 3 == 2:
            sc.host_clear(rng.choice(everyone).symbol, settle=1000)
            sc.check_state(rng.choice(everyone).symbol, f"state after batch {batch}", settle=0)
    return everyone


@test
def test_seq_clear_at_gap_end(sc):
    """Host clears swept across the end of a gapped packet that updates the cleared
    instrument, then random traffic of every packet class and ending with host
    operations between the batches."""
    rng = random.Random(365)
    start(sc, tables=late_tables)
    feed = pf.Feed()
    items = clears_at_gap_end(sc, rng, feed)
    items += random_mix(sc, rng)
    close(sc, items, partitions=range(4))
