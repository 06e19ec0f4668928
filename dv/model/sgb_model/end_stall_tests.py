# =============================================================================
# end_stall_tests.py : packet ends under long output backpressure
# =============================================================================

import random

from . import profile as pf
from . import regs
from .error_tests import CODE_ARRAY, FULL, IRQ_ERRORS, check_ecc, check_irq, drain_faults, inject
from .frames import MODE_BURST, MODE_FLOOD
from .scenario import SINK_RANDOM, SINK_READY, SINK_STALLED
from .tests import ALWAYS_HIGH, NEVER, same_partition, test, thresholds

# the beat position of a buffer word depends on the buffer pointer
BUFFER_MASKS = {(regs.F_ECC_UNCORRECTED, regs.ARR_INGRESS_BUF): (CODE_ARRAY, FULL)}

# bits 48 and 49 of the first buffer beat fall in bytes that no check reads
HARMLESS_BIT = 48

# -----------------------------------------------------------------------------
# Shared steps
# -----------------------------------------------------------------------------


def signal_pair(sc, seed):
    """Two instruments of one partition brought up with every error interrupt enabled.
    The first signals at every score and the second never does."""
    items = same_partition(sc, 2)
    sc.write(regs.IRQ_ENABLE, IRQ_ERRORS)
    pf.bring_up(sc, items)
    thresholds(sc, items[0], ALWAYS_HIGH)
    thresholds(sc, items[1], NEVER)
    return random.Random(seed), items, pf.Feed()


def cut(frame, payload_bytes):
    """The frame ends after payload_bytes bytes of its UDP payload."""
    frame.data = frame.data[:frame.payload_offset + payload_bytes]
    return frame


def pad(frame, count, rng):
    """count bytes after the IPv4 total length, which the block ignores."""
    frame.data += bytes(rng.randint(0, 255) for _ in range(count))
    return frame


def aligned(sc, feed, item, rng, vlan=None, **args):
    """Two quotes, the second lengthened so that the payload ends on a beat."""
    tail = 38 if vlan is None else 34
    frame = feed.frame(0, [pf.quote(item, rng), pf.quote(item, rng, length=tail)], vlan=vlan,
                       **args)
    if len(frame.data) % 8:
        raise AssertionError(f"{sc.name}: the payload does not end on a beat")
    return frame


def tuser_on(frame, beats=None):
    """tuser is also driven on the given beats, counted from the end when negative, or
    on every beat but the last when none are given. The block reads it on the last beat
    only."""
    plain = frame.beats

    def beats_with_user():
        out = plain()
        chosen = range(len(out) - 1) if beats is None else beats
        marked = {k % len(out) for k in chosen}
        return [(data, keep, last, user or k in marked)
                for k, (data, keep, last, user) in enumerate(out)]

    frame.beats = beats_with_user
    return frame


def out_status(sc, label, value=None):
    sc.read(regs.OUT_STATUS, f"OUT_STATUS {label}", value=value)


def settled_status(sc, label):
    """The packets sent have passed the decision unit after 2,000 idle cycles."""
    sc.idle(2000)
    out_status(sc, label)


def hold_then_release(sc, label):
    """Every packet has reached the decision unit before the sink takes records again."""
    sc.idle(3000)
    out_status(sc, f"{label}, sink stalled")
    check_irq(sc, f"{label}, sink stalled")
    sc.sink(SINK_READY)
    sc.wait_records()
    sc.idle(200)
    out_status(sc, f"{label}, drained")


def release_in_packet(sc, frame, message):
    """The model sees the sink released before message `message` of the frame's packet.
    The test puts the release on the port with wait_beat and sc.sink, well away from
    the records of the messages on either side."""
    engine = sc.engine

    class Release(dict):
        def get(self, index, default=None):
            if index == message:
                engine.set_sink_stalled(False)
            return dict.get(self, index, default)

    frame.writes = Release()


def close_faults(sc, items, partitions=(0,), masks=None, ecc=False):
    sc.wait_records()
    sc.set_enable(False)
    sc.check_counters()
    sc.check_sequence(partitions)
    if ecc:
        check_ecc(sc, "end")
    check_irq(sc, "end")
    drain_faults(sc, "end", masks)
    check_irq(sc, "end, queue read")
    sc.read(regs.FAULT_FLAGS, "FAULT_FLAGS at the end")
    for item in items:
        sc.check_state(item.symbol, f"state of symbol {item.symbol}", settle=0)
    sc.finish()


