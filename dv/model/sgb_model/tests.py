# =============================================================================
# tests.py : top-level test scenarios
# =============================================================================

import random

from . import fp
from . import profile as pf
from . import regs
from .engine import STATE_WORDS, ModelImage
from .frames import MODE_BURST, MODE_LINE, Message, build_frame
from .scenario import SINK_RANDOM, SINK_READY, SINK_STALLED, Scenario

ALWAYS_HIGH = (0xFF7FFFFF, fp.NEG_INF)  # every finite score is above UPPER
NEVER = (fp.POS_INF, fp.NEG_INF)

TESTS = {}


def test(function):
    TESTS[function.__name__] = function
    return function


# -----------------------------------------------------------------------------
# Shared steps
# -----------------------------------------------------------------------------


def thresholds(sc, item, pair):
    pf.set_thresholds(sc, item.slot, pair[0], pair[1])


def close(sc, items, partitions=(0, 1, 2)):
    """Drain, disable, then compare counters, sequence state and committed state."""
    sc.wait_records()
    sc.set_enable(False)
    sc.check_counters()
    sc.check_sequence(partitions)
    for item in items:
        sc.check_state(item.symbol, f"state of symbol {item.symbol}", settle=0)
    sc.finish()


def same_partition(sc, count, partition=0):
    items = pf.instruments(3 * count, sc.instruments)
    return [item for item in items if item.partition == partition][:count]


# -----------------------------------------------------------------------------
# Basic operation
# -----------------------------------------------------------------------------


@test
def test_basic(sc):
    rng = random.Random(1)
    items = pf.instruments(4, sc.instruments)
    feed = pf.Feed()
    sc.wait_init()
    sc.comment("register bus responses")
    sc.read(regs.ID, "ID")
    sc.read(0x0500, "hole between windows", mask=0, resp=regs.DECERR)
    sc.write(0x0500, 1, expect=regs.DECERR)
    sc.write(regs.COMMAND_ARG + 2, 1, expect=regs.SLVERR)
    sc.read(regs.COMMAND_ARG + 2, "unaligned", mask=0, resp=regs.SLVERR)
    sc.write(regs.COMMAND_ARG, 0xA5A5_0001)
    sc.write(regs.COMMAND_ARG, 0x1234_5678, strb=0x3, expect=regs.SLVERR)
    sc.read(regs.COMMAND_ARG, "COMMAND_ARG after a partial strobe")
    sc.write(regs.ID, 0, expect=regs.SLVERR)
    sc.write(regs.COMMAND, 0x77, expect=regs.SLVERR)
    sc.write(regs.counter_addr("FRAMES"), 0, expect=regs.SLVERR)
    sc.comment("reset values")
    for addr, name in [(regs.CTRL, "CTRL"), (regs.STATUS, "STATUS"), (regs.IRQ_ENABLE,
                       "IRQ_ENABLE"), (regs.COMMAND_STATUS, "COMMAND_STATUS"),
                       (regs.MODEL_STATUS, "MODEL_STATUS"), (regs.THR_UPPER, "THR_UPPER"),
                       (regs.THR_LOWER, "THR_LOWER"), (regs.SCRUB_INTERVAL, "SCRUB_INTERVAL")]:
        sc.read(addr, f"{name} after reset")
    pf.bring_up(sc, items)
    sc.read(regs.STATUS, "STATUS while enabled")
    thresholds(sc, items[0], ALWAYS_HIGH)
    sc.comment("one packet, one signal, confirm")
    sc.send([feed.frame(0, [pf.quote(items[0], rng)])])
    close(sc, items)


@test
def test_vlan_untagged(sc):
    rng = random.Random(2)
    items = pf.instruments(6, sc.instruments)
    feed = pf.Feed()
    pf.bring_up(sc, items)
    thresholds(sc, items[0], ALWAYS_HIGH)
    frames = []
    for k in range(12):
        vlan = [None, 100, 4095, 0][k % 4]
        item = items[k % 6]
        messages = [pf.evaluating(item, rng), pf.quote(items[0], rng)] if item.partition == 0 \
            else [pf.evaluating(item, rng)]
        frames.append(feed.frame(item.partition, messages, vlan=vlan))
    sc.send(frames)
    sc.comment("tagged frame with a non-IPv4 inner EtherType, and a QinQ outer tag")
    sc.send([feed.frame(0, [pf.quote(items[0], rng)], advance=False, vlan=7, ethertype=0x86DD),
             feed.frame(0, [pf.quote(items[0], rng)], advance=False, ethertype=0x88A8)])
    sc.send([feed.frame(0, [pf.quote(items[0], rng)], vlan=12)])
    sc.comment("evaluating messages starting in every byte lane")
    a = items[0]
    frames = []
    for shift in range(1, 8):
        messages = [pf.status(a, rng, length=16 + shift), pf.quote(a, rng),
                    pf.tick(a, rng, length=32), pf.trade(a, rng, length=40),
                    pf.wide(a, rng)]
        frames.append(feed.frame(0, messages, vlan=(9 if shift % 2 else None)))
    sc.send(frames)
    close(sc, items)


@test
def test_drop_reasons(sc):
    rng = random.Random(3)
    items = pf.instruments(6, sc.instruments)
    a = items[0]
    feed = pf.Feed()
    pf.bring_up(sc, items, enable=False)
    thresholds(sc, a, ALWAYS_HIGH)
    sc.comment("frame while disabled")
    sc.send([feed.frame(0, [pf.quote(a, rng)], advance=False)])
    sc.set_enable(True)

    def good(**args):
        return feed.frame(0, [pf.quote(a, rng)], advance=False, **args)

    sc.comment("every frame drop reason")
    bad = [
        good(truncate=40),
        good(ethertype=0x86DD),
        good(ip_version=6),
        good(ihl=6),
        good(chksum=0x0000),
        good(flags=1),
        good(frag=10),
        good(flags=2),
        good(proto=6),
        feed.frame(0, [Message(pf.T_STATUS, 16)] * 92, advance=False),
        build_frame(bytes(15)),
        good(udp_length=8 + 16 + 32 + 2),
        good(dst="10.1.2.4"),
        good(dport=5001),
        good(dst="239.1.1.1"),
    ]
    # flags=2 is DF alone, so that frame is accepted and takes one sequence number
    sc.send(bad)
    feed.next[0] += 1

    sc.comment("packet errors after acceptance, none of which moves the sequence")
    frames = []

    def failing(messages, **args):
        frames.append(feed.frame(0, messages, advance=False, **args))

    failing([pf.quote(a, rng), pf.quote(a, rng)], tuser=True)
    failing([pf.quote(a, rng), pf.quote(a, rng), pf.quote(a, rng)])
    frames[-1].data = frames[-1].data[:frames[-1].payload_offset + 16 + 32 + 10]
    failing([pf.quote(a, rng)])
    frames[-1].data = bytes([16]).join([frames[-1].data[:frames[-1].payload_offset],
                                        frames[-1].data[frames[-1].payload_offset + 1:]])
    failing([pf.quote(a, rng), pf.quote(a, rng).set_length_field(15), pf.quote(a, rng)])
    failing([pf.quote(a, rng), pf.quote(a, rng).set_length_field(65), pf.quote(a, rng)])
    failing([pf.quote(a, rng)], count=2, trailer=bytes(pf.quote(a, rng))[:20])
    failing([pf.quote(a, rng)], trailer=bytes(8))
    failing([pf.quote(a, rng), pf.quote(a, rng)], count=3)
    frames.append(feed.frame(0, [pf.quote(a, rng)]))
    sc.send(frames)

    sc.comment("messages skipped by type, symbol, partition and layout")
    other = [item for item in items if item.partition == 1][0]
    unknown_symbol = pf.Instrument(555, 0, 0)
    huge_symbol = pf.Instrument(20000, 0, 0)
    skipped = [
        Message(12, 16), Message(200, 20), pf.quote(unknown_symbol, rng),
        pf.quote(huge_symbol, rng), pf.quote(other, rng),
        Message(pf.T_NO_SYMBOL, 16), Message(pf.T_LONG, 32).put(4, 4, a.symbol),
        pf.quote(a, rng),
    ]
    sc.send([feed.frame(0, skipped), feed.frame(0, [])])
    close(sc, items)


