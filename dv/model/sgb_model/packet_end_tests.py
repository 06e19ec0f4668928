# =============================================================================
# packet_end_tests.py : top-level tests of format faults and packet ends
# =============================================================================

import random

from . import fp
from . import profile as pf
from . import regs
from .error_tests import (IRQ_ERRORS, check_disarmed, check_ecc, check_irq, drain_faults,
                          finish, inject, start)
from .frames import MODE_BURST, MODE_FLOOD, MODE_LINE
from .tests import ALWAYS_HIGH, same_partition, test, thresholds

# -----------------------------------------------------------------------------
# Shared steps
# -----------------------------------------------------------------------------


def cut(frame, payload_bytes):
    """The frame ends after payload_bytes bytes of its UDP payload."""
    frame.data = frame.data[:frame.payload_offset + payload_bytes]
    return frame


def partition_byte(frame, value):
    offset = frame.payload_offset
    frame.data = frame.data[:offset] + bytes([value]) + frame.data[offset + 1:]
    return frame


def read_faults(sc, label):
    """Every packet sent has ended, so its FORMAT entry is queued and IRQ_STATUS.FAULT
    set. Reading the queue empty clears the bit and irq_o."""
    sc.wait_records()
    sc.set_enable(False)
    sc.idle(200)
    check_irq(sc, label)
    drain_faults(sc, label)
    check_irq(sc, f"{label}, queue read")
    sc.set_enable(True)


def arm_flip(sc, double, bit_a, bit_b):
    """The SCB flip is armed while the block is stopped."""
    sc.set_enable(False)
    inject(sc, regs.ARR_SCB, double=double, bit_a=bit_a, bit_b=bit_b)
    sc.set_enable(True)


def check_flip_taken(sc, label):
    sc.set_enable(False)
    sc.idle(1000)
    check_disarmed(sc, label)
    check_ecc(sc, label)
    check_irq(sc, label)
    drain_faults(sc, label)
    sc.set_enable(True)


def close_all(sc, items, partitions=(0,), faults=False):
    sc.wait_records()
    sc.set_enable(False)
    sc.check_counters()
    sc.check_sequence(partitions)
    if faults:
        check_irq(sc, "end")
        drain_faults(sc, "end")
    for item in items:
        sc.check_state(item.symbol, f"state of symbol {item.symbol}", settle=0)
    sc.finish()


# -----------------------------------------------------------------------------
# FORMAT entries of errors found early and late in the packet
# -----------------------------------------------------------------------------

# Partitions whose bits differ, so that an INDEX taken from the previous packet, from
# part of the byte or from a cleared register shows
X_PARTITION = 13
Y_PARTITION = 6
Z_PARTITION = 9