# -----------------------------------------------------------------------------
# Every abort cause at the last beat while the sink is stalled
# -----------------------------------------------------------------------------


@test
def test_end_stalled_causes(sc):
    """Failing packets of every cause found at the last beat fill the stalled FIFO. The
    last quote of each ends in the last beat or just before it, so its signal and the
    abort meet there.
    The reservation bound then falls on a packet with a length error. Later packets end
    on a beat boundary and are followed by padding, so tuser arrives on a beat that
    holds no byte of the packet."""
    rng, items, feed = signal_pair(sc, 300)
    a, b = items
    sc.sink(SINK_STALLED)

    def quotes(count):
        return [pf.quote(a, rng) for _ in range(count)]

    sc.comment("a good packet, then tuser, length, trailing bytes and short count aborts")
    frames = [feed.frame(0, quotes(3))]
    frames.append(feed.frame(0, quotes(4), tuser=True, advance=False))
    # the declared payload runs 8 bytes past the last quote, and the frame ends with it
    frames.append(cut(feed.frame(0, quotes(3), trailer=bytes(8), advance=False), 16 + 3 * 32))
    frames.append(feed.frame(0, [pf.status(b, rng)] + quotes(3), trailer=bytes(3),
                             advance=False))
    frames.append(feed.frame(0, quotes(4), count=5, advance=False))
    sc.send(frames)
    settled_status(sc, "after four aborts")

    sc.comment("uncorrectable ingress buffer beat")
    inject(sc, regs.ARR_INGRESS_BUF, bit_a=HARMLESS_BIT, bit_b=HARMLESS_BIT + 1)
    sc.send([feed.frame(0, quotes(3), advance=False)])

    sc.comment("gapped packet with a tuser error declares no gap")
    sc.send([feed.frame(0, quotes(3), sequence=feed.next[0] + 5, tuser=True, advance=False)])
    settled_status(sc, "with two entries free")

    sc.comment("a length error takes the last two entries: one signal and its retract")
    sc.send([cut(feed.frame(0, quotes(3), trailer=bytes(16), advance=False), 16 + 3 * 32 + 5)])
    settled_status(sc, "full")

    sc.comment("with the FIFO full: tuser, trailing bytes, a good and a gapped packet")
    feed_gap = feed.next[0] + 3
    sc.send([feed.frame(0, quotes(2), tuser=True, advance=False),
             feed.frame(0, quotes(2), trailer=bytes(1), advance=False),
             feed.frame(0, quotes(1)),
             feed.frame(0, quotes(1), sequence=feed_gap)])
    feed.next[0] = feed_gap + 1
    hold_then_release(sc, "after the aborts")

    sc.comment("the first record after the drops carries DROPPED")
    sc.send([feed.frame(0, quotes(1) + [pf.status(b, rng)])])
    sc.wait_records()

    def padded(count, vlan=None, **args):
        return pad(aligned(sc, feed, a, rng, vlan=vlan, **args), count, rng)

    sc.comment("tuser on beats of padding after the payload, sink stalled")
    sc.sink(SINK_STALLED)
    sc.send([padded(8, tuser=True, advance=False), padded(1, tuser=True, advance=False),
             padded(4, vlan=12, tuser=True, advance=False), padded(8),
             padded(600, tuser=True, advance=False),
             padded(15, vlan=12, tuser=True, advance=False), padded(1, vlan=3)])
    hold_then_release(sc, "after the padded frames")
    sc.comment("trailing bytes inside the total length, then padding, with and without tuser")
    sc.send([pad(feed.frame(0, quotes(1), trailer=bytes(6), tuser=True, advance=False), 8, rng),
             pad(feed.frame(0, quotes(1), trailer=bytes(6), advance=False), 8, rng)])
    sc.comment("a heartbeat padded to the shortest frame, with and without tuser")
    sc.send([feed.frame(0, [], tuser=True, advance=False), feed.frame(0, [])])

    sc.comment("random backpressure with long low stretches and every cause again")
    sc.sink(SINK_RANDOM, 12, 301)
    inject(sc, regs.ARR_INGRESS_BUF, bit_a=HARMLESS_BIT, bit_b=HARMLESS_BIT + 1)
    sc.send([feed.frame(0, quotes(2), advance=False)])
    sc.send([feed.frame(0, quotes(2), tuser=True, advance=False),
             cut(feed.frame(0, quotes(2), trailer=bytes(8), advance=False), 16 + 2 * 32),
             feed.frame(0, quotes(2), count=3, advance=False),
             feed.frame(0, quotes(2), trailer=bytes(5), advance=False),
             padded(8, tuser=True, advance=False), padded(600),
             feed.frame(0, quotes(2))])
    sc.wait_records()
    sc.sink(SINK_READY)
    close_faults(sc, items, masks=BUFFER_MASKS, ecc=True)