@test
def test_long_frame_drop(sc):
    rng = random.Random(4)
    items = pf.instruments(3, sc.instruments)
    a = items[0]
    feed = pf.Feed()
    pf.bring_up(sc, items)
    thresholds(sc, a, ALWAYS_HIGH)

    def full(**args):
        messages = [pf.quote(a, rng) for _ in range(45)] + [pf.status(a, rng)]
        return feed.frame(0, messages, **args)

    sc.comment("largest accepted packet, then padding after the IPv4 total length")
    sc.send([full()])
    padded = full()
    padded.data += bytes(rng.randint(0, 255) for _ in range(600))
    sc.send([padded])
    jumbo = full()
    jumbo.data += bytes(9000 - len(jumbo.data))
    sc.send([jumbo])
    sc.comment("IPv4 total length above 1500")
    long_one = feed.frame(0, [pf.quote(a, rng) for _ in range(45)] + [Message(pf.T_STATUS, 17)],
                          advance=False)
    longer = feed.frame(0, [pf.quote(a, rng) for _ in range(48)], advance=False)
    sc.send([long_one, longer, feed.frame(0, [pf.quote(a, rng)])])
    close(sc, items)


# -----------------------------------------------------------------------------
# Speculation, commit and abort
# -----------------------------------------------------------------------------


@test
def test_marker_last_beat_tuser(sc):
    rng = random.Random(5)
    items = same_partition(sc, 2)
    a, b = items
    feed = pf.Feed()
    pf.bring_up(sc, items)
    thresholds(sc, a, ALWAYS_HIGH)
    sc.comment("marker in the final beat, good frame, then the same with tuser")
    sc.send([feed.frame(0, [pf.quote(b, rng), pf.quote(a, rng)])])
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.quote(a, rng)], tuser=True, advance=False)])
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.quote(b, rng)])])
    sc.send([feed.frame(0, [pf.trade(a, rng)])])
    sc.comment("full last beat with tuser, then a good frame")
    sc.send([feed.frame(0, [pf.quote(b, rng), pf.quote(a, rng)], vlan=5, tuser=True,
                        advance=False),
             feed.frame(0, [pf.quote(a, rng)], vlan=5)])
    sc.send([feed.frame(0, [pf.tick(a, rng), pf.quote(a, rng)], tuser=True, advance=False,
                        mode=MODE_BURST),
             feed.frame(0, [pf.quote(b, rng), pf.quote(a, rng)], mode=MODE_BURST)])
    close(sc, items)


@test
def test_two_msgs_failing_frame(sc):
    rng = random.Random(6)
    items = same_partition(sc, 2)
    a, b = items
    feed = pf.Feed()
    pf.bring_up(sc, items)
    thresholds(sc, a, ALWAYS_HIGH)
    sc.send([feed.frame(0, [pf.quote(a, rng)])])
    sc.comment("two messages for one instrument in a failing frame")
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.trade(a, rng)], tuser=True, advance=False)])
    sc.wait_records()
    sc.check_state(a.symbol, "state after the failed frame")
    sc.send([feed.frame(0, [pf.quote(a, rng)])])
    sc.comment("the same with a format error and with a snapshot inside")
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.quote(a, rng)], trailer=bytes(4),
                        advance=False)])
    sc.send([feed.frame(0, [pf.snapshot(a, rng), pf.quote(a, rng), pf.quote(b, rng)],
                        tuser=True, advance=False)])
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.quote(b, rng), pf.quote(a, rng)])])
    close(sc, items)


def interleaved(sc, pattern, seed):
    rng = random.Random(seed)
    items = same_partition(sc, len(set(pattern)))
    feed = pf.Feed()
    pf.bring_up(sc, items)
    thresholds(sc, items[0], ALWAYS_HIGH)
    frames = []
    for k in range(24):
        mode = MODE_BURST if k % 2 else MODE_LINE
        messages = []
        evaluations = 0
        for position, letter in enumerate(pattern * 2):
            item = items[ord(letter) - ord("A")]
            if evaluations < 3 and (position + k) % 2 == 0:
                messages.append(pf.tick(item, rng))
                evaluations += 1
            else:
                messages.append(pf.status(item, rng))
        tuser = k % 5 == 3
        frames.append(feed.frame(0, messages, tuser=tuser, advance=not tuser, mode=mode))
    sc.send(frames)
    close(sc, items, partitions=(0,))


@test
def test_aba_min_spacing(sc):
    sc.comment("A, B, A at 16-byte spacing, line rate and bursts")
    interleaved(sc, "ABA", 7)


@test
def test_abca_min_spacing(sc):
    sc.comment("A, B, C, A at 16-byte spacing, line rate and bursts")
    interleaved(sc, "ABCA", 8)


@test
def test_signal_last_in_packet_x100(sc):
    rng = random.Random(9)
    items = same_partition(sc, 4)
    signaling = items[0]
    feed = pf.Feed()
    pf.bring_up(sc, items)
    thresholds(sc, signaling, ALWAYS_HIGH)
    for item in items[1:]:
        thresholds(sc, item, NEVER)
    frames = []
    for k in range(100):
        messages = [pf.evaluating(rng.choice(items[1:]), rng, rng.choice([pf.T_QUOTE, pf.T_TRADE]))
                    for _ in range(rng.randint(0, 4))]
        messages.append(pf.quote(signaling, rng))
        tuser = k % 10 == 9
        frames.append(feed.frame(0, messages, tuser=tuser, advance=not tuser))
    sc.send(frames)
    close(sc, items, partitions=(0,))


@test
def test_back_to_back_packets_abort(sc):
    rng = random.Random(10)
    items = same_partition(sc, 2)
    a, b = items
    feed = pf.Feed()
    pf.bring_up(sc, items)
    thresholds(sc, a, ALWAYS_HIGH)
    frames = []
    for k in range(40):
        messages = [pf.quote(a, rng), pf.trade(b, rng), pf.quote(a, rng)]
        mode = MODE_BURST if k % 3 == 0 else MODE_LINE
        if k % 4 == 1:
            frames.append(feed.frame(0, messages, tuser=True, advance=False, mode=mode))
        elif k % 4 == 3:
            frames.append(feed.frame(0, messages, count=4, advance=False, mode=mode))
        else:
            frames.append(feed.frame(0, messages, mode=mode))
    sc.send(frames)
    close(sc, items, partitions=(0,))


@test
def test_alternating_16b_line_rate(sc):
    rng = random.Random(11)
    items = same_partition(sc, 2)
    feed = pf.Feed()
    pf.bring_up(sc, items)
    frames = [feed.frame(0, [pf.status(items[i % 2], rng) for i in range(91)]) for _ in range(20)]
    sc.send(frames)
    sc.send([feed.frame(0, [pf.quote(items[0], rng), pf.quote(items[1], rng)])])
    close(sc, items, partitions=(0,))


@test
def test_single_instrument_16b_line_rate(sc):
    rng = random.Random(12)
    items = same_partition(sc, 1)
    feed = pf.Feed()
    pf.bring_up(sc, items)
    frames = [feed.frame(0, [pf.status(items[0], rng) for i in range(91)]) for _ in range(20)]
    sc.send(frames)
    sc.send([feed.frame(0, [pf.quote(items[0], rng)])])
    close(sc, items, partitions=(0,))