@test
def test_format_fault_index(sc):
    """Every format error of the payload and the length error, each found in the first
    payload beat where its bytes allow it and in a later beat, after a good packet of
    another partition. The first payload beat holds payload bytes 0 to 5 without a VLAN
    tag and bytes 0 and 1 with one."""
    rng = random.Random(601)
    x = pf.Instrument(2001, 11, X_PARTITION)
    y = pf.Instrument(2002, 22, Y_PARTITION)
    z = pf.Instrument(2003, 33, Z_PARTITION)
    items = [x, y, z]
    feed = pf.Feed()
    sc.write(regs.IRQ_ENABLE, IRQ_ERRORS)
    pf.bring_up(sc, items)
    for item in items:
        thresholds(sc, item, ALWAYS_HIGH)
    sc.send([feed.frame(X_PARTITION, [pf.quote(x, rng)]),
             feed.frame(Y_PARTITION, [pf.quote(y, rng)]),
             feed.frame(Z_PARTITION, [pf.quote(z, rng)])])
    partitions = (X_PARTITION, Y_PARTITION, Z_PARTITION)

    def lead(item):
        return feed.frame(item.partition, [pf.quote(item, rng)])

    def failing(item, messages, **args):
        return feed.frame(item.partition, messages, advance=False, **args)

    def case(label, before, frame, extra=()):
        sc.comment(label)
        sc.send([lead(before), *extra, frame])
        read_faults(sc, label)

    # Length errors
    sc.comment("frames that end before the IPv4 total length")
    for vlan in (None, 7):
        tag = " with a VLAN tag" if vlan else ""
        runt = cut(failing(x, [pf.quote(x, rng)], vlan=vlan), -1)
        case(f"payload ends before PARTITION{tag}", y,
             cut(failing(x, [pf.quote(x, rng)], vlan=vlan), 0), extra=[runt])
        case(f"payload ends at PARTITION{tag}", y,
             cut(failing(x, [pf.quote(x, rng)], vlan=vlan), 1))
        for size in ((2, 4, 6) if vlan is None else (2, 3)):
            case(f"payload ends after {size} bytes{tag}", z,
                 cut(failing(x, [pf.quote(x, rng)], vlan=vlan), size))
        case(f"payload ends inside the packet header{tag}", z,
             cut(failing(x, [pf.quote(x, rng)], vlan=vlan), 11))
        case(f"payload ends with the packet header{tag}", y,
             cut(failing(x, [pf.quote(x, rng)], vlan=vlan), 16))
        case(f"payload ends inside message 1{tag}", y,
             cut(failing(x, [pf.quote(x, rng), pf.quote(x, rng)], vlan=vlan), 16 + 32 + 9))
    sc.check_counters("length errors")

    # PARTITION of 16 or more, always in the first payload beat
    sc.comment("PARTITION of 16 or more")
    for value, vlan in ((0x10, None), (0x10 | X_PARTITION, None), (0xF0, 5), (0xFF, None),
                        (0x80 | X_PARTITION, 5)):
        tag = " with a VLAN tag" if vlan else ""
        frame = partition_byte(failing(x, [pf.quote(x, rng), pf.quote(x, rng)], vlan=vlan),
                               value)
        case(f"PARTITION 0x{value:02x}{tag}", y, frame)
    case("PARTITION 0x9d in a heartbeat", z, partition_byte(failing(x, []), 0x9D))
    sc.check_counters("partition errors")

    # Message LENGTH out of range
    sc.comment("message LENGTH below 16 or above 64")
    case("LENGTH 15 in the first message header", y,
         failing(x, [pf.quote(x, rng).set_length_field(15), pf.quote(x, rng)]))
    case("LENGTH 65 in the first message header with a VLAN tag", z,
         failing(x, [pf.quote(x, rng).set_length_field(65)], vlan=3))
    case("LENGTH 0 in message 2", y,
         failing(x, [pf.quote(x, rng), pf.quote(x, rng), pf.quote(x, rng).set_length_field(0)]))
    case("LENGTH 0x0120 split over two beats, low byte 32", z,
         failing(x, [pf.status(x, rng, length=21), pf.quote(x, rng).set_length_field(0x0120),
                     pf.quote(x, rng)]))
    partial = feed.frame(X_PARTITION, [pf.quote(x, rng).set_length_field(15), pf.quote(x, rng)],
                         sequence=feed.next[X_PARTITION] - 1, advance=False)
    case("LENGTH 15 in a message that a partial duplicate skips", y, partial)
    sc.check_counters("length field errors")

    # Message past the end of the payload
    sc.comment("messages that run past the end of the payload")
    case("first message runs past the payload", y,
         failing(x, [], count=1, trailer=bytes(pf.quote(x, rng))[:20]))
    case("payload ends 3 bytes into the first message header", z,
         failing(x, [], count=1, trailer=bytes(pf.quote(x, rng))[:3]))
    for size in (1, 2):
        case(f"payload holds {size} header bytes of message 1", y,
             failing(x, [pf.quote(x, rng)], count=2, trailer=bytes(pf.quote(x, rng))[:size]))
    case("message 3 runs past the payload", z,
         failing(x, [pf.quote(x, rng) for _ in range(3)], count=4,
                 trailer=bytes(pf.quote(x, rng))[:31]))
    sc.check_counters("overrunning messages")

    # Bytes left after the last message
    sc.comment("payload bytes left after message N-1")
    case("heartbeat with 8 bytes after its header", y, failing(x, [], trailer=bytes(8)))
    case("heartbeat with 1 byte after its header and a VLAN tag", z,
         failing(x, [], trailer=bytes(1), vlan=9))
    case("1 byte after message 0", y, failing(x, [pf.quote(x, rng)], trailer=bytes(1)))
    case("a whole 16-byte message after message 1", z,
         failing(x, [pf.quote(x, rng), pf.quote(x, rng)], trailer=bytes(pf.status(x, rng))))
    sc.check_counters("bytes left")

    # Payload that ends before COUNT messages
    sc.comment("payload that ends before COUNT messages")
    case("header alone with COUNT 1", y, failing(x, [], count=1))
    case("header alone with COUNT 0xFFFF and a VLAN tag", z, failing(x, [], count=0xFFFF, vlan=2))
    case("two messages with COUNT 3", y, failing(x, [pf.quote(x, rng), pf.quote(x, rng)], count=3))
    sc.check_counters("short counts")

    sc.comment("good packets with 16- and 64-byte messages and a heartbeat, no fault")
    sc.send([feed.frame(X_PARTITION, [pf.status(x, rng), pf.wide(x, rng), pf.quote(x, rng)]),
             feed.frame(Y_PARTITION, []), lead(z)])
    close_all(sc, items, partitions, faults=True)