# -----------------------------------------------------------------------------
# Sink released in the middle of a packet
# -----------------------------------------------------------------------------


@test
def test_end_release_in_packet(sc):
    """A long packet meets the stalled FIFO with its first signals and the drained FIFO
    with its last ones. A first signal that was dropped takes no reservation, so the
    first signal queued after the release takes it, and the closing record counts only
    the signals queued."""
    rng, items, feed = signal_pair(sc, 302)
    a, b = items

    def fill(records):
        """Packets of three signals and a confirm, then one of fewer for the rest."""
        frames = [feed.frame(0, [pf.quote(a, rng) for _ in range(3)])
                  for _ in range(records // 4)]
        if records % 4:
            frames.append(feed.frame(0, [pf.quote(a, rng) for _ in range(records % 4 - 1)]))
        return frames

    def round_trip(label, records, head, middle, tail, status_beat, release_beat, status,
                   length_error=False, **args):
        sc.comment(label)
        sc.sink(SINK_STALLED)
        frames = fill(records)
        messages = ([pf.quote(a, rng) for _ in range(head)]
                    + [pf.status(b, rng) for _ in range(middle)]
                    + [pf.quote(a, rng) for _ in range(tail)])
        packet = feed.frame(0, messages, **args)
        if length_error:
            cut(packet, 16 + 32 * (head + tail) + 16 * middle)
        release_in_packet(sc, packet, head + middle)
        batch = sc.send(frames + [packet], wait=False)
        sc.wait_beat(packet, status_beat)
        out_status(sc, f"{label}, before the release", value=status)
        check_irq(sc, f"{label}, before the release")
        sc.wait_beat(packet, release_beat)
        sc.sink(SINK_READY)
        sc.wait_sent(batch)
        sc.wait_records()
        sc.idle(200)
        out_status(sc, f"{label}, drained")

    round_trip("one entry free refuses the first signal, a later one reserves",
               31, 1, 80, 1, 100, 110, 31)
    round_trip("a held reservation drops the fourth signal, a tuser error retracts",
               28, 4, 78, 2, 130, 140, 31 | 1 << 8, tuser=True, advance=False)
    round_trip("a full FIFO drops the first signal, a length error retracts",
               32, 1, 79, 1, 100, 110, 32, length_error=True, trailer=bytes(8),
               advance=False)
    round_trip("a full FIFO drops the first signal, trailing bytes retract",
               32, 1, 79, 2, 100, 110, 32, trailer=bytes(1), advance=False)
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.status(b, rng)])])
    close_faults(sc, items)


# -----------------------------------------------------------------------------
# Fault queue filled by dropped signals
# -----------------------------------------------------------------------------