@test
def test_sink_stall_failing_packet(sc):
    rng = random.Random(13)
    items = same_partition(sc, 2)
    a, b = items
    feed = pf.Feed()
    pf.bring_up(sc, items)
    thresholds(sc, a, ALWAYS_HIGH)
    sc.sink(SINK_STALLED)
    sc.comment("five packets of five signals fill 30 entries of the stalled FIFO")
    for _ in range(5):
        sc.send([feed.frame(0, [pf.quote(a, rng) for _ in range(5)])])
    sc.comment("a failing packet signals three times, then a good one once")
    sc.send([feed.frame(0, [pf.quote(a, rng) for _ in range(3)], tuser=True, advance=False)])
    sc.send([feed.frame(0, [pf.quote(a, rng)])])
    sc.idle(3000)
    sc.sink(SINK_READY)
    sc.wait_records()
    sc.idle(200)
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.quote(b, rng), pf.quote(a, rng)])])
    sc.comment("random backpressure")
    sc.sink(SINK_RANDOM, 60, 77)
    sc.send([feed.frame(0, [pf.quote(a, rng) for _ in range(4)], tuser=(k == 2),
                        advance=(k != 2)) for k in range(6)])
    sc.wait_records()
    sc.sink(SINK_READY)
    close(sc, items, partitions=(0,))


# -----------------------------------------------------------------------------
# Thresholds and special values
# -----------------------------------------------------------------------------

SPECIALS = [fp.POS_ZERO, fp.NEG_ZERO, fp.POS_INF, fp.NEG_INF, fp.QNAN, 0xFFC00000, 0x7F800001,
            0x00000001, 0x80000001, fp.MAX_NORMAL, fp.from_float(1.0), fp.from_float(-1.0)]


def special_image():
    """Roots on raw field 1 against special thresholds, lower nodes all left (feature 0
    is switched off), so the score's bits record every root decision."""
    image = ModelImage()
    for tree in range(24):
        image.threshold[tree][0] = SPECIALS[tree % len(SPECIALS)]
        image.ctrl[tree][0] = 1 | (tree // len(SPECIALS)) << 8
        sign = -1.0 if tree % 3 == 1 else 1.0
        image.leaf[tree][32] = fp.from_float(sign * 2.0 ** -(tree + 1))
    for tree, (threshold, left, right, default_right) in enumerate([
            (1.0, 0, fp.POS_INF, 0), (2.0, 0, fp.NEG_INF, 1),
            (-3.0, fp.MAX_NORMAL, 0, 0), (-3.0, fp.MAX_NORMAL, 0, 0)], start=24):
        image.threshold[tree][0] = fp.from_float(threshold)
        image.ctrl[tree][0] = 2 | default_right << 8
        image.leaf[tree][0] = left
        image.leaf[tree][32] = right
    image.threshold[28][0] = fp.NEG_ZERO
    image.ctrl[28][0] = 2 | 1 << 8
    image.leaf[28][0] = fp.from_float(0.0078125)
    image.threshold[29][0] = fp.from_float(-1e30)
    image.ctrl[29][0] = 1
    image.leaf[29][0] = fp.NEG_INF
    return image


@test
def test_thresholds_special_values(sc):
    rng = random.Random(14)
    items = pf.instruments(6, sc.instruments)
    feed = pf.Feed()

    def feature_zero_off(scenario):
        scenario.write(regs.feature_addr(0), 0)

    pf.bring_up(sc, items, image=special_image(), tables=feature_zero_off)
    pairs = [(fp.NEG_ZERO, fp.POS_ZERO), (fp.QNAN, 0xFFC00001), (fp.POS_INF, fp.NEG_INF),
             (fp.NEG_INF, fp.POS_INF), (0x00000001, 0x80000001),
             (fp.from_float(0.5), fp.from_float(-0.5))]
    for item, pair in zip(items, pairs):
        thresholds(sc, item, pair)
    second = [fp.POS_ZERO, fp.NEG_ZERO, fp.from_float(1.5), fp.from_float(2.5),
              fp.from_float(-4.0), fp.QNAN, 0x7F800001, fp.NEG_INF]
    frames = []
    for k, a_bits in enumerate(SPECIALS):
        for item in items:
            messages = [pf.special(item, rng, a_bits, second[(k + j) % len(second)])
                        for j in range(3)]
            frames.append(feed.frame(item.partition, messages))
    sc.send(frames)
    close(sc, items)


# -----------------------------------------------------------------------------
# Sequence gaps, snapshots and duplicates
# -----------------------------------------------------------------------------


@test
def test_gap_snapshot(sc):
    rng = random.Random(15)
    items = pf.instruments(6, sc.instruments)
    a, b = [item for item in items if item.partition == 0][:2]
    c = [item for item in items if item.partition == 1][0]
    feed = pf.Feed()
    pf.bring_up(sc, items)
    thresholds(sc, a, ALWAYS_HIGH)
    sc.write(regs.IRQ_ENABLE, regs.IRQ_GAP)
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.quote(b, rng)]),
             feed.frame(1, [pf.quote(c, rng)])])
    sc.comment("gap: stale until the snapshot inside the gapped packet")
    feed.next[0] += 5
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.snapshot(a, rng), pf.quote(a, rng),
                            pf.quote(b, rng)])])
    sc.send([feed.frame(0, [pf.quote(b, rng), pf.quote(a, rng)])])
    sc.comment("failed gapped packet leaves the epoch and the staleness alone")
    gap_sequence = feed.next[0] + 3
    sc.send([feed.frame(0, [pf.snapshot(b, rng), pf.quote(b, rng)], sequence=gap_sequence,
                        tuser=True, advance=False)])
    sc.send([feed.frame(0, [pf.quote(b, rng), pf.quote(a, rng)])])
    sc.comment("RESET flag, gapped heartbeat, then snapshots")
    sc.send([feed.frame(0, [pf.quote(a, rng)], reset=True)])
    feed.next[0] += 7
    sc.send([feed.frame(0, [])])
    sc.send([feed.frame(0, [pf.snapshot(a, rng), pf.quote(a, rng), pf.quote(b, rng),
                            pf.snapshot(b, rng), pf.quote(b, rng)]),
             feed.frame(1, [pf.quote(c, rng)])])
    sc.wait_records()
    sc.read(regs.IRQ_STATUS, "IRQ_STATUS.GAP", mask=regs.IRQ_GAP)
    sc.write(regs.IRQ_STATUS, regs.IRQ_GAP)
    sc.read(regs.IRQ_STATUS, "IRQ_STATUS.GAP after clear", mask=regs.IRQ_GAP)
    close(sc, items)


@test
def test_gap_host_clear(sc):
    rng = random.Random(16)
    items = same_partition(sc, 2)
    a, b = items
    feed = pf.Feed()
    pf.bring_up(sc, items)
    thresholds(sc, a, ALWAYS_HIGH)
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.quote(a, rng), pf.quote(b, rng)])])
    feed.next[0] += 3
    sc.comment("gap, then a host clear of the stale instrument")
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.trade(a, rng)])])
    sc.host_clear(a.symbol)
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.quote(a, rng), pf.quote(b, rng)])])
    sc.comment("host clear among packets of another instrument")
    sc.send([feed.frame(0, [pf.quote(a, rng) for _ in range(3)])])
    others = [feed.frame(0, [pf.quote(b, rng) for _ in range(45)]) for _ in range(5)]
    sc.send(others[:3])
    batch = sc.send(others[3:], wait=False)
    sc.wait_beat(others[4], 40)
    sc.host_clear(a.symbol, settle=0)
    sc.wait_sent(batch)
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.trade(a, rng)])])
    sc.wait_records()
    sc.check_state(a.symbol, "state after clears")
    sc.send([feed.frame(0, [pf.snapshot(b, rng), pf.quote(b, rng), pf.quote(a, rng)])])
    close(sc, items, partitions=(0,))