# -----------------------------------------------------------------------------
# The last active context at the packet end
# -----------------------------------------------------------------------------

# Rank trees over the thresholds 1 to 63 on w10 before the message and w12 after it,
# every default direction left, so a missing word reaches leaf 0
PROBE_TREES = {126: 22, 127: 17}


def probe_image(seed):
    image = pf.model_image(seed)
    for tree, feature in PROBE_TREES.items():
        for index in range(63):
            level = (index + 1).bit_length() - 1
            position = index - (2**level - 1)
            image.threshold[tree][index] = fp.from_float(float((2 * position + 1)
                                                               * 2**(5 - level)))
            image.ctrl[tree][index] = feature
        for leaf in range(64):
            image.leaf[tree][leaf] = fp.from_float(float(leaf + 1))
    return image


def level(item, rng, k):
    """A status message that stores k + 0.5 into state word 10 of item."""
    return pf.status(item, rng).put(8, 4, 8 * k + 4)


@test
def test_last_context_packet_end(sc):
    """Packets whose last message updates instrument a commit or abort, and the next
    packet evaluates a from the state they leave. Then an SCB flip armed before a packet
    lands in the entry that its last context retires into at the packet end."""
    rng = random.Random(602)
    a = pf.Instrument(3001, 7, 0)
    b = pf.Instrument(3002, 70, 0)
    items = [a, b]
    feed = pf.Feed()
    start(sc, items, image=probe_image(41))
    thresholds(sc, a, ALWAYS_HIGH)
    thresholds(sc, b, ALWAYS_HIGH)
    sc.send([feed.frame(0, [level(a, rng, 3), level(b, rng, 4)])])

    def pair(label, first, tuser=False, mode=0, second=None):
        """first commits, or aborts with tuser, and the next packet follows at once."""
        sc.comment(label)
        frame = feed.frame(0, first, advance=not tuser, tuser=tuser, mode=mode)
        after = feed.frame(0, second or [pf.quote(a, rng)], mode=mode)
        sc.send([frame, after])
        sc.check_state(a.symbol, f"a after {label}")

    sc.comment("a is the last context of the first packet, the next one follows at once")
    for mode in (0, MODE_BURST):
        speed = " at one beat per cycle" if mode else ""
        pair(f"a alone commits{speed}", [level(a, rng, 10 + mode)], mode=mode)
        pair(f"a alone aborts{speed}", [level(a, rng, 20 + mode)], tuser=True, mode=mode)
        pair(f"b then a commits{speed}", [level(b, rng, 5), level(a, rng, 30 + mode)],
             mode=mode)
        pair(f"b then a aborts{speed}", [level(b, rng, 6), level(a, rng, 40 + mode)],
             tuser=True, mode=mode)
        pair(f"a, b, a aborts{speed}",
             [level(a, rng, 41), level(b, rng, 7), level(a, rng, 42 + mode)], tuser=True,
             mode=mode, second=[pf.quote(a, rng), pf.quote(b, rng)])
        pair(f"a, a commits{speed}", [level(a, rng, 43), level(a, rng, 44 + mode)], mode=mode,
             second=[pf.quote(b, rng), pf.quote(a, rng)])
    pair("a then a skipped message commits",
         [level(a, rng, 45), pf.quote(pf.Instrument(555, 0, 0), rng)])
    sc.comment("a then a format error")
    sc.send([feed.frame(0, [level(a, rng, 46)], count=2, advance=False),
             feed.frame(0, [pf.quote(a, rng)])])
    sc.check_state(a.symbol, "a after the format error")
    pair("a snapshot aborts", [pf.snapshot(a, rng)], tuser=True)
    pair("a snapshot commits", [pf.snapshot(a, rng)])
    pair("a refreshed after the snapshot", [level(a, rng, 47)])
    sc.wait_records()

    def flipped(label, double, first, tuser=False, count=None, before=()):
        """The flip is armed while the block is idle, and the packet after the one that
        takes it waits for the commit drain."""
        sc.comment(label)
        arm_flip(sc, double, 2, 9)
        if before:
            sc.send(list(before))
            sc.wait_records()
            check_disarmed(sc, f"{label}, packets without a context")
        aborts = tuser or count is not None
        sc.send([feed.frame(0, first, advance=not aborts, tuser=tuser, count=count)])
        sc.wait_records()
        check_flip_taken(sc, label)
        sc.send([feed.frame(0, [pf.quote(a, rng)])])
        sc.check_state(a.symbol, f"a after {label}")

    sc.comment("SCB flips taken by the last context at the packet end")
    flipped("double flip, a alone commits", True, [level(a, rng, 50)])
    pair("a refreshed by a snapshot", [pf.snapshot(a, rng), level(a, rng, 51)])
    flipped("double flip, a alone aborts", True, [level(a, rng, 52)], tuser=True)
    flipped("single flip, a alone commits", False, [level(a, rng, 53)])
    flipped("double flip, a twice, the second version replaces the first", True,
            [level(a, rng, 54), level(a, rng, 55)])
    pair("a snapshot and a refresh", [pf.snapshot(a, rng), level(a, rng, 56)])
    flipped("single flip, b then a commits, b takes it", False,
            [level(b, rng, 8), level(a, rng, 57)])
    # Eight 64-byte messages of b give a's first version time to reach the buffer. A
    # lookup that meets the version still in flight takes it there and reads no entry.
    flipped("double flip in a's first version, found by its next lookup, packet aborts", True,
            [level(a, rng, 58)] + [pf.status(b, rng, length=64) for _ in range(8)]
            + [level(a, rng, 59)], tuser=True)
    heartbeat = feed.frame(0, [])
    skipped = feed.frame(0, [pf.quote(pf.Instrument(555, 0, 0), rng)])
    flipped("double flip after a heartbeat and a packet with no lookup, a aborts", True,
            [level(a, rng, 60)], tuser=True, before=[heartbeat, skipped])
    flipped("double flip, a then a format error", True, [level(a, rng, 61)], count=2)
    finish(sc, items)