@test
def test_end_drops_fill_faults(sc):
    """Signals dropped behind a stalled sink fill the fault queue with OUTPUT_FULL
    entries alone, so the faults of the aborts that follow find it full whatever their
    order. Every drop is still counted, and the aborts raise no record."""
    rng, items, feed = signal_pair(sc, 304)
    a, b = items
    sc.sink(SINK_STALLED)

    def quotes(count):
        return [pf.quote(a, rng) for _ in range(count)]

    sc.comment("eight packets fill the FIFO, then 72 signals are dropped")
    sc.send([feed.frame(0, quotes(3)) for _ in range(8)])
    # The reduced tree array issues four evaluations in exactly the time that the
    # scenario spaces these frames, so each frame idles 100 cycles more to keep the
    # evaluation queue from filling.
    sc.send([feed.frame(0, quotes(4), idle=100) for _ in range(18)])
    sc.idle(2000)
    sc.read(regs.FAULT_COUNT, "FAULT_COUNT with the queue full")
    sc.read(regs.FAULT_FLAGS, "FAULT_FLAGS with the queue full")
    check_irq(sc, "queue full")

    sc.comment("every abort cause with the FIFO and the fault queue full")
    sc.send([feed.frame(0, quotes(2), tuser=True, advance=False),
             cut(feed.frame(0, quotes(2), trailer=bytes(8), advance=False), 16 + 2 * 32),
             feed.frame(0, quotes(2), trailer=bytes(2), advance=False),
             feed.frame(0, quotes(2), count=3, advance=False)])
    inject(sc, regs.ARR_INGRESS_BUF, bit_a=HARMLESS_BIT, bit_b=HARMLESS_BIT + 1)
    sc.send([feed.frame(0, quotes(2), advance=False)])
    sc.send([feed.frame(0, [pf.status(b, rng)], sequence=feed.next[0] + 2)])
    sc.idle(2000)
    sc.read(regs.FAULT_COUNT, "FAULT_COUNT after the aborts")
    check_ecc(sc, "after the aborts")
    sc.comment("OVERFLOW cleared in IRQ_STATUS stays in FAULT_FLAGS")
    sc.write(regs.IRQ_STATUS, regs.IRQ_OVERFLOW | regs.IRQ_GAP)
    sc.read(regs.FAULT_FLAGS, "FAULT_FLAGS after the IRQ_STATUS clear")
    check_irq(sc, "after the IRQ_STATUS clear")
    hold_then_release(sc, "with the fault queue full")
    drain_faults(sc, "full queue")
    check_irq(sc, "queue read")

    sc.comment("the aborts again with the sink ready, DROPPED on the first record")
    inject(sc, regs.ARR_INGRESS_BUF, bit_a=HARMLESS_BIT, bit_b=HARMLESS_BIT + 1)
    sc.send([feed.frame(0, quotes(2), advance=False)])
    sc.send([feed.frame(0, quotes(2), tuser=True, advance=False),
             cut(feed.frame(0, quotes(2), trailer=bytes(8), advance=False), 16 + 2 * 32),
             feed.frame(0, quotes(2), trailer=bytes(2), advance=False),
             feed.frame(0, quotes(2), count=3, advance=False),
             feed.frame(0, quotes(1))])
    sc.write(regs.FAULT_FLAGS, 1)
    close_faults(sc, items, masks=BUFFER_MASKS, ecc=True)



# -----------------------------------------------------------------------------
# Ingress buffer overrun behind a stalled sink
# -----------------------------------------------------------------------------