@test
def test_duplicates(sc):
    rng = random.Random(17)
    items = pf.instruments(6, sc.instruments)
    a = items[0]
    c = [item for item in items if item.partition == 2][0]
    feed = pf.Feed()
    pf.bring_up(sc, items)
    thresholds(sc, a, ALWAYS_HIGH)
    thresholds(sc, c, ALWAYS_HIGH)
    start = feed.next[0]
    first = [pf.quote(a, rng) for _ in range(3)]
    sc.send([feed.frame(0, first)])
    sc.comment("whole, partial, heartbeat and failed duplicates")
    frames = [
        feed.frame(0, first, sequence=start, advance=False),
        feed.frame(0, [pf.quote(a, rng) for _ in range(4)], sequence=start + 1, advance=False),
        feed.frame(0, [], sequence=start + 2, advance=False),
        feed.frame(0, [], sequence=start + 5, advance=False),
        feed.frame(0, [pf.quote(a, rng)], sequence=start + 3, tuser=True, advance=False),
        feed.frame(0, [pf.quote(a, rng)], sequence=start - 1000, advance=False),
        feed.frame(0, [pf.quote(a, rng)], sequence=start + 5, advance=False),
    ]
    sc.send(frames)
    sc.comment("sequence numbers that wrap")
    top = 2**64 - 2
    sc.send([feed.frame(2, [pf.quote(c, rng) for _ in range(4)], sequence=top, advance=False),
             feed.frame(2, [pf.quote(c, rng)], sequence=2, advance=False),
             feed.frame(2, [pf.quote(c, rng) for _ in range(5)], sequence=2**64 - 1,
                        advance=False)])
    close(sc, items)


# -----------------------------------------------------------------------------
# Model store
# -----------------------------------------------------------------------------


@test
def test_model_swap_mid_packet(sc):
    rng = random.Random(18)
    items = same_partition(sc, 3)
    feed = pf.Feed()
    pf.bring_up(sc, items, seed=21)
    for item in items:
        thresholds(sc, item, (fp.from_float(0.05), fp.from_float(-0.05)))
    sc.send([feed.frame(0, [pf.quote(items[0], rng)])])
    sc.wait_records()
    sc.idle(500)
    sc.comment("second image into slot 0, which is now inactive")
    sc.load_model(0, pf.model_image(22))
    sc.verify(True)
    sc.write(regs.MODEL_ADDR, regs.encode_model_addr(1, 3, 0, False))
    sc.write(regs.MODEL_DATA0, 0)
    sc.write(regs.MODEL_DATA1, 0)
    sc.write(regs.MODEL_CMD, regs.MCMD_WRITE, expect=regs.SLVERR)
    sc.comment("activate in the middle of a long packet")
    long_packet = feed.frame(0, [pf.quote(rng.choice(items), rng) for _ in range(40)])
    batch = sc.send([long_packet], wait=False)
    sc.wait_beat(long_packet, 80)
    sc.activate()
    sc.wait_sent(batch)
    sc.send([feed.frame(0, [pf.quote(rng.choice(items), rng) for _ in range(10)])
             for _ in range(2)])
    sc.wait_records()
    sc.read(regs.MODEL_STATUS, "MODEL_STATUS after the swap",
            mask=regs.MST_ACTIVE_SLOT | regs.MST_VERIFIED0 | regs.MST_VERIFIED1)
    sc.comment("revert to slot 1 between packets")
    sc.model_command(regs.MCMD_REVERT)
    sc.send([feed.frame(0, [pf.quote(rng.choice(items), rng) for _ in range(10)])])
    sc.wait_records()
    sc.read(regs.MODEL_STATUS, "MODEL_STATUS after the revert",
            mask=regs.MST_ACTIVE_SLOT | regs.MST_VERIFIED0 | regs.MST_VERIFIED1)
    close(sc, items, partitions=(0,))


@test
def test_model_write_during_verify(sc):
    rng = random.Random(19)
    items = same_partition(sc, 2)
    feed = pf.Feed()
    sc.wait_init()
    pf.configure(sc, items)
    thresholds(sc, items[0], ALWAYS_HIGH)
    image = pf.model_image(23)
    sc.load_model(1, image)
    sc.comment("a write into the slot under verification fails the verify")
    sc.verify(wait=False)
    sc.write(regs.MODEL_ADDR, regs.encode_model_addr(1, 100, 5, True))
    sc.write(regs.MODEL_DATA0, fp.from_float(0.25))
    sc.model_command(regs.MCMD_WRITE)
    sc.verify_wait(False)
    sc.activate()
    sc.set_enable(True)
    sc.comment("no verified slot: evaluations are suppressed")
    sc.send([feed.frame(0, [pf.quote(items[0], rng), pf.quote(items[1], rng)])])
    sc.set_enable(False)
    sc.comment("wrong CRC, then the right one")
    sc.verify(False, crc=0x12345678)
    sc.verify(True)
    sc.activate()
    sc.set_enable(True)
    sc.send([feed.frame(0, [pf.quote(items[0], rng), pf.quote(items[1], rng)])])
    close(sc, items, partitions=(0,))


def zero_slots(sc, items, feed, rng):
    """Slot 1 active and slot 0 inactive, both verified and all zeros, so every score is
    +0, and every instrument signals every finite score."""
    sc.wait_init()
    pf.configure(sc, items)
    for item in items:
        thresholds(sc, item, ALWAYS_HIGH)
    sc.verify(True)
    sc.activate()
    sc.set_enable(True)
    sc.send([feed.frame(items[0].partition, [pf.quote(items[0], rng)])])
    sc.verify(True)


def swap_at_next_frame(sc, packet, after):
    """ACTIVATE after beat 4 of packet, with the frame after it following at line rate,
    so that the swap takes place while the packet's evaluations are still in flight.
    Returns once the first beat of that frame has been taken."""
    sc.send([packet], wait=False)
    sc.wait_beat(packet, 4)
    sc.activate()
    sc.spacing = False
    sc.send([after], wait=False)
    sc.spacing = True
    sc.wait_beat(after, 0)


@test
def test_model_write_after_swap(sc):
    """A WRITE to the slot that a swap has just made inactive, a few cycles after the
    first beat of the frame that swapped. The last evaluation of the packet before is then
    still on its way to the tree array, so the WRITE must be refused until it has left,
    and every evaluation of the packet must use the old slot unchanged. Evaluations on
    every even message, then on messages 0, 2, 4, 6, 8 and 14 alone, so that the earlier
    ones have left the trees before the last reaches them, with the WRITE 0 to 12 cycles
    after the swap. The slot written is verified again for the next round."""
    rng = random.Random(157)
    items = pf.instruments(3, sc.instruments)
    a, other = items[0], items[1]
    feed = pf.Feed()
    zero_slots(sc, items, feed, rng)
    rounds = [(range(0, 15, 2), 2)]
    rounds += [((0, 2, 4, 6, 8, 14), delay) for delay in range(0, 13, 2)]
    for evaluating, delay in rounds:
        old = sc.engine.active_slot
        sc.comment(f"trades {' '.join(str(k) for k in evaluating)} of 15 evaluate, WRITE of "
                   f"slot {old} {delay} cycles after the swap")
        sc.write(regs.MODEL_ADDR, regs.encode_model_addr(old, 0, 63, True))
        sc.write(regs.MODEL_DATA0, fp.from_float(1.0))
        packet = feed.frame(0, [pf.trade(a if k in evaluating else other, rng)
                                for k in range(15)])
        after = feed.frame(0, [pf.trade(a, rng), pf.trade(a, rng)])
        swap_at_next_frame(sc, packet, after)
        if delay:
            sc.idle(delay)
        sc.write_retried(regs.MODEL_CMD, regs.MCMD_WRITE,
                         f"MODEL_CMD WRITE of slot {old} {delay} cycles after the swap", least=1)
        sc.wait_records()
        sc.read(regs.MODEL_STATUS, f"MODEL_STATUS after the WRITE of slot {old}",
                mask=regs.MST_ACTIVE_SLOT | regs.MST_VERIFIED0 | regs.MST_VERIFIED1)
        sc.model_command(regs.MCMD_READ)
        sc.read(regs.MODEL_DATA0, f"leaf 63 of tree 0 in slot {old}")
        sc.verify(True)
    close(sc, [a, other], partitions=(0, 1))