# -----------------------------------------------------------------------------
# A length error together with format errors
# -----------------------------------------------------------------------------


@test
def test_format_with_length_error(sc):
    """Packets whose frame ends before the IPv4 total length after a format error of the
    payload, each after a good packet of another partition. Each packet must queue one
    FORMAT entry and count once in PKT_FORMAT_ERROR."""
    rng = random.Random(603)
    x = pf.Instrument(2101, 12, X_PARTITION)
    y = pf.Instrument(2102, 23, Y_PARTITION)
    items = [x, y]
    feed = pf.Feed()
    sc.write(regs.IRQ_ENABLE, IRQ_ERRORS)
    pf.bring_up(sc, items)
    for item in items:
        thresholds(sc, item, ALWAYS_HIGH)
    sc.send([feed.frame(X_PARTITION, [pf.quote(x, rng)]),
             feed.frame(Y_PARTITION, [pf.quote(y, rng)])])

    def failing(messages, **args):
        return feed.frame(X_PARTITION, messages, advance=False, **args)

    def case(label, frame):
        sc.comment(label)
        sc.send([feed.frame(Y_PARTITION, [pf.quote(y, rng)]), frame])
        read_faults(sc, label)

    # Message 1 starts at payload byte 48, so its header ends in a later beat than the
    # first payload beat with and without a VLAN tag
    for vlan in (None, 4):
        tag = " with a VLAN tag" if vlan else ""
        case(f"LENGTH 15 in message 1, the frame ends inside it{tag}",
             cut(failing([pf.quote(x, rng), pf.quote(x, rng).set_length_field(15),
                          pf.quote(x, rng)], vlan=vlan), 16 + 32 + 12))
        case(f"LENGTH 65 in message 1, the frame ends two messages later{tag}",
             cut(failing([pf.quote(x, rng), pf.quote(x, rng).set_length_field(65),
                          pf.quote(x, rng), pf.quote(x, rng)], vlan=vlan), 16 + 3 * 32 + 4))
        case(f"PARTITION 0x2d, the frame ends inside message 0{tag}",
             cut(partition_byte(failing([pf.quote(x, rng)], vlan=vlan), 0x20 | X_PARTITION),
                 16 + 20))
        case(f"message 0 runs past the payload, the frame ends inside it{tag}",
             cut(failing([], count=1, trailer=bytes(pf.quote(x, rng))[:28], vlan=vlan),
                 16 + 12))
    sc.check_counters("format and length errors")

    # Message 1 starts at payload byte 38, the first byte of a beat without a VLAN tag
    case("LENGTH 0 in a header that only the frame's last beat holds",
         cut(failing([pf.status(x, rng, length=22), pf.quote(x, rng).set_length_field(0)]),
             38 + 5))
    sc.check_counters("a format error in the last beat")

    sc.comment("good packets after the failing ones, no fault")
    sc.send([feed.frame(X_PARTITION, [pf.status(x, rng), pf.quote(x, rng)]),
             feed.frame(Y_PARTITION, [pf.quote(y, rng)])])
    close_all(sc, items, (X_PARTITION, Y_PARTITION), faults=True)