@test
def test_end_overrun_stalled(sc):
    """Full configuration. Frames at one beat per cycle overrun the ingress buffer while
    the sink is stalled. Four frames with a tuser error and four quotes in their first
    beats lead, so their signals and retracts do not depend on an overrun. The state
    path takes at least one message every 4 cycles, so the buffer cannot fill before
    the third frame, and the quotes of the third are stored whether or not its tail is
    lost. The fourth may be dropped whole behind an overrun, so its records form a loose
    group. The update frames behind them are not modelled, because which of them overrun
    or are dropped depends on timing, and a reset follows because their packet IDs are
    not known. It falls while records wait and a packet holds its reservation, and the
    FIFO must then take 32 records again."""
    rng, items, feed = signal_pair(sc, 306)
    a, b = items
    sc.sink(SINK_STALLED)
    sc.send([feed.frame(0, [pf.quote(a, rng) for _ in range(3)]) for _ in range(2)])
    sc.idle(2000)

    sc.comment("four tuser frames with early signals, then update frames, all flooding")
    leaders = [feed.frame(0, [pf.quote(a, rng) for _ in range(4)]
                          + [pf.status(b, rng) for _ in range(83)], tuser=True,
                          advance=False, mode=MODE_FLOOD, group=int(k == 3))
               for k in range(4)]
    sc.loose_groups.add(1)
    sc.send(leaders, wait=False)
    flood = [feed.frame(0, [pf.status(b, rng) for _ in range(91)], mode=MODE_FLOOD)
             for _ in range(6)]
    sc.send(flood, process=False)
    sc.idle(3000)
    sc.read(regs.OUT_STATUS, "OUT_STATUS.RESERVED after the flood, sink stalled",
            mask=0x3F00, value=0)
    sc.report(regs.OUT_STATUS, "OUT_STATUS after the flood, sink stalled")
    sc.write(regs.COMMAND, regs.CMD_STATS_SNAPSHOT)
    sc.report(regs.counter_addr("PKT_OVERRUN"), "PKT_OVERRUN after the flood", check=1)
    sc.report(regs.counter_addr("RETRACTS"), "RETRACTS after the flood")
    sc.report(regs.counter_addr("DROP_NOT_READY"), "DROP_NOT_READY after the flood")
    sc.report(regs.FAULT_COUNT, "FAULT_COUNT after the flood", check=1)
    sc.read(regs.IRQ_STATUS, "IRQ_STATUS.FAULT after the flood", mask=regs.IRQ_FAULT,
            value=regs.IRQ_FAULT)
    sc.read(regs.FAULT_LO, "oldest fault after the flood", value=regs.F_OVERRUN)
    sc.report(regs.FAULT_HI, "oldest fault after the flood PACKET_ID")
    sc.sink(SINK_READY)
    sc.wait_records()
    sc.idle(200)
    out_status(sc, "after the flood, drained", value=0)

    sc.comment("reset while records wait and a packet holds its reservation")
    sc.sink(SINK_STALLED)
    sc.send([feed.frame(0, [pf.quote(a, rng) for _ in range(3)]) for _ in range(3)])
    # the reset cuts this packet, so the model never sees it
    holding = feed.frame(0, [pf.quote(a, rng)] + [pf.status(b, rng) for _ in range(80)])
    sc.send([holding], wait=False, process=False)
    sc.wait_beat(holding, 120)
    sc.reset(20, 0)
    # about 50 beats at line rate remain, so the tail arrives after the reset
    sc.engine.count("FRAMES")
    sc.engine.count("DROP_NOT_READY")
    sc.read(regs.COMMAND_ARG, "COMMAND_ARG written by the first access")

    sc.comment("after the reset the stalled FIFO takes 32 records again")
    feed = pf.Feed(start=7000)
    sc.write(regs.IRQ_ENABLE, IRQ_ERRORS)
    pf.bring_up(sc, items)
    out_status(sc, "after the reset", value=0)
    thresholds(sc, a, ALWAYS_HIGH)
    thresholds(sc, b, NEVER)
    sc.sink(SINK_STALLED)
    sc.send([feed.frame(0, [pf.quote(a, rng) for _ in range(3)]) for _ in range(7)]
            + [feed.frame(0, [pf.quote(a, rng) for _ in range(3)], tuser=True,
                          advance=False)])
    sc.idle(2000)
    out_status(sc, "full after the reset", value=32)
    hold_then_release(sc, "after the reset")
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.status(b, rng)])])
    close_faults(sc, items)


# -----------------------------------------------------------------------------
# Several abort causes in one packet
# -----------------------------------------------------------------------------