@test
def test_model_verify_after_swap(sc):
    """A VERIFY of the slot that a swap has just made inactive, at the first beat of the
    frame that swapped, while up to 15 evaluations of the packet before still wait for the
    trees. The VERIFY must be refused until they have left, and every one of them must be
    compared with its thresholds or dropped for a full evaluation queue."""
    rng = random.Random(158)
    items = same_partition(sc, 2)
    a, b = items
    feed = pf.Feed()
    zero_slots(sc, items, feed, rng)
    sc.write(regs.MODEL_CRC, sc.engine.slots[1].image.crc())

    sc.comment("group 1: 15 16-byte evaluating messages, then a frame at once")
    sc.loose_groups.add(1)
    packet = feed.frame(0, [pf.tick(items[k % 2], rng) for k in range(15)], group=1)
    after = feed.frame(0, [pf.status(a, rng)])
    swap_at_next_frame(sc, packet, after)
    sc.write_retried(regs.MODEL_CMD, regs.MCMD_VERIFY, "MODEL_CMD VERIFY of the slot swapped out",
                     least=1)
    sc.verify_wait(True)
    sc.wait_records()

    sc.comment("REVERT to the verified slot 1")
    sc.model_command(regs.MCMD_REVERT)
    sc.read(regs.MODEL_STATUS, "MODEL_STATUS after REVERT",
            mask=regs.MST_ACTIVATE_PENDING | regs.MST_ACTIVATE_REFUSED)
    sc.send([feed.frame(0, [pf.tick(a, rng), pf.tick(b, rng)])])
    sc.wait_records()
    sc.read(regs.MODEL_STATUS, "MODEL_STATUS after the revert",
            mask=regs.MST_ACTIVE_SLOT | regs.MST_VERIFIED0 | regs.MST_VERIFIED1)
    sc.set_enable(False)
    sc.check_counters(reported=("EVAL_DROPPED", "SIGNALS"))
    sc.report(regs.counter_addr("EVAL_DROPPED"), "EVAL_DROPPED", check=2)
    sc.check_sequence((0,))
    for item in items:
        sc.check_state(item.symbol, f"state of symbol {item.symbol}", settle=0)
    sc.finish()


def timed_commands(sc, rng, rounds, commands):
    """Each command once per round in random order, at random times, timed from its
    handshake."""
    for _ in range(rounds):
        for label, addr, code in rng.sample(commands, len(commands)):
            if addr is not None:
                sc.write(regs.MODEL_ADDR, addr)
            sc.idle(rng.randint(1, 900))
            sc.timed_write(regs.MODEL_CMD, code, HOST_RESPONSE_CYCLES, f"MODEL_CMD {label}")


@test
def test_model_command_timing_in_verify(sc):
    """MODEL_CMD writes that need no bank, while a verify walk runs and with none running.
    MODEL_STATUS.BUSY must still be 1 after the last command of each walk, so that every
    one of them met the walk."""
    rng = random.Random(159)
    sc.wait_init()
    active = sc.engine.active_slot
    inactive = 1 - active
    commands = [
        ("VERIFY", None, regs.MCMD_VERIFY),
        ("ACTIVATE", None, regs.MCMD_ACTIVATE),
        ("REVERT", None, regs.MCMD_REVERT),
        ("code 7", None, 7),
        ("READ of node 63", regs.encode_model_addr(inactive, 5, 63, False), regs.MCMD_READ),
        ("WRITE of the active slot", regs.encode_model_addr(active, 5, 9, True),
         regs.MCMD_WRITE),
    ]
    every_bit = 0x3FF

    sc.comment("three rounds during a walk")
    sc.verify(wait=False)
    timed_commands(sc, rng, 3, commands)
    sc.read(regs.MODEL_STATUS, "MODEL_STATUS after the commands, walk running", mask=every_bit,
            value=sc.engine.model_status() | regs.MST_BUSY)

    sc.comment("a second walk started as soon as the first has ended")
    sc.engine.finish_verify()
    sc.poll(regs.MODEL_STATUS, regs.MST_VERIFY_DONE | regs.MST_BUSY, regs.MST_VERIFY_DONE,
            200000, "MODEL_STATUS.VERIFY_DONE")
    sc.model_command(regs.MCMD_VERIFY)
    timed_commands(sc, rng, 2, commands)
    sc.read(regs.MODEL_STATUS, "MODEL_STATUS after the commands, second walk running",
            mask=every_bit, value=sc.engine.model_status() | regs.MST_BUSY)
    sc.verify_wait(True)

    sc.comment("two rounds with no walk running and an activation pending")
    sc.activate()
    timed_commands(sc, rng, 2, commands)
    sc.read(regs.MODEL_STATUS, "MODEL_STATUS after the commands, no walk", mask=every_bit)
    sc.check_counters()
    sc.finish()


# -----------------------------------------------------------------------------
# Errors
# -----------------------------------------------------------------------------


@test
def test_node_double_error(sc):
    rng = random.Random(20)
    items = same_partition(sc, 2)
    feed = pf.Feed()
    sc.wait_init()
    sc.comment("scrub stopped so that only the verify walk writes the word back")
    sc.write(regs.SCRUB_INTERVAL, 0)
    pf.configure(sc, items)
    thresholds(sc, items[0], ALWAYS_HIGH)
    sc.comment("single-bit error in the root of tree 0, made double by the verify write-back")
    image = pf.model_image(24)
    single = regs.encode_inject(regs.ARR_NODE, 5, 0, False)
    sc.load_model(1, image, inject={(0, 0, False): single})
    sc.write(regs.ECC_INJECT, regs.encode_inject(regs.ARR_NODE, 9, 30, True))
    sc.verify(True)
    sc.activate()
    sc.set_enable(True)
    sc.send([feed.frame(0, [pf.quote(items[0], rng), pf.quote(items[1], rng),
                            pf.quote(items[0], rng)])])
    sc.send([feed.frame(0, [pf.quote(items[0], rng)])])
    sc.wait_records()
    sc.read(regs.MODEL_STATUS, "MODEL_STATUS after the error",
            mask=regs.MST_RETIRED | regs.MST_VERIFIED1 | regs.MST_ACTIVE_SLOT)
    sc.read(regs.IRQ_STATUS, "IRQ_STATUS.RETIRED", mask=regs.IRQ_RETIRED)
    sc.comment("a fresh image in slot 0 resumes evaluation")
    sc.load_model(0, pf.model_image(25))
    sc.verify(True)
    sc.activate()
    sc.send([feed.frame(0, [pf.quote(items[0], rng), pf.quote(items[1], rng)])])
    close(sc, items, partitions=(0,))


@test
def test_program_table_double_error(sc):
    rng = random.Random(21)
    items = same_partition(sc, 2)
    feed = pf.Feed()
    pf.bring_up(sc, items, enable=False)
    thresholds(sc, items[0], ALWAYS_HIGH)
    program = pf.feature_program()
    entry = regs.encode_feature(*program[1])
    sc.comment("double-bit error written into feature program entry 1")
    sc.write(regs.ECC_INJECT, regs.encode_inject(regs.ARR_FEATURE, 2, 11, True))
    sc.write(regs.feature_addr(1), entry)
    sc.set_enable(True)
    sc.send([feed.frame(0, [pf.quote(items[0], rng), pf.quote(items[1], rng)]),
             feed.frame(0, [pf.quote(items[0], rng)])])
    sc.idle(2000)
    sc.set_enable(False)
    sc.comment("rewriting the word restores service")
    sc.write(regs.feature_addr(1), entry)
    sc.set_enable(True)
    sc.send([feed.frame(0, [pf.quote(items[0], rng), pf.quote(items[1], rng)])])
    close(sc, items, partitions=(0,))