# -----------------------------------------------------------------------------
# Versions in flight and the SCB
# -----------------------------------------------------------------------------


@test
def test_version_in_flight(sc):
    """An SCB flip is armed while the block is idle, and the first version of instrument
    a in the next packet takes it. A later message of a finds the flip when two lookups
    lie between the two messages and another instrument resolves among them, in 16-byte
    messages at one beat per cycle and at line rate. When only skipped lookups lie
    between, the active context serves a, never reads the entry, and a's second version
    replaces it."""
    rng = random.Random(604)
    a = pf.Instrument(3101, 9, 0)
    b = pf.Instrument(3102, 90, 0)
    c = pf.Instrument(3103, 190, 0)
    other = pf.Instrument(3104, 140, 1)
    unknown = pf.Instrument(3105, 0, 0)
    items = [a, b, c, other]
    feed = pf.Feed()
    start(sc, items)
    for item in items:
        thresholds(sc, item, ALWAYS_HIGH)
    sc.send([feed.frame(0, [pf.tick(a, rng), pf.status(b, rng), pf.status(c, rng)])])
    sc.wait_records()

    def flipped(label, double, messages, mode=0, tuser=False):
        sc.comment(label)
        arm_flip(sc, double, 5, 17)
        sc.send([feed.frame(0, messages, advance=not tuser, tuser=tuser, mode=mode)])
        sc.wait_records()
        check_flip_taken(sc, label)
        sc.check_state(a.symbol, f"a after {label}")

    def refresh():
        sc.send([feed.frame(0, [pf.snapshot(a, rng), pf.tick(a, rng)])])
        sc.check_state(a.symbol, "a after its snapshot")

    sc.comment("two lookups between, another instrument among them: the lookup reads the SCB")
    for mode in (MODE_BURST, 0):
        speed = "at one beat per cycle" if mode else "at line rate"
        flipped(f"double flip, a, b, c, a {speed}", True,
                [pf.tick(a, rng), pf.status(b, rng), pf.status(c, rng), pf.tick(a, rng)],
                mode=mode)
        refresh()
        flipped(f"single flip, a, b, c, a {speed}", False,
                [pf.tick(a, rng), pf.status(b, rng), pf.status(c, rng), pf.tick(a, rng)],
                mode=mode)
        flipped(f"single flip, a, b, unknown symbol, a {speed}", False,
                [pf.tick(a, rng), pf.status(b, rng), pf.status(unknown, rng), pf.tick(a, rng)],
                mode=mode)
        flipped(f"double flip, a, partition mismatch, b, a {speed}", True,
                [pf.tick(a, rng), pf.status(other, rng), pf.status(b, rng), pf.tick(a, rng)],
                mode=mode)
        refresh()
    flipped("double flip, a, b, c, a, the packet aborts", True,
            [pf.tick(a, rng), pf.status(b, rng), pf.status(c, rng), pf.tick(a, rng)],
            mode=MODE_BURST, tuser=True)

    sc.comment("only skipped lookups between: the active context serves a")
    for mode in (MODE_BURST, 0):
        speed = "at one beat per cycle" if mode else "at line rate"
        flipped(f"double flip, a, unknown symbol, a {speed}", True,
                [pf.tick(a, rng), pf.status(unknown, rng), pf.tick(a, rng)], mode=mode)
        flipped(f"double flip, a, unknown symbol, partition mismatch, a {speed}", True,
                [pf.tick(a, rng), pf.status(unknown, rng), pf.status(other, rng),
                 pf.tick(a, rng), pf.status(b, rng)], mode=mode)
    finish(sc, items, partitions=(0, 1))


# -----------------------------------------------------------------------------
# Messages cut by the frame end
# -----------------------------------------------------------------------------