@test
def test_end_cause_combinations(sc):
    """Packets that end with two or three abort causes at once count once under each
    cause and once in PKT_ABORTED, queue one FORMAT entry at most, and get one retract.
    A whole duplicate counts PKT_DUPLICATE whatever its end, and PKT_BUFFER_ECC as well
    when it reads an uncorrectable buffer word. Then an OUT_FIFO flip is armed in the
    middle of long packets, after their signals are queued and well before their ends,
    so that the confirm or retract takes it."""
    rng, items, feed = signal_pair(sc, 308)
    a, b = items
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.status(b, rng)])])
    sc.wait_records()
    sc.sink(SINK_STALLED)

    def quotes(count):
        return [pf.quote(a, rng) for _ in range(count)]

    def short(frame, messages):
        """The frame ends with its last quote, 8 bytes before its IPv4 total length."""
        return cut(frame, 16 + 32 * messages)

    def buffer_error():
        inject(sc, regs.ARR_INGRESS_BUF, bit_a=HARMLESS_BIT, bit_b=HARMLESS_BIT + 1)

    def send(label, frame, corrupt=False):
        sc.comment(label)
        if corrupt:
            buffer_error()
        sc.send([frame])

    send("tuser and a length error",
         short(feed.frame(0, quotes(2), trailer=bytes(8), tuser=True, advance=False), 2))
    send("tuser and trailing bytes",
         feed.frame(0, quotes(2), trailer=bytes(3), tuser=True, advance=False))
    send("tuser and a short count", feed.frame(0, quotes(2), count=3, tuser=True, advance=False))
    send("tuser and an uncorrectable buffer beat",
         feed.frame(0, quotes(2), tuser=True, advance=False), corrupt=True)
    send("length error and an uncorrectable buffer beat",
         short(feed.frame(0, quotes(2), trailer=bytes(8), advance=False), 2), corrupt=True)
    send("tuser, length error and an uncorrectable buffer beat",
         short(feed.frame(0, quotes(2), trailer=bytes(8), tuser=True, advance=False), 2),
         corrupt=True)
    frame = feed.frame(0, quotes(2), tuser=True, advance=False)
    frame.data = frame.data[:frame.payload_offset] + bytes([0x13]) + frame.data[
        frame.payload_offset + 1:]
    send("tuser and PARTITION 0x13", frame)

    sc.comment("a gapped packet with tuser and a length error declares no gap")
    send("gapped with tuser and a length error",
         short(feed.frame(0, quotes(2), trailer=bytes(8), sequence=feed.next[0] + 4,
                          tuser=True, advance=False), 2))
    sc.send([feed.frame(0, [pf.status(b, rng)] + quotes(1))])
    send("partial duplicate with tuser and a length error",
         short(feed.frame(0, quotes(3), trailer=bytes(8), sequence=feed.next[0] - 1,
                          tuser=True, advance=False), 3))
    send("whole duplicate with tuser and an uncorrectable buffer beat",
         feed.frame(0, quotes(2), sequence=feed.next[0] - 2, tuser=True, advance=False),
         corrupt=True)
    send("whole duplicate with tuser and a length error",
         short(feed.frame(0, quotes(2), trailer=bytes(8), sequence=feed.next[0] - 3,
                          tuser=True, advance=False), 2))
    sc.send([feed.frame(0, quotes(2))])
    hold_then_release(sc, "after the combined aborts")
    sc.check_counters("combined aborts")
    sc.check_sequence((0,))
    check_ecc(sc, "combined aborts")
    drain_faults(sc, "combined aborts", BUFFER_MASKS)

    sc.comment("the same causes with the sink ready")
    sc.sink(SINK_RANDOM, 30, 309)
    send("tuser and a length error, random backpressure",
         short(feed.frame(0, quotes(3), trailer=bytes(8), tuser=True, advance=False), 3))
    send("length error and an uncorrectable buffer beat, random backpressure",
         short(feed.frame(0, quotes(3), trailer=bytes(16), advance=False), 3), corrupt=True)
    sc.send([feed.frame(0, quotes(1))])
    sc.wait_records()

    sc.comment("tuser on other beats than the last is ignored, sink stalled")
    sc.sink(SINK_STALLED)
    middle = list(range(1, 20))
    sc.send([tuser_on(feed.frame(0, quotes(3))),
             tuser_on(feed.frame(0, quotes(3)), [0]),
             tuser_on(feed.frame(0, quotes(3)), [-2]),
             tuser_on(feed.frame(0, quotes(3), tuser=True, advance=False), middle),
             tuser_on(short(feed.frame(0, quotes(3), trailer=bytes(8), advance=False), 3),
                      middle[:12]),
             tuser_on(feed.frame(0, quotes(2) + [pf.status(b, rng)]), [-2, -3])])
    hold_then_release(sc, "after tuser on inner beats")
    sc.check_counters("tuser on inner beats")

    def flip(label, double, bit_a, bit_b, count, length_error=False, **args):
        sc.comment(label)
        messages = quotes(count) + [pf.status(b, rng) for _ in range(78)]
        packet = feed.frame(0, messages, **args)
        if length_error:
            cut(packet, 16 + 32 * count + 16 * 78)
        sc.write_in_packet(packet, count + 40, regs.ECC_INJECT,
                           regs.encode_inject(regs.ARR_OUT_FIFO, bit_a, bit_b, double))
        batch = sc.send([packet], wait=False)
        sc.wait_beat(packet, 100)
        sc.issue_in_packet(packet, count + 40)
        sc.wait_sent(batch)
        sc.idle(1000)
        sc.read(regs.ECC_INJECT, f"ECC_INJECT.ARM after {label}", mask=1)

    sc.comment("OUT_FIFO flips in closing records, double ones in reserved bits")
    sc.sink(SINK_STALLED)
    sc.send([feed.frame(0, quotes(3)) for _ in range(2)])
    flip("double flip in a retract", True, 24, 25, 1, tuser=True, advance=False)
    flip("single flip in a confirm", False, 26, 0, 2)
    flip("double flip in a retract of a length error", True, 25, 30, 2, length_error=True,
         trailer=bytes(8), advance=False)
    flip("single flip in a retract with trailing bytes", False, 31, 0, 1, trailer=bytes(2),
         advance=False)
    hold_then_release(sc, "after the flips")
    sc.send([feed.frame(0, quotes(1) + [pf.status(b, rng)])])
    close_faults(sc, items, masks=BUFFER_MASKS, ecc=True)