@test
def test_table_write_while_running(sc):
    rng = random.Random(22)
    items = same_partition(sc, 3)
    feed = pf.Feed()
    pf.bring_up(sc, items)
    thresholds(sc, items[0], ALWAYS_HIGH)
    sc.send([feed.frame(0, [pf.quote(items[0], rng), pf.tick(items[1], rng)])])
    sc.comment("table windows refuse writes while enabled")
    sc.write(regs.type_addr(pf.T_TICK), 0, expect=regs.SLVERR)
    sc.write(regs.field_addr(pf.T_QUOTE, 1), 0, expect=regs.SLVERR)
    sc.write(regs.update_addr(pf.T_QUOTE, 0), 0, expect=regs.SLVERR)
    sc.write(regs.feature_addr(1), 0, expect=regs.SLVERR)
    sc.write(regs.sequence_addr(0, 0), 0, expect=regs.SLVERR)
    sc.send([feed.frame(0, [pf.quote(items[0], rng), pf.tick(items[1], rng)])])
    sc.wait_records()
    sc.comment("symbol and threshold writes are taken while running")
    pf.map_symbol(sc, 4242, items[2].slot, 0)
    thresholds(sc, items[1], ALWAYS_HIGH)
    alias = pf.Instrument(4242, items[2].slot, 0)
    sc.send([feed.frame(0, [pf.quote(alias, rng), pf.tick(items[1], rng)])])
    sc.set_enable(False)
    sc.write(regs.type_addr(pf.T_TICK), 0)
    sc.set_enable(True)
    sc.send([feed.frame(0, [pf.tick(items[1], rng), pf.quote(items[0], rng)])])
    close(sc, items, partitions=(0,))


@test
def test_host_port_timing(sc):
    rng = random.Random(27)
    items = same_partition(sc, 2)
    a, b = items
    feed = pf.Feed()
    sc.wait_init()
    timings = [
        (0, 3, 0, 0, "W three cycles after AW"),
        (4, 0, 0, 0, "AW four cycles after W"),
        (1, 1, 0, 0, "AW and W together, one cycle late"),
        (0, 0, 5, 0, "bready five cycles late"),
        (0, 0, 0, 6, "rready six cycles late"),
        (2, 5, 3, 2, "every channel held back"),
    ]
    for k, (aw, w, bready, rready, label) in enumerate(timings):
        sc.host_timing(aw, w, bready, rready)
        sc.comment(f"host accesses with {label}")
        sc.write(regs.COMMAND_ARG, 0x1000 + k)
        sc.read(regs.COMMAND_ARG, f"COMMAND_ARG, {label}")
        sc.write(0x0500, k, expect=regs.DECERR)
        sc.read(0x0500, f"hole between windows, {label}", mask=0, resp=regs.DECERR)
        sc.write(regs.COMMAND_ARG + 2, k, expect=regs.SLVERR)
        sc.read(regs.COMMAND_ARG + 2, f"unaligned, {label}", mask=0, resp=regs.SLVERR)
        sc.write(regs.COMMAND_ARG, 0xFFFF, strb=0xC, expect=regs.SLVERR)
        sc.write(regs.ID, 0, expect=regs.SLVERR)
        sc.write(regs.filter_addr(5), 0x0A000000 + k)
        sc.read(regs.filter_addr(5), f"FILTER_ADDR[5], {label}")
        pf.map_symbol(sc, 2000 + k, k, 1)
        sc.read(regs.SYMBOL_ENTRY, f"SYMBOL_ENTRY, {label}")
        sc.write(regs.THR_UPPER, fp.from_float(k + 0.5))
        sc.read(regs.THR_UPPER, f"THR_UPPER, {label}")
    sc.comment("bring-up and traffic with every channel held back")
    pf.bring_up(sc, items)
    thresholds(sc, a, ALWAYS_HIGH)
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.quote(b, rng)])])
    sc.comment("a read of THR_INSTR loads the pair of the instrument it selects")
    pf.set_thresholds(sc, b.slot, fp.from_float(2.5), fp.from_float(-3.0))
    sc.write(regs.THR_INSTR, a.slot | 1 << 31)
    sc.read(regs.THR_READ_UPPER, "THR_READ_UPPER of a")
    sc.write(regs.THR_INSTR, b.slot | 1 << 31)
    sc.read(regs.THR_INSTR, "THR_INSTR selecting b")
    sc.read(regs.THR_READ_UPPER, "THR_READ_UPPER of b")
    sc.read(regs.THR_READ_LOWER, "THR_READ_LOWER of b")
    sc.comment("OUT_STATUS with records held by a stalled sink")
    sc.sink(SINK_STALLED)
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.quote(a, rng)]) for _ in range(3)])
    sc.idle(500)
    sc.read(regs.OUT_STATUS, "OUT_STATUS with the sink stalled")
    sc.sink(SINK_READY)
    sc.wait_records()
    sc.idle(100)
    sc.read(regs.OUT_STATUS, "OUT_STATUS once drained")
    sc.host_clear(b.symbol)
    sc.send([feed.frame(0, [pf.quote(b, rng), pf.quote(a, rng)])])
    close(sc, items, partitions=(0,))


# -----------------------------------------------------------------------------
# Reset
# -----------------------------------------------------------------------------


@test
def test_reset_mid_traffic(sc):
    rng = random.Random(23)
    items = same_partition(sc, 2)
    feed = pf.Feed()
    pf.bring_up(sc, items)
    thresholds(sc, items[0], ALWAYS_HIGH)
    sc.send([feed.frame(0, [pf.quote(items[0], rng) for _ in range(3)]) for _ in range(3)],
            wait=False)
    sc.send([feed.frame(0, [pf.quote(items[1], rng) for _ in range(5)])], wait=False,
            process=False)
    cut = sc.frames[-1]
    sc.wait_beat(cut, 2)
    sc.comment("reset in the header of a frame, first access two cycles after release")
    sc.reset(300, 0)
    sc.read(regs.COMMAND_ARG, "COMMAND_ARG written by the first access")
    feed = pf.Feed(start=50)
    pf.bring_up(sc, items)
    thresholds(sc, items[0], ALWAYS_HIGH)
    sc.send([feed.frame(0, [pf.quote(items[0], rng), pf.quote(items[1], rng)])
             for _ in range(3)])
    sc.wait_records()
    sc.comment("reset with the first access held from the release of rst_ni")
    sc.send([feed.frame(0, [pf.quote(items[0], rng) for _ in range(4)])], wait=False,
            process=False)
    sc.wait_beat(sc.frames[-1], 3)
    sc.reset(300, 1)
    sc.read(regs.COMMAND_ARG, "COMMAND_ARG written by the held access")
    pf.bring_up(sc, items)
    thresholds(sc, items[0], ALWAYS_HIGH)
    sc.send([feed.frame(0, [pf.quote(items[0], rng)])])
    close(sc, items, partitions=(0,))