@test
def test_message_cut_by_frame_end(sc):
    """Frames that end before the IPv4 total length inside or just after a message that
    has begun. The bytes that arrived, the last beat's included, are received, so a
    message whose byte H - 1 arrived is processed with them and a message header that
    arrived is counted in MESSAGES. A message whose byte H - 1 did not arrive is never
    handed to the model, so it makes no update and no evaluation. If its symbol field
    arrived, its lookup is made and counted as any lookup, and the next packet's first
    message must not take that lookup's response."""
    rng = random.Random(605)
    a = pf.Instrument(3201, 19, 0)
    b = pf.Instrument(3202, 91, 0)
    unknown = pf.Instrument(3203, 0, 0)
    items = [a, b]
    feed = pf.Feed()
    start(sc, items)
    for item in items:
        thresholds(sc, item, ALWAYS_HIGH)
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.quote(b, rng)])])

    def case(label, size, vlan=None, second=b):
        sc.comment(label)
        frame = feed.frame(0, [pf.quote(a, rng), pf.quote(second, rng)], advance=False,
                           vlan=vlan)
        sc.send([cut(frame, size), feed.frame(0, [pf.quote(a, rng), pf.quote(b, rng)])])
        sc.wait_records()
        sc.check_counters(label)
        sc.check_state(a.symbol, f"a after {label}")

    # Message 1 starts at payload byte 48, frame byte 90 without a VLAN tag
    case("message 0 ends and message 1's header arrives in the last beat", 16 + 32 + 5)
    case("message 1's LENGTH arrives before the last beat and its TYPE in it", 16 + 32 + 3,
         vlan=5)
    case("message 1's byte H - 1 would be in the closing beat", 16 + 32 + 31)
    case("message 1's symbol field arrives and its byte H - 1 does not", 16 + 32 + 20)
    case("message 1's symbol field arrives in the last beat, with a VLAN tag", 16 + 32 + 8,
         vlan=5)
    case("message 1's frame ends before its symbol field", 16 + 32 + 6)
    case("message 1 of an unknown symbol ends after its symbol field", 16 + 32 + 12,
         second=unknown)
    case("message 1 of a ends after its symbol field, behind message 0 of a", 16 + 32 + 12,
         second=a)
    case("the packet header and message 0's header arrive in the last beat", 16 + 5)
    finish(sc, items)



# -----------------------------------------------------------------------------
# A lookup of the next packet and the commit drain
# -----------------------------------------------------------------------------

# The time at which a message's version is written is not seen at the ports, so a flip
# cannot be aimed at a version that N writes after those of other instruments. The entries
# ahead of a come from the packet before N instead. Unknown-symbol fillers that open N
# write no version, so a flip armed among them lands in a's version.
FILLER_LENGTH = 64
FILLERS = {MODE_LINE: 2, MODE_FLOOD: 5}
HEADERS = 16