# -----------------------------------------------------------------------------
# Dense packet ends
# -----------------------------------------------------------------------------


@test
def test_end_dense_ends(sc):
    """Full configuration. For each fill level of the stalled FIFO from 22 to 31
    records, short packets sent one beat per cycle bring signals and packet ends to the
    decision unit a few cycles apart while the FIFO reaches its bound. Commits and every
    abort cause alternate, so the bound falls on a different kind of packet end in each
    round. Then short frames follow each other with no idle cycle, each with one quote
    of 32 to 39 bytes so that its last beat takes every tkeep width, among runts that
    carry tuser. The state path takes at least one message every 4 cycles, so these
    frames cannot fill the ingress buffer."""
    rng, items, feed = signal_pair(sc, 314)
    a, b = items

    def quotes(count):
        return [pf.quote(a, rng) for _ in range(count)]

    def burst(round_index):
        kinds = [
            lambda n: feed.frame(0, quotes(n), tuser=True, advance=False, mode=MODE_BURST),
            lambda n: feed.frame(0, quotes(n), mode=MODE_BURST),
            lambda n: cut(feed.frame(0, quotes(n), trailer=bytes(8), advance=False,
                                     mode=MODE_BURST), 16 + 32 * n),
            lambda n: feed.frame(0, quotes(n), trailer=bytes(2), advance=False,
                                 mode=MODE_BURST),
            lambda n: feed.frame(0, quotes(n), count=n + 1, advance=False, mode=MODE_BURST),
            lambda n: feed.frame(0, [pf.status(b, rng)] + quotes(n), mode=MODE_BURST),
        ]
        frames = []
        for k in range(8):
            kind = kinds[(round_index + k) % len(kinds)]
            frames.append(kind(1 + (round_index + k) % 3))
        return frames

    for round_index, level in enumerate(range(22, 32)):
        sc.comment(f"fill level {level}, then dense packet ends")
        sc.sink(SINK_STALLED)
        fill = [feed.frame(0, quotes(3)) for _ in range(level // 4)]
        if level % 4:
            fill.append(feed.frame(0, quotes(level % 4 - 1)))
        sc.send(fill)
        sc.spacing = False
        sc.send(burst(round_index))
        sc.spacing = True
        hold_then_release(sc, f"fill level {level}")
        drain_faults(sc, f"fill level {level}")

    def quote(k):
        return [pf.quote(a, rng, length=32 + k % 8)]

    def back_to_back(count, offset):
        out = []
        for k in range(count):
            kind = (k + offset) % 5
            if kind == 0:
                out.append(feed.frame(0, quote(k), mode=MODE_FLOOD))
            elif kind == 1:
                out.append(feed.frame(0, quote(k), tuser=True, advance=False, mode=MODE_FLOOD))
            elif kind == 2:
                length = 32 + k % 8
                out.append(cut(feed.frame(0, quote(k), trailer=bytes(3), advance=False,
                                          mode=MODE_FLOOD), 16 + length))
            elif kind == 3:
                out.append(feed.frame(0, quote(k), trailer=bytes(1 + k % 7), advance=False,
                                      mode=MODE_FLOOD))
            else:
                out.append(feed.frame(0, quote(k), tuser=True, advance=False,
                                      truncate=8 + k % 9, mode=MODE_FLOOD))
        return out

    sc.spacing = False
    sc.comment("frames back to back, sink stalled")
    sc.sink(SINK_STALLED)
    sc.send(back_to_back(20, 0))
    hold_then_release(sc, "after the frames back to back")
    drain_faults(sc, "frames back to back")
    sc.comment("frames back to back, sink taking records at random")
    sc.sink(SINK_RANDOM, 40, 317)
    sc.send(back_to_back(40, 3))
    sc.wait_records()
    sc.sink(SINK_READY)
    sc.spacing = True
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.status(b, rng)])])
    close_faults(sc, items)