@test
def test_reset_first_cycle(sc):
    rng = random.Random(26)
    items = same_partition(sc, 2)
    a, b = items
    feed = pf.Feed()
    pf.bring_up(sc, items)
    thresholds(sc, a, ALWAYS_HIGH)
    sc.write(regs.IRQ_ENABLE, 0x3F)
    sc.write(regs.SCRUB_INTERVAL, 0x100)
    sc.comment("records held in the output FIFO by a stalled sink")
    sc.sink(SINK_STALLED)
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.status(b, rng), pf.quote(a, rng)])
             for _ in range(3)])
    sc.idle(1000)
    sc.comment("reset with a record presented, one-beat frames and an access from the first "
               "cycle after it")
    sc.reset(300, 0, beats=6)
    sc.sink(SINK_READY)
    sc.read(regs.COMMAND_ARG, "COMMAND_ARG written by the first access")
    sc.wait_init()
    sc.check_counters("after the first reset")
    sc.check_sequence([0])
    for addr, name in [(regs.CTRL, "CTRL"), (regs.STATUS, "STATUS"), (regs.IRQ_ENABLE,
                       "IRQ_ENABLE"), (regs.IRQ_STATUS, "IRQ_STATUS"),
                       (regs.MODEL_STATUS, "MODEL_STATUS"), (regs.THR_UPPER, "THR_UPPER"),
                       (regs.SCRUB_INTERVAL, "SCRUB_INTERVAL"), (regs.FAULT_COUNT, "FAULT_COUNT")]:
        sc.read(addr, f"{name} after the first reset")
    sc.irq_pin("irq_o after the first reset")
    feed = pf.Feed(start=70)
    pf.bring_up(sc, items)
    thresholds(sc, a, ALWAYS_HIGH)
    sc.comment("the output FIFO was emptied: only new records leave")
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.quote(b, rng)]) for _ in range(2)])
    sc.wait_records()

    sc.comment("reset with records in flight and the access held from the release")
    sc.sink(SINK_RANDOM, 40, 5)
    batch = sc.send([feed.frame(0, [pf.quote(a, rng) for _ in range(3)])], wait=False)
    sc.wait_sent(batch)
    sc.idle(20)
    sc.reset(200, 1)
    sc.sink(SINK_READY)
    sc.read(regs.COMMAND_ARG, "COMMAND_ARG written by the held access")
    sc.comment("a filter write held until initialization is done, abandoned by a reset")
    sc.held_write(regs.filter_port(0), pf.FILTERS[1][1] | 1 << 31)
    sc.idle(40)
    sc.reset(100, 1, beats=3)
    sc.read(regs.COMMAND_ARG, "COMMAND_ARG written by the held access")
    sc.wait_init()
    sc.check_counters("after the third reset")
    sc.read(regs.filter_port(0), "FILTER_PORT[0] after the abandoned write")
    pf.bring_up(sc, items)
    thresholds(sc, a, ALWAYS_HIGH)
    sc.comment("a two-cycle reset in the middle of a frame, whose tail arrives after it")
    frame = feed.frame(0, [pf.status(b, rng) for _ in range(20)], advance=False)
    sc.send([frame], wait=False, process=False)
    sc.wait_beat(frame, 4)
    sc.reset(1, 0)
    sc.engine.count("FRAMES")
    sc.engine.count("DROP_NOT_READY")
    sc.read(regs.COMMAND_ARG, "COMMAND_ARG after the short reset")
    sc.wait_sent(sc.batch)
    sc.wait_init()
    sc.check_counters("after the short reset")
    pf.bring_up(sc, items)
    thresholds(sc, a, ALWAYS_HIGH)
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.quote(b, rng)])])
    close(sc, items, partitions=(0,))


@test
def test_register_before_init(sc):
    """Registers outside the arrays answer while initialization runs. Each register is
    accessed after its own reset, because one that waits for initialization shows as
    INIT_DONE = 1 after its access and hides the registers after it."""
    registers = [
        (regs.COMMAND_ARG, 0x5A5A0001, "COMMAND_ARG"),
        (regs.IRQ_ENABLE, 0x20, "IRQ_ENABLE"),
        (regs.MODEL_ADDR, 0x4ACE, "MODEL_ADDR"),
        (regs.MODEL_DATA0, 0x3F800000, "MODEL_DATA0"),
        (regs.MODEL_CRC, 0x12345678, "MODEL_CRC"),
        (regs.THR_UPPER, 0x40000000, "THR_UPPER"),
        (regs.THR_LOWER, 0xC0000000, "THR_LOWER"),
        (regs.SCRUB_INTERVAL, 0x80, "SCRUB_INTERVAL"),
        (regs.SYMBOL_INDEX, 0x2ABC, "SYMBOL_INDEX"),
    ]
    for k, (addr, value, name) in enumerate(registers):
        if k:
            sc.reset(20, 0)
        sc.comment(f"read and write of {name} while initialization runs")
        sc.read(addr, f"{name} at its reset value")
        sc.read(regs.STATUS, f"STATUS.INIT_DONE after the read of {name}",
                mask=regs.STATUS_INIT_DONE, value=0)
        sc.write(addr, value)
        sc.read(regs.STATUS, f"STATUS.INIT_DONE after the write of {name}",
                mask=regs.STATUS_INIT_DONE, value=0)
        sc.read(addr, f"{name} as written")
    sc.wait_init()
    sc.write(regs.IRQ_ENABLE, regs.IRQ_INIT_DONE)
    sc.read(regs.IRQ_STATUS, "IRQ_STATUS.INIT_DONE", mask=regs.IRQ_INIT_DONE)
    sc.irq_pin("INIT_DONE interrupt")
    sc.check_counters("after initialization")
    sc.finish()


@test
def test_host_command_before_init(sc):
    """HOST_READ and HOST_CLEAR written while initialization runs. The write is presented
    while the host program goes on reading STATUS, so the write must still wait when
    INIT_DONE reads 0, and INIT_DONE must read 1 once it is answered."""
    rng = random.Random(29)
    items = same_partition(sc, 2)
    a, b = items
    feed = pf.Feed()
    for k, (code, name) in enumerate([(regs.CMD_HOST_READ, "HOST_READ"),
                                      (regs.CMD_HOST_CLEAR, "HOST_CLEAR")]):
        if k:
            sc.reset(20, 0)
        sc.comment(f"{name} written while initialization runs")
        sc.write(regs.COMMAND_ARG, a.symbol)
        sc.held_command(regs.COMMAND, code)
        sc.held_pending(f"{name} before the STATUS read")
        sc.read(regs.STATUS, f"STATUS.INIT_DONE while {name} waits", mask=regs.STATUS_INIT_DONE,
                value=0)
        sc.read(regs.COMMAND_STATUS, f"COMMAND_STATUS.BUSY while {name} waits", value=0)
        sc.held_pending(f"{name} after the STATUS reads")
        sc.held_answer(name)
        sc.read(regs.STATUS, f"STATUS.INIT_DONE after {name}", mask=regs.STATUS_INIT_DONE)
        sc.poll(regs.COMMAND_STATUS, 1, 0, 100000, f"COMMAND_STATUS.BUSY after {name}")
        sc.read(regs.STATE_VALID, f"STATE_VALID after {name}")
        sc.read(regs.STATE_EPOCH, f"STATE_EPOCH after {name}")
        for w in range(STATE_WORDS):
            sc.read(regs.STATE_WORD + 4 * w, f"STATE_WORD[{w}] after {name}")
        sc.check_counters(f"after {name}")
    sc.comment("bring-up, host operations and traffic as usual")
    pf.bring_up(sc, items)
    thresholds(sc, a, ALWAYS_HIGH)
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.quote(b, rng)])])
    sc.host_clear(b.symbol)
    sc.check_state(a.symbol, "state of a after the clear of b")
    sc.send([feed.frame(0, [pf.quote(b, rng), pf.quote(a, rng)])])
    close(sc, items, partitions=(0,))


# A response that needs no array is presented within 4 cycles of the access
HOST_RESPONSE_CYCLES = 4


def refusals(sc):
    """Accesses that reach no array: kind, setup writes, address, data, response, name."""
    out_of_range = sc.instruments
    node_63 = regs.encode_model_addr(1, 3, 63, False)
    return [
        ("W", [], regs.FILTER_BASE + 0x80, 0x12345678, regs.SLVERR, "filter address 0x0280"),
        ("R", [], regs.FILTER_BASE + 0x80, 0, regs.OKAY, "filter address 0x0280"),
        ("W", [], regs.FILTER_BASE + 0xFC, 0x1, regs.SLVERR, "filter address 0x02FC"),
        ("R", [], regs.FILTER_BASE + 0xFC, 0, regs.OKAY, "filter address 0x02FC"),
        ("W", [], regs.TYPE_BASE + 0x40, 0x1, regs.SLVERR, "type address 0x0440"),
        ("R", [], regs.TYPE_BASE + 0xFC, 0, regs.OKAY, "type address 0x04FC"),
        ("W", [(regs.SYMBOL_INDEX, 0x155)], regs.SYMBOL_ENTRY,
         regs.encode_symbol(True, out_of_range, 1), regs.SLVERR, "SYMBOL_ENTRY slot out of range"),
        ("W", [(regs.SYMBOL_INDEX, 0x155)], regs.SYMBOL_ENTRY, regs.encode_symbol(True, 1023, 0),
         regs.SLVERR, "SYMBOL_ENTRY slot 1023"),
        ("W", [], regs.THR_INSTR, out_of_range, regs.SLVERR, "THR_INSTR write out of range"),
        ("W", [], regs.THR_INSTR, out_of_range | 1 << 31, regs.SLVERR,
         "THR_INSTR select out of range"),
        ("W", [], regs.MODEL_CMD, 0, regs.SLVERR, "MODEL_CMD code 0"),
        ("W", [], regs.MODEL_CMD, 6, regs.SLVERR, "MODEL_CMD code 6"),
        ("W", [], regs.MODEL_CMD, 0xFF, regs.SLVERR, "MODEL_CMD code 255"),
        ("W", [(regs.MODEL_ADDR, node_63)], regs.MODEL_CMD, regs.MCMD_READ, regs.SLVERR,
         "MODEL_CMD READ of node 63"),
        ("W", [(regs.MODEL_ADDR, node_63)], regs.MODEL_CMD, regs.MCMD_WRITE, regs.SLVERR,
         "MODEL_CMD WRITE of node 63"),
        ("W", [(regs.MODEL_ADDR, regs.encode_model_addr(0, 3, 4, False))], regs.MODEL_CMD,
         regs.MCMD_WRITE, regs.SLVERR, "MODEL_CMD WRITE of the active slot"),
        ("W", [], regs.MODEL_CMD, regs.MCMD_ACTIVATE, regs.OKAY, "MODEL_CMD ACTIVATE"),
        ("W", [], regs.MODEL_CMD, regs.MCMD_REVERT, regs.OKAY, "MODEL_CMD REVERT"),
    ]