@test
def test_lookup_meets_drain(sc):
    """Packet N commits a version of instrument a whose SCB entry holds an armed flip,
    and packet N+1 follows at once with a as its first message, so that its lookup can
    meet that entry before the commit drain has written it. a is drained first (alone or
    ahead of 8 other instruments of N) or behind the 24, 56 or 91 entries of a packet that
    committed just before N. Then N aborts."""
    rng = random.Random(606)
    a = pf.Instrument(3301, 7, 0)
    others = [pf.Instrument(4000 + k, 16 + 2 * k, 0) for k in range(91)]
    unknown = pf.Instrument(3305, 0, 0)
    items = [a] + others
    feed = pf.Feed()
    start(sc, items, image=probe_image(43))
    thresholds(sc, a, ALWAYS_HIGH)
    sc.send([feed.frame(0, [level(a, rng, 3)] + [pf.status(o, rng) for o in others[:45]]),
             feed.frame(0, [pf.status(o, rng) for o in others[45:]])])
    sc.wait_records()
    sc.set_enable(False)
    sc.spacing = False

    def case(label, double, fast, after=0, before=0, tuser=False):
        """N holds a, then after others. With before others, a packet of them commits
        just ahead of N, and the flip is armed among fillers that open N."""
        sc.comment(label)
        code = regs.encode_inject(regs.ARR_SCB, 3, 11, double)
        # a flood frame leaves no gap before the next one
        mode = MODE_FLOOD if fast else MODE_LINE
        fillers = FILLERS[mode] if before else 0
        middle = fillers // 2
        frames = []
        if before:
            frames.append(feed.frame(0, [pf.status(o, rng) for o in others[:before]]))
        messages = ([pf.status(unknown, rng, length=FILLER_LENGTH) for _ in range(fillers)]
                    + [level(a, rng, 40 + after + before)]
                    + [pf.status(o, rng) for o in others[:after]])
        packet = feed.frame(0, messages, advance=not tuser, tuser=tuser, mode=mode)
        # A double flip that the lookup finds first suppresses the evaluation of a's first
        # message, and one that the drain finds first leaves it a stale instrument, so a
        # status message goes first
        following = [level(a, rng, 9), pf.tick(a, rng)] if double else [pf.tick(a, rng)]
        frames += [packet, feed.frame(0, following, mode=MODE_BURST if fast else mode)]
        if before:
            sc.write_in_packet(packet, middle, regs.ECC_INJECT, code)
        else:
            sc.write(regs.ECC_INJECT, code)
        sc.set_enable(True)
        batch = sc.send(frames, wait=False)
        if any(frame.idle for frame in frames):
            raise AssertionError(f"{sc.name}: {label} is not sent back to back")
        if before:
            sc.wait_beat(packet, (packet.payload_offset + HEADERS + FILLER_LENGTH * middle) // 8)
            sc.issue_in_packet(packet, middle)
        sc.wait_sent(batch)
        sc.wait_records()
        sc.set_enable(False)
        sc.idle(1000)
        check_disarmed(sc, label)
        sc.check_counters(label)
        check_ecc(sc, label)
        check_irq(sc, label)
        drain_faults(sc, label)
        sc.check_state(a.symbol, f"a after {label}", settle=0)

        # a snapshot refreshes a poisoned a for the next case
        sc.set_enable(True)
        sc.send([feed.frame(0, [pf.snapshot(a, rng), level(a, rng, 5)])])
        sc.wait_records()
        sc.set_enable(False)

    for fast in (False, True):
        speed = "at one beat per cycle" if fast else "at line rate"
        for double in (False, True):
            flip = "double" if double else "single"
            case(f"{flip} flip, a alone, {speed}", double, fast)
            case(f"{flip} flip, a ahead of 8 others, {speed}", double, fast, after=8)
            for before in (24, 56, 91):
                case(f"{flip} flip, a behind {before} entries of the packet before, {speed}",
                     double, fast, before=before)

    sc.comment("packet N aborts, so its entries are never drained")
    for fast in (False, True):
        speed = "at one beat per cycle" if fast else "at line rate"
        case(f"double flip, a alone aborts, {speed}", True, fast, tuser=True)
        case(f"double flip, a behind 91 entries of the packet before aborts, {speed}", True,
             fast, before=91, tuser=True)
        case(f"single flip, a ahead of 8 others aborts, {speed}", False, fast, after=8,
             tuser=True)
    sc.set_enable(True)
    finish(sc, items)


# -----------------------------------------------------------------------------
# Packet-end tokens released in a burst
# -----------------------------------------------------------------------------


@test
def test_token_burst_flood(sc):
    """Four packets of one evaluating quote, then 40 heartbeats, every frame at one beat
    per cycle. The heartbeats' tokens queue behind the four evaluations and then leave the
    evaluation queue one per cycle, while the last score is still in the reduction. The
    same traffic follows at line rate. Every quote packet gets its signal and confirm."""
    rng = random.Random(607)
    items = same_partition(sc, 2)
    a, b = items
    feed = pf.Feed()
    pf.bring_up(sc, items)
    thresholds(sc, a, ALWAYS_HIGH)
    sc.spacing = False
    for mode, speed in ((MODE_FLOOD, "at one beat per cycle"), (MODE_LINE, "at line rate")):
        sc.comment(f"4 quote packets and 40 heartbeats {speed}")
        frames = [feed.frame(0, [pf.quote(items[k % 2], rng)], mode=mode) for k in range(4)]
        frames += [feed.frame(0, [], mode=mode) for _ in range(40)]
        sc.send(frames)
        sc.wait_records()
        sc.comment(f"a quote packet after the heartbeats {speed}")
        sc.send([feed.frame(0, [pf.quote(a, rng)], idle=500)])
    close_all(sc, items)


@test
def test_token_burst_backlog(sc):
    """Packets of one 16-byte evaluating message at line rate arrive faster than the
    reduced tree array issues them, so every packet's token waits behind its evaluation
    and the ingress buffer fills. Heartbeats at line rate follow. They leave the ingress
    buffer faster than line rate while the last evaluations issue, and their tokens then
    leave the evaluation queue one per cycle. Input stays at line rate at the port."""
    rng = random.Random(608)
    items = same_partition(sc, 2)
    a, b = items
    feed = pf.Feed()
    pf.bring_up(sc, items)
    thresholds(sc, a, ALWAYS_HIGH)
    sc.spacing = False
    sc.loose_groups.add(1)
    sc.comment("group 1: 40 packets of one 16-byte evaluating message, then 40 heartbeats")
    frames = [feed.frame(0, [pf.tick(items[k % 2], rng)], group=1) for k in range(40)]
    frames += [feed.frame(0, [], group=1) for _ in range(40)]
    sc.send(frames)
    sc.wait_records()
    sc.comment("a quote packet after the backlog")
    sc.send([feed.frame(0, [pf.quote(a, rng)], idle=500)])
    sc.wait_records()
    sc.set_enable(False)
    sc.check_counters(reported=("EVAL_DROPPED", "SIGNALS"))
    sc.report(regs.counter_addr("EVAL_DROPPED"), "EVAL_DROPPED", check=2)
    sc.report(regs.counter_addr("PKT_OVERRUN"), "PKT_OVERRUN")
    sc.check_sequence((0,))
    for item in items:
        sc.check_state(item.symbol, f"state of symbol {item.symbol}", settle=0)
    sc.finish()


def short_packet(feed):
    """A heartbeat cut after six payload bytes, sent at one beat per cycle. It is a
    packet of six beats at the input and one in the ingress buffer, and it aborts for
    its length error (FORMAT)."""
    return cut(feed.frame(0, [], mode=MODE_FLOOD), 6)


@test
def test_token_credit_limit(sc):
    """Packet ends pile up behind an evaluation and then leave the evaluation queue
    faster than the leaf unit may release them, so that the tree array runs out of token
    credit. A full packet of 91 status messages holds the state path, or four quote
    packets hold the tree array, or both, while short packets of one buffer beat each
    collect in the ingress buffer. Every frame is sent at one beat per cycle. Signaling
    packets sit ahead of the burst, inside it and behind it, some of them failing, and
    every one must get its signals and exactly one confirm or retract in order. The last
    round sends heartbeats, which commit, in place of the short packets."""
    rng = random.Random(609)
    items = same_partition(sc, 2)
    a, b = items
    feed = pf.Feed()
    sc.write(regs.IRQ_ENABLE, IRQ_ERRORS)
    pf.bring_up(sc, items)
    thresholds(sc, a, ALWAYS_HIGH)
    thresholds(sc, b, ALWAYS_HIGH)
    sc.spacing = False

    def quotes(count, failing_last=False):
        frames = []
        for k in range(count):
            failing = failing_last and k == count - 1
            frames.append(feed.frame(0, [pf.quote(items[k % 2], rng)], mode=MODE_FLOOD,
                                     advance=not failing, tuser=failing))
        return frames

    def status_packet():
        return feed.frame(0, [pf.status(a, rng) for _ in range(91)], mode=MODE_FLOOD)

    sc.comment("status packet, 4 quote packets, 40 short packets, then quote packets of "
               "which the second fails")
    frames = [status_packet()] + quotes(4)
    frames += [short_packet(feed) for _ in range(40)]
    frames += [feed.frame(0, [pf.quote(a, rng)], mode=MODE_FLOOD),
               feed.frame(0, [pf.quote(b, rng)], mode=MODE_FLOOD, advance=False, tuser=True),
               feed.frame(0, [pf.quote(a, rng)], mode=MODE_FLOOD)]
    sc.send(frames)
    read_faults(sc, "status packet and 40 short packets")

    sc.comment("4 quote packets, the last failing, and 40 short packets with a quote packet "
               "after the 20th")
    frames = quotes(4, failing_last=True)
    frames += [short_packet(feed) for _ in range(20)]
    frames += quotes(1)
    frames += [short_packet(feed) for _ in range(20)]
    frames += quotes(2)
    sc.send(frames)
    read_faults(sc, "quote packets and 40 short packets")

    sc.comment("status packet, 1 quote packet and 40 short packets, then a quote packet")
    frames = [status_packet()] + quotes(1)
    frames += [short_packet(feed) for _ in range(40)]
    frames += quotes(1)
    sc.send(frames)
    read_faults(sc, "status packet, 1 quote packet and 40 short packets")

    sc.comment("status packet, 4 quote packets and 40 heartbeats, then a quote packet")
    frames = [status_packet()] + quotes(4)
    frames += [feed.frame(0, [], mode=MODE_FLOOD) for _ in range(40)]
    frames += quotes(1)
    sc.send(frames)
    sc.wait_records()
    sc.send([feed.frame(0, [pf.quote(a, rng)], idle=500)])
    close_all(sc, items)