def timed_registers(sc, label):
    """Registers that answer at once, held to the same bound."""
    limit = HOST_RESPONSE_CYCLES
    sc.timed_read(regs.ID, limit, f"ID {label}")
    sc.timed_write(regs.COMMAND_ARG, 0x0BAD_F00D, limit, f"COMMAND_ARG {label}")
    sc.timed_read(regs.COMMAND_ARG, limit, f"COMMAND_ARG {label}")
    sc.timed_write(regs.ID, 0, limit, f"ID {label}", expect=regs.SLVERR)
    sc.timed_write(regs.THR_UPPER, fp.from_float(2.0), limit, f"THR_UPPER {label}")
    sc.timed_read(regs.MODEL_STATUS, limit, f"MODEL_STATUS {label}")


def timed_refusal(sc, access, label):
    kind, setup, addr, data, resp, name = access
    for setup_addr, setup_data in setup:
        sc.write(setup_addr, setup_data)
    if kind == "W":
        sc.timed_write(addr, data, HOST_RESPONSE_CYCLES, f"{name} {label}", expect=resp)
    else:
        sc.timed_read(addr, HOST_RESPONSE_CYCLES, f"{name} {label}", resp=resp)


@test
def test_no_array_access_timing(sc):
    """Accesses that reach no array answer as the registers do, while initialization runs
    and after it. Each runs after its own reset, so that one held for initialization shows
    as INIT_DONE = 1 after it and hides no later access."""
    if sc.instruments >= 1024:
        raise ValueError("test_no_array_access_timing needs fewer than 1,024 instruments")
    timed_registers(sc, "while initialization runs")
    for k, access in enumerate(refusals(sc)):
        if k:
            sc.reset(20, 0)
        name = access[5]
        sc.comment(f"{name} while initialization runs")
        timed_refusal(sc, access, "while initialization runs")
        sc.read(regs.STATUS, f"STATUS.INIT_DONE after {name}", mask=regs.STATUS_INIT_DONE,
                value=0)
        sc.read(regs.MODEL_STATUS, f"MODEL_STATUS after {name}")
    sc.wait_init()
    sc.comment("the same accesses after initialization")
    timed_registers(sc, "after initialization")
    for access in refusals(sc):
        timed_refusal(sc, access, "after initialization")
    sc.comment("no refused access changed an array")
    sc.read(regs.SYMBOL_ENTRY, "SYMBOL_ENTRY after the refused writes")
    sc.read(regs.THR_INSTR, "THR_INSTR after the refused writes")
    sc.read(regs.THR_READ_UPPER, "THR_READ_UPPER of instrument 0")
    sc.read(regs.MODEL_STATUS, "MODEL_STATUS after the refused commands")
    sc.check_counters("after the refused accesses")
    sc.finish()


# -----------------------------------------------------------------------------
# Targets
# -----------------------------------------------------------------------------


def mixed_32(item, rng, k):
    kind = k % 4
    if kind == 0:
        return pf.quote(item, rng)
    if kind == 1:
        return pf.trade(item, rng, length=32)
    if kind == 2:
        return pf.tick(item, rng, length=32)
    return pf.special(item, rng, fp.from_float(item.price), fp.from_float(0.5))


@test
def test_latency_32b(sc):
    rng = random.Random(24)
    items = same_partition(sc, 3)
    feed = pf.Feed()
    pf.bring_up(sc, items)
    for item in items:
        thresholds(sc, item, ALWAYS_HIGH)
    sc.limits[1] = 56
    sc.comment("group 1: 32-byte messages at line rate with mixed marker positions")
    frames = []
    for k in range(6):
        messages = [mixed_32(items[(k + i) % 3], rng, i + k) for i in range(45)]
        frames.append(feed.frame(0, messages, vlan=(3 if k % 2 else None), group=1))
    sc.send(frames)
    sc.comment("group 1: isolated messages")
    sc.send([feed.frame(0, [mixed_32(items[k % 3], rng, k)], idle=300, group=1)
             for k in range(12)])
    sc.wait_records()
    sc.comment("group 2: 16-byte and group 3: 24-byte evaluating streams, reported only")
    sc.send([feed.frame(0, [pf.tick(items[i % 3], rng) for i in range(4)], group=2)
             for _ in range(10)])
    sc.send([feed.frame(0, [pf.trade(items[i % 3], rng) for i in range(6)], group=3)
             for _ in range(10)])
    close(sc, items, partitions=(0,))


@test
def test_throughput_20000(sc):
    rng = random.Random(25)
    items = pf.instruments(16, sc.instruments)
    feed = pf.Feed()
    pf.bring_up(sc, items)
    for item in items:
        thresholds(sc, item, NEVER)
    thresholds(sc, items[0], ALWAYS_HIGH)
    sc.comment("20,000 back-to-back 32-byte evaluating messages at line rate")
    remaining = 20000
    frames = []
    k = 0
    while remaining:
        count = min(45, remaining)
        partition = k % 3
        group = [item for item in items if item.partition == partition]
        messages = [mixed_32(group[(i * 7 + k) % len(group)], rng, i) for i in range(count)]
        frames.append(feed.frame(partition, messages))
        remaining -= count
        k += 1
    sc.send(frames)
    sc.wait_records()
    sc.set_enable(False)
    sc.check_counters()
    sc.check_sequence((0, 1, 2))
    for item in items:
        sc.check_state(item.symbol, f"state of symbol {item.symbol}", settle=0)
    sc.finish()


from . import error_tests  # noqa: E402,F401
from . import random_tests  # noqa: E402,F401
from . import cross_tests  # noqa: E402,F401
from . import inject_tests  # noqa: E402,F401
from . import edge_tests  # noqa: E402,F401
from . import packet_end_tests  # noqa: E402,F401
from . import register_tests  # noqa: E402,F401
from . import slot_tests  # noqa: E402,F401
from . import end_stall_tests  # noqa: E402,F401
from . import value_tests  # noqa: E402,F401
from . import host_access_tests  # noqa: E402,F401
from . import seq_version_tests  # noqa: E402,F401
from . import error_injection_tests  # noqa: E402,F401
from . import score_record_tests  # noqa: E402,F401
from . import state_host_tests  # noqa: E402,F401
from . import model_store_tests  # noqa: E402,F401
from . import frame_format_tests  # noqa: E402,F401
from . import table_conversion_tests  # noqa: E402,F401
from . import scrub_counter_tests  # noqa: E402,F401


def build(name, lanes, instruments):
    if name not in TESTS:
        raise KeyError(f"unknown test {name}")
    scenario = Scenario(name, lanes, instruments)
    TESTS[name](scenario)
    return scenario
