# =============================================================================
# scrub_counter_tests.py : scrub passes, write-backs, snapshots and interrupts
# =============================================================================

import random

from . import fp
from . import profile as pf
from . import regs
from .engine import word_array, word_index, word_order
from .error_tests import (IRQ_ERRORS, bad_slot, check_ecc, check_irq, drain_faults, finish,
                          inject, model_read, start)
from .tests import ALWAYS_HIGH, close, same_partition, test, thresholds

FULL = 0xFFFFFFFF
RISE_ANY = 0x7FFFFFFF
IRQ_ALL = 0x3F
IRQ_RESERVED = 0xFFFFFFC0

SCRUBBED = (regs.ARR_FILTER, regs.ARR_TYPE, regs.ARR_FIELD, regs.ARR_SYMBOL, regs.ARR_STATE,
            regs.ARR_UPDATE, regs.ARR_FEATURE, regs.ARR_NODE, regs.ARR_LEAF,
            regs.ARR_THRESHOLD, regs.ARR_MAP)
UNSCRUBBED = (regs.ARR_INGRESS_BUF, regs.ARR_SCB, regs.ARR_EVAL_QUEUE, regs.ARR_OUT_FIFO,
              regs.ARR_FAULT_QUEUE)

# -----------------------------------------------------------------------------
# Scrub pass rates
# -----------------------------------------------------------------------------

# Scrub reads per pass in the reduced configuration. FILTER is taken as 16 entry reads
# and UPDATE as 256, the fewest reads a pass could make, so that the bounds below stay
# upper bounds whatever the word grouping. NODE and LEAF count steps over both slots.
PASS_READS = {
    regs.ARR_FILTER: 16, regs.ARR_TYPE: 16, regs.ARR_FIELD: 256, regs.ARR_SYMBOL: 16384,
    regs.ARR_STATE: 256, regs.ARR_UPDATE: 256, regs.ARR_FEATURE: 64, regs.ARR_NODE: 1024,
    regs.ARR_LEAF: 2048, regs.ARR_THRESHOLD: 256, regs.ARR_MAP: 256,
}

# Arrays whose port nothing else uses while the block is idle, so at SCRUB_INTERVAL 1
# they must complete at least a quarter of their nominal passes
LOWER_BOUND_ARRAYS = (regs.ARR_FILTER, regs.ARR_TYPE, regs.ARR_FIELD, regs.ARR_FEATURE)

# Cycles that the reads of one round of pass_rise add to a window
READ_SLACK = 600

# The scrub reads a filter word every 32 cycles at interval 1, so the rewrites of a
# sweep fall on both sides of its reads and its write-backs
RACE_TRIALS = 80
RACE_ENTRY = 9


def pass_cycles(array, interval):
    if array == regs.ARR_NODE:
        return PASS_READS[array] * max(interval, 8)
    if array == regs.ARR_UPDATE:
        return PASS_READS[array] * max(interval, 2)
    return PASS_READS[array] * interval


def pass_rise(sc, label, window=None, interval=0, lower=False):
    """Reads SCRUB_PASSES and the pass counter of every scrubbed array. Without a window
    the read only sets the base of the next one. With interval 0 no pass may complete.
    Otherwise a pass takes at least its reads times the interval, so the rise is held
    to the passes that fit in the window plus one."""
    symbol_bound = 0
    for array in SCRUBBED:
        addr = regs.SCRUB_PASSES_ARRAY + 4 * array
        name = f"{label} SCRUB_PASSES_ARRAY[{array}]"
        if window is None:
            sc.read_rise(addr, name, 0, RISE_ANY)
            continue
        if interval == 0:
            sc.read_rise(addr, name, 0, 0)
            continue
        nominal = window // pass_cycles(array, interval)
        high = (window + READ_SLACK) // pass_cycles(array, interval) + 1
        low = nominal // 4 if lower and array in LOWER_BOUND_ARRAYS else 0
        if array == regs.ARR_SYMBOL:
            symbol_bound = high
        sc.read_rise(addr, name, low, high)
    high = RISE_ANY if window is None else (0 if interval == 0 else symbol_bound)
    sc.read_rise(regs.SCRUB_PASSES, f"{label} SCRUB_PASSES", 0, high)


def unscrubbed_passes(sc, label):
    for array in UNSCRUBBED:
        sc.read(regs.SCRUB_PASSES_ARRAY + 4 * array,
                f"{label} SCRUB_PASSES_ARRAY[{array}], never scrubbed", value=0)


def set_interval(sc, value, label):
    sc.write(regs.SCRUB_INTERVAL, value)
    sc.read(regs.SCRUB_INTERVAL, f"SCRUB_INTERVAL {label}")


@test
def test_scrub_pass_counters(sc):
    """The pass counters of every array while SCRUB_INTERVAL is stopped, raised and
    lowered in the middle of the passes. A stopped scrub completes no pass, the reserved
    bits of SCRUB_INTERVAL neither stop nor start it, no pass completes faster than the
    interval allows, and the arrays without a scrub never count one. Filter words
    rewritten while the scrub restarts around them must read back their new value,
    whichever side of the scrub read and write-back the rewrite falls on."""
    rng = random.Random(480)
    items = same_partition(sc, 2)
    a, b = items
    feed = pf.Feed()
    sc.wait_init()
    unscrubbed_passes(sc, "after initialization")

    sc.comment("0x10000 holds only reserved bits, so it stops the scrub")
    set_interval(sc, 0x10000, "written 0x10000")
    sc.idle(200)
    pass_rise(sc, "stopped by 0x10000, base")
    sc.idle(20000)
    pass_rise(sc, "stopped by 0x10000", 20000, 0)

    sc.comment("interval 64 with the reserved bits set")
    set_interval(sc, 0xFFFF0040, "written 0xFFFF0040")
    sc.idle(6000)
    pass_rise(sc, "at interval 64", 6000, 64)

    sc.comment("the longest interval, then 1 with a reserved bit, in the middle of the passes")
    set_interval(sc, 0xFFFF, "written 0xFFFF")
    sc.idle(500)
    pass_rise(sc, "at interval 0xFFFF, base")
    set_interval(sc, 0x10001, "written 0x10001")
    sc.idle(40000)
    pass_rise(sc, "at interval 1", 40000, 1, lower=True)

    sc.comment("stopped again in the middle of the passes")
    set_interval(sc, 0, "written 0")
    sc.idle(200)
    pass_rise(sc, "stopped by 0, base")
    sc.idle(20000)
    pass_rise(sc, "stopped by 0", 20000, 0)

    sc.comment("restarted: every scrubbed array completes two passes")
    set_interval(sc, 1, "written 1")
    sc.scrub_watch(300000, SCRUBBED)
    unscrubbed_passes(sc, "after the watch")

    sc.comment("filter words rewritten while a restarted scrub may be correcting them")
    sc.write(regs.SCRUB_INTERVAL, 0)
    for delay in range(RACE_TRIALS):
        addr = regs.filter_port(RACE_ENTRY) if delay % 2 else regs.filter_addr(RACE_ENTRY)
        old, new = 0x0A000000 + delay, 0x0B000000 + delay
        if delay % 2:
            old, new = 0x1000 + delay, 0x2000 + delay
        inject(sc, regs.ARR_FILTER, double=False, bit_a=delay % 10)
        sc.write(addr, old)
        sc.write(regs.SCRUB_INTERVAL, 1)
        sc.idle(delay % 40)
        sc.write(addr, new)
        sc.write(regs.SCRUB_INTERVAL, 0)
        sc.read(addr, f"filter word rewritten {delay % 40} cycles into the scrub")
    sc.report(regs.ecc_corrected_addr(regs.ARR_FILTER), "ECC_CORRECTED[0] of the races")
    sc.write(regs.SCRUB_INTERVAL, 1)

    sc.comment("traffic while the scrub reads at every cycle")
    pf.bring_up(sc, items)
    thresholds(sc, a, ALWAYS_HIGH)
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.trade(b, rng), pf.status(a, rng)])
             for _ in range(6)])
    sc.wait_records()
    unscrubbed_passes(sc, "after traffic")
    close(sc, items, partitions=(0,))


# -----------------------------------------------------------------------------
# Write-backs of words found by different readers
# -----------------------------------------------------------------------------

UNUSED_TYPES = (12, 13)
UNUSED_SYMBOLS = (3000, 3001)
FEATURE_WORDS = (40, 41)
# (tree, index) of the words written into the inactive slot; the first of each pair is
# found by a MODEL_CMD READ and the second by the scrub
NODE_WORDS = ((9, 1), (5, 4))
LEAF_WORDS = ((7, 21), (6, 10))


def single(sc, array, bit):
    inject(sc, array, double=False, bit_a=bit)


def scrub_slot(sc, slot_index):
    """The scrub reads every node and leaf word of the slot; each correctable one is
    counted, queued with PACKET_ID 0 and written back."""
    slot = sc.engine.slots[slot_index]
    for word in sorted(slot.corrected_words, key=word_order):
        sc.engine.hit(f"scrub_read_array_{word_array(word)}")
        sc.engine.ecc_event(word_array(word), False, word_index(slot_index, word), 0)
        slot.corrected_words.discard(word)


def model_word(sc, slot, tree, index, leaf, value):
    sc.write(regs.MODEL_ADDR, regs.encode_model_addr(slot, tree, index, leaf))
    sc.write(regs.MODEL_DATA0, value)
    if not leaf:
        sc.write(regs.MODEL_DATA1, 3)
    sc.model_command(regs.MCMD_WRITE)


def read_threshold(sc, instrument, label):
    sc.write(regs.THR_INSTR, instrument | 1 << 31)
    sc.read(regs.THR_READ_UPPER, f"{label} THR_READ_UPPER")


def read_symbol(sc, symbol, label):
    sc.write(regs.SYMBOL_INDEX, symbol)
    sc.read(regs.SYMBOL_ENTRY, f"{label} SYMBOL_ENTRY")


@test
def test_scrub_writeback_readers(sc):
    """One single-bit error in each of two words of every table, state and model array.
    Host reads, MODEL_CMD READ and HOST_READ find the first word of each pair, and the
    scrub, started afterwards at SCRUB_INTERVAL 1 for at least three passes, finds the
    second. Each word must be counted and queued exactly once, so every write-back has
    landed, and neither the scrub nor a later host read may find a word again."""
    rng = random.Random(481)
    items = same_partition(sc, 2)
    a, b = items
    feed = pf.Feed()
    start(sc, items)
    thresholds(sc, a, ALWAYS_HIGH)
    used = {item.slot for item in items}
    spare = [slot for slot in range(sc.instruments - 1, 0, -1) if slot not in used][:2]

    sc.comment("the first frame swaps to slot 1, so slot 0 takes model writes")
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.status(b, rng)])])
    sc.wait_records()

    sc.comment("state rows of a and b flipped by their clears, and a's found by HOST_READ")
    for k, item in enumerate(items):
        single(sc, regs.ARR_STATE, 1 + k)
        sc.host_clear(item.symbol)
    sc.check_state(a.symbol, "a, row corrected by HOST_READ", settle=0)
    sc.set_enable(False)

    sc.comment("two flipped words per array, none of them read by traffic")
    single(sc, regs.ARR_FILTER, 3)
    sc.write(regs.filter_addr(6), 0x0A0A0A06)
    single(sc, regs.ARR_FILTER, 12)
    sc.write(regs.filter_port(7), 7007)
    for k, msg_type in enumerate(UNUSED_TYPES):
        single(sc, regs.ARR_TYPE, 2 + k)
        sc.write(regs.type_addr(msg_type), regs.encode_type(1, 1, 0, 0, 1))
    single(sc, regs.ARR_FIELD, 6)
    sc.write(regs.field_addr(UNUSED_TYPES[0], 3), regs.encode_field(1, 8, False, 2, 0, 0))
    single(sc, regs.ARR_FIELD, 17)
    sc.write(regs.field_addr(UNUSED_TYPES[1], 9), regs.encode_field(1, 12, True, 1, 0, 4))
    single(sc, regs.ARR_UPDATE, 1)
    sc.write(regs.update_addr(UNUSED_TYPES[0], 2), regs.encode_update0(1, 3))
    single(sc, regs.ARR_UPDATE, 20)
    sc.write(regs.update_addr(UNUSED_TYPES[1], 4) + 4, regs.encode_update1(0x3E80, 0x3F40))
    for k, j in enumerate(FEATURE_WORDS):
        single(sc, regs.ARR_FEATURE, 4 + k)
        sc.write(regs.feature_addr(j), sc.engine.feature_reg[j])
    for k, symbol in enumerate(UNUSED_SYMBOLS):
        single(sc, regs.ARR_SYMBOL, 7 + k)
        sc.write(regs.SYMBOL_INDEX, symbol)
        sc.write(regs.SYMBOL_ENTRY, regs.encode_symbol(False, 3 + k, 1))
    for k, slot in enumerate(spare):
        single(sc, regs.ARR_THRESHOLD, 9 + k)
        pf.set_thresholds(sc, slot, fp.from_float(2.0 + k), fp.from_float(-2.0 - k))
    for k, (tree, index) in enumerate(NODE_WORDS):
        single(sc, regs.ARR_NODE, 11 + k)
        model_word(sc, 0, tree, index, False, fp.from_float(1.5 + k))
    for k, (tree, index) in enumerate(LEAF_WORDS):
        single(sc, regs.ARR_LEAF, 13 + k)
        model_word(sc, 0, tree, index, True, fp.from_float(0.25 * (k + 1)))
    check_ecc(sc, "after the flipped writes")

    sc.comment("host readers find the first word of each pair")
    sc.read(regs.filter_addr(6), "FILTER_ADDR[6] corrected")
    sc.read(regs.type_addr(UNUSED_TYPES[0]), "TYPE[12] corrected")
    sc.read(regs.field_addr(UNUSED_TYPES[0], 3), "FIELD[12][3] corrected")
    sc.read(regs.feature_addr(FEATURE_WORDS[0]), "FEATURE[40] corrected")
    read_symbol(sc, UNUSED_SYMBOLS[0], "symbol 3000 corrected")
    read_threshold(sc, spare[0], "spare instrument corrected")
    model_read(sc, 0, *NODE_WORDS[0], False, "node word corrected by READ")
    model_read(sc, 0, *LEAF_WORDS[0], True, "leaf word corrected by READ")
    sc.idle(200)
    check_ecc(sc, "after the host readers")
    check_irq(sc, "after the host readers")
    drain_faults(sc, "host readers")

    sc.comment("the scrub finds the second word of each pair and never the first again")
    sc.write(regs.SCRUB_INTERVAL, 1)
    sc.scrub_watch(300000, SCRUBBED)
    sc.scrub_watch(300000, SCRUBBED)
    sc.write(regs.SCRUB_INTERVAL, 0)
    sc.idle(200)
    engine = sc.engine
    engine.scrub_read(regs.ARR_FILTER, (7, 4), 7)
    engine.scrub_read(regs.ARR_TYPE, UNUSED_TYPES[1], UNUSED_TYPES[1])
    field = 16 * UNUSED_TYPES[1] + 9
    engine.scrub_read(regs.ARR_FIELD, field, field)
    engine.scrub_read(regs.ARR_UPDATE, (UNUSED_TYPES[0], 2, 0), 16 * UNUSED_TYPES[0] + 2)
    engine.scrub_read(regs.ARR_UPDATE, (UNUSED_TYPES[1], 4, 1), 16 * UNUSED_TYPES[1] + 4)
    engine.scrub_read(regs.ARR_FEATURE, FEATURE_WORDS[1], FEATURE_WORDS[1])
    engine.scrub_read(regs.ARR_SYMBOL, UNUSED_SYMBOLS[1], UNUSED_SYMBOLS[1])
    engine.scrub_read(regs.ARR_THRESHOLD, spare[1], spare[1])
    engine.scrub_read(regs.ARR_STATE, b.slot, b.slot)
    scrub_slot(sc, 0)
    if engine.bad_words:
        raise AssertionError(f"{sc.name}: words left unread by the scrub: {engine.bad_words}")
    check_ecc(sc, "after three scrub passes")
    check_irq(sc, "after three scrub passes")
    drain_faults(sc, "scrub")

    sc.comment("every word reads clean")
    sc.read(regs.filter_addr(6), "FILTER_ADDR[6] clean")
    sc.read(regs.filter_port(7), "FILTER_PORT[7] clean")
    for msg_type in UNUSED_TYPES:
        sc.read(regs.type_addr(msg_type), f"TYPE[{msg_type}] clean")
    sc.read(regs.field_addr(UNUSED_TYPES[0], 3), "FIELD[12][3] clean")
    sc.read(regs.field_addr(UNUSED_TYPES[1], 9), "FIELD[13][9] clean")
    for j in FEATURE_WORDS:
        sc.read(regs.feature_addr(j), f"FEATURE[{j}] clean")
    for symbol in UNUSED_SYMBOLS:
        read_symbol(sc, symbol, f"symbol {symbol} clean")
    for slot in spare:
        read_threshold(sc, slot, f"instrument {slot} clean")
    for tree, index in NODE_WORDS:
        model_read(sc, 0, tree, index, False, f"node {tree}.{index} clean")
    for tree, index in LEAF_WORDS:
        model_read(sc, 0, tree, index, True, f"leaf {tree}.{index} clean")
    sc.check_state(b.symbol, "b, row written back by the scrub", settle=0)
    check_ecc(sc, "after the clean reads")

    sc.set_enable(True)
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.trade(b, rng)]) for _ in range(3)])
    finish(sc, items)


# -----------------------------------------------------------------------------
# Snapshots between the events of one packet
# -----------------------------------------------------------------------------

FILLER = 70
SNAPSHOT_BEAT = 120
# beats that may pass between a message header and its count, and between the beat
# waited for and the snapshot
COUNT_MARGIN = 16
WRITE_MARGIN = 4
PACKET_HEADER = 16
HEADER_BYTES = 4


def read_counters(sc, label, values=None):
    """Reads every counter without a snapshot; values overrides the model's shadow."""
    for index, name in enumerate(regs.COUNTER_NAMES):
        value = None if values is None else values[index]
        sc.read(regs.COUNTER_BASE + 4 * index, f"{label} {name}", value=value)


def header_beats(frame, messages):
    """First and last beat of every message header of a frame."""
    spans = []
    offset = frame.payload_offset + PACKET_HEADER
    for message in messages:
        spans.append((offset // 8, (offset + HEADER_BYTES - 1) // 8))
        offset += len(bytes(message))
    return spans


def snapshot_in_packet(sc, feed, a, b, rng, label, base, failing=False):
    """Sends a long packet of a, b and a again, takes a snapshot after its beat
    SNAPSHOT_BEAT and reads every counter once the packet has ended. base bounds the
    MESSAGES value of the last read that set the testbench's rise base, and the
    bounds of this read are returned. The snapshot holds the packet's acceptance, its
    first lookups of a and b and the evaluation and signal of its first message, none
    of the events of its end, and MESSAGES within the headers that had arrived."""
    messages = [pf.quote(a, rng)] + [pf.status(b, rng) for _ in range(FILLER)]
    messages.append(pf.quote(a, rng))
    packet = feed.frame(0, messages, tuser=failing, advance=not failing)
    before = sc.engine.counters[:]
    batch = sc.send([packet], wait=False)
    after = sc.engine.counters[:]
    sc.wait_beat(packet, SNAPSHOT_BEAT)
    sc.write(regs.COMMAND, regs.CMD_STATS_SNAPSHOT)
    sc.wait_sent(batch)
    sc.wait_records()
    sc.idle(2000)

    spans = header_beats(packet, messages)
    counted_low = sum(1 for _, last in spans if last <= SNAPSHOT_BEAT - COUNT_MARGIN)
    counted_high = sum(1 for first, _ in spans if first <= SNAPSHOT_BEAT + WRITE_MARGIN)
    if counted_high >= len(messages) or spans[1][1] > SNAPSHOT_BEAT - COUNT_MARGIN:
        raise AssertionError(f"{sc.name}: the snapshot beat does not split the packet")
    ids = regs.COUNTER_ID
    early = {"PACKETS": 1, "EVALUATIONS": 1, "SIGNALS": 1, "STATE_READS": 2}
    late = {"FRAMES", "PKT_COMMITTED", "PKT_ABORTED", "PKT_TUSER_ERROR", "CONFIRMS",
            "RETRACTS", "STATE_WRITES", "MESSAGES"}
    expected = before[:]
    for name, rise in early.items():
        expected[ids[name]] += rise
    for index, name in enumerate(regs.COUNTER_NAMES):
        if name not in late and name not in early and after[index] != before[index]:
            raise AssertionError(f"{sc.name}: {name} changes in the long packet")

    messages_id = ids["MESSAGES"]
    low = before[messages_id] + counted_low
    high = before[messages_id] + counted_high
    for index, name in enumerate(regs.COUNTER_NAMES):
        addr = regs.COUNTER_BASE + 4 * index
        if name == "MESSAGES":
            sc.read_rise(addr, f"{label} MESSAGES rise", low - base[1], high - base[0])
        else:
            sc.read(addr, f"{label} {name}", value=expected[index])
    return low, high


@test
def test_counter_snapshot_in_packet(sc):
    """Counters read the reset shadow until the first STATS_SNAPSHOT, and then the last
    snapshot while traffic runs. A snapshot taken in the middle of a long packet holds
    the packet's acceptance, first lookups and first evaluation, and none of the events
    of its last beat. Two snapshots with no event between read alike, and a reset
    returns every shadow to 0."""
    rng = random.Random(482)
    items = same_partition(sc, 2)
    a, b = items
    feed = pf.Feed()
    sc.wait_init()
    sc.write(regs.SCRUB_INTERVAL, 0)
    pf.bring_up(sc, items)
    thresholds(sc, a, ALWAYS_HIGH)

    sc.comment("traffic before the first snapshot leaves every shadow at 0")
    frames = [feed.frame(0, [pf.quote(a, rng), pf.status(b, rng)]) for _ in range(3)]
    frames.append(feed.frame(0, [pf.quote(a, rng)], tuser=True, advance=False))
    frames.append(feed.frame(0, [pf.quote(a, rng)], advance=False, dport=5999))
    sc.send(frames)
    sc.wait_records()
    sc.idle(2000)
    read_counters(sc, "before any snapshot")

    sc.comment("the first snapshot")
    sc.check_counters("first snapshot")
    messages_id = regs.COUNTER_ID["MESSAGES"]
    base = (sc.engine.shadow[messages_id],) * 2
    sc.read_rise(regs.counter_addr("MESSAGES"), "MESSAGES base", *base)

    sc.comment("a snapshot after beat 120 of a long packet that commits")
    base = snapshot_in_packet(sc, feed, a, b, rng, "in packet", base)
    sc.check_counters("after the packet")

    sc.comment("a snapshot after beat 120 of a long packet that fails for tuser")
    base = snapshot_in_packet(sc, feed, a, b, rng, "in failing packet", base, failing=True)

    sc.comment("the next snapshot holds the whole packet, and a second one the same")
    sc.check_counters("after the failing packet")
    sc.check_counters("repeated snapshot")

    sc.comment("counters read the last snapshot while six packets run")
    shadow = sc.engine.shadow[:]
    frames = [feed.frame(0, [pf.quote(a, rng)] + [pf.status(b, rng) for _ in range(20)])
              for _ in range(6)]
    batch = sc.send(frames, wait=False)
    sc.wait_beat(frames[1], 10)
    read_counters(sc, "during traffic", shadow)
    sc.wait_sent(batch)
    sc.wait_records()
    sc.idle(2000)
    read_counters(sc, "after traffic, no snapshot", shadow)
    sc.check_counters("after traffic")

    sc.comment("a reset in the middle of a packet clears every shadow")
    # no evaluating message, so no signal of the cut packet leaves before the reset
    holding = feed.frame(0, [pf.status(a, rng)] + [pf.status(b, rng) for _ in range(80)])
    sc.send([holding], wait=False, process=False)
    sc.wait_beat(holding, 120)
    sc.reset(20, 0)
    # about 50 beats at line rate remain, so the tail arrives after the reset
    sc.engine.count("FRAMES")
    sc.engine.count("DROP_NOT_READY")
    read_counters(sc, "after the reset")
    sc.wait_init()
    read_counters(sc, "after initialization")
    feed = pf.Feed(start=5000)
    sc.write(regs.SCRUB_INTERVAL, 0)
    pf.bring_up(sc, items)
    thresholds(sc, a, ALWAYS_HIGH)
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.status(b, rng)])])
    close(sc, items, partitions=(0,))


# -----------------------------------------------------------------------------
# Interrupt sources together
# -----------------------------------------------------------------------------

MIDDLE_MESSAGE = 40
MIDDLE_BEAT = 90


def format_frame(feed, item, rng):
    return feed.frame(0, [pf.status(item, rng)], trailer=bytes(4), advance=False)


@test
def test_irq_sources_refire(sc):
    """Every interrupt source pending at once while IRQ_ENABLE walks its bits, the
    reserved bits of IRQ_ENABLE driving nothing, a W1C of all bits leaving FAULT, GAP
    and OVERFLOW cleared in the middle of a gapped packet whose end sets them again,
    and a reset leaving INIT_DONE alone."""
    rng = random.Random(483)
    items = same_partition(sc, 2)
    a, b = items
    feed = pf.Feed()
    sc.wait_init()

    def level(label, mask=FULL):
        sc.read(regs.IRQ_STATUS, f"IRQ_STATUS {label}", mask=mask)
        sc.irq_pin(f"irq_o {label}")

    sc.comment("reserved enable bits with INIT_DONE pending")
    sc.write(regs.IRQ_ENABLE, IRQ_RESERVED)
    sc.read(regs.IRQ_ENABLE, "IRQ_ENABLE with reserved bits only")
    level("with reserved enable bits only")
    sc.write(regs.IRQ_ENABLE, IRQ_RESERVED | regs.IRQ_INIT_DONE)
    level("with INIT_DONE enabled")
    sc.write(regs.IRQ_ENABLE, 0)

    sc.comment("VERIFY_DONE, then GAP and FAULT from a gapped packet")
    sc.write(regs.SCRUB_INTERVAL, 0)
    pf.bring_up(sc, items)
    sc.send([feed.frame(0, [pf.status(a, rng)])])
    feed.next[0] += 3
    sc.send([feed.frame(0, [pf.status(b, rng)])])
    sc.idle(200)
    level("with four sources pending and none enabled")

    sc.comment("RETIRED from a READ of an uncorrectable word of the active slot")
    sc.set_enable(False)
    bad_slot(sc, 0, pf.model_image(483), (0, 40, False), False)
    sc.activate()
    sc.set_enable(True)
    sc.send([feed.frame(0, [pf.status(a, rng)])])
    sc.idle(200)
    model_read(sc, 0, 0, 40, False, "uncorrectable node of the active slot")
    sc.idle(200)
    sc.read(regs.MODEL_STATUS, "MODEL_STATUS after the retire",
            mask=regs.MST_RETIRED | regs.MST_ACTIVE_SLOT)
    level("with five sources pending")

    sc.comment("OVERFLOW from FORMAT faults at a full queue")
    room = 64 - len(sc.engine.fault_queue)
    sc.send([format_frame(feed, a, rng) for _ in range(room + 2)])
    sc.idle(300)
    level("with every source pending")
    for bit in range(6):
        sc.write(regs.IRQ_ENABLE, 1 << bit)
        level(f"with only bit {bit} enabled")
    sc.write(regs.IRQ_ENABLE, IRQ_RESERVED)
    level("with reserved enable bits and every source pending")

    sc.comment("a write of 1 to every bit leaves FAULT alone")
    sc.write(regs.IRQ_ENABLE, IRQ_ALL)
    sc.write(regs.IRQ_STATUS, FULL)
    level("after a write of 1 to every bit")
    sc.write(regs.IRQ_ENABLE, IRQ_ALL & ~regs.IRQ_FAULT)
    level("with FAULT masked")
    sc.read(regs.FAULT_FLAGS, "FAULT_FLAGS after the IRQ_STATUS clear")

    sc.comment("GAP and OVERFLOW set again, cleared in a gapped packet, set again at its end")
    feed.next[0] += 2
    sc.send([feed.frame(0, [pf.status(b, rng)])])
    sc.idle(200)
    level("after a second gapped packet")
    feed.next[0] += 1
    packet = feed.frame(0, [pf.status(a, rng)] + [pf.status(b, rng) for _ in range(60)])
    sc.write_in_packet(packet, MIDDLE_MESSAGE, regs.IRQ_STATUS, FULL)
    batch = sc.send([packet], wait=False)
    sc.wait_beat(packet, MIDDLE_BEAT)
    sc.issue_in_packet(packet, MIDDLE_MESSAGE)
    sc.wait_sent(batch)
    sc.idle(300)
    level("after the gapped packet that the clear fell inside")
    sc.read(regs.FAULT_FLAGS, "FAULT_FLAGS at the end of the gapped packet")
    sc.write(regs.IRQ_STATUS, regs.IRQ_GAP)
    level("after GAP is cleared alone")
    sc.write(regs.IRQ_ENABLE, regs.IRQ_GAP | regs.IRQ_RETIRED | regs.IRQ_VERIFY_DONE)
    level("with only cleared sources enabled")

    sc.comment("a reset clears every enable and source")
    sc.reset(20, 0)
    sc.read(regs.COMMAND_ARG, "COMMAND_ARG written by the first access")
    sc.read(regs.IRQ_ENABLE, "IRQ_ENABLE after the reset")

    # The model holds no IRQ_STATUS value before INIT_DONE, so these checks give the
    # reset value, which initialization of the 16,384 symbol entries keeps for long
    sc.comment("a write of 1 to every bit while initialization runs, then INIT_DONE enabled")
    sc.write(regs.IRQ_STATUS, FULL)
    sc.write(regs.IRQ_ENABLE, regs.IRQ_INIT_DONE)
    sc.read(regs.IRQ_STATUS, "IRQ_STATUS while initialization runs", value=0)
    sc.host.append("Y 0 irq_o_while_initialization_runs")
    sc.wait_init()
    level("after initialization ends")
    sc.write(regs.IRQ_STATUS, regs.IRQ_INIT_DONE)
    level("after INIT_DONE is cleared")
    sc.read(regs.FAULT_FLAGS, "FAULT_FLAGS after the reset")
    sc.read(regs.FAULT_COUNT, "FAULT_COUNT after the reset")
    sc.write(regs.IRQ_ENABLE, IRQ_ERRORS)
    feed = pf.Feed(start=5000)
    sc.write(regs.SCRUB_INTERVAL, 0)
    pf.bring_up(sc, items)
    sc.send([feed.frame(0, [pf.status(a, rng)])])
    level("after the first packet after the reset")
    finish(sc, items)


# -----------------------------------------------------------------------------
# Write-backs of several lanes in one scrub step
# -----------------------------------------------------------------------------

LEAF_INDEX = 20
NODE_INDEX = 5
HOST_READ_LANE = 2


def scrub_steps(sc, slot_index):
    """Scrub passes over the slot until no correctable word is left. The words of one
    step share their issue slot and word in every lane. A LEAF step writes back only
    the lowest lane's word, so the others are found again in the next pass, and a NODE
    step writes back its pair word in every lane at once. Each step enters one fault,
    for its lowest lane."""
    engine = sc.engine
    slot = engine.slots[slot_index]
    lanes = sc.lanes
    while slot.corrected_words:
        steps = {}
        for word in slot.corrected_words:
            tree = word[1]
            steps.setdefault((word[0], tree // lanes) + tuple(word[2:]), []).append(word)
        for key in sorted(steps):
            words = sorted(steps[key], key=lambda word: word[1] % lanes)
            for k, word in enumerate(words):
                engine.hit(f"scrub_read_array_{word_array(word)}")
                engine.ecc_event(word_array(word), False, word_index(slot_index, word), 0,
                                 fault=(k == 0))
            written = words[:1] if key[0] == "leaf" else words
            for word in written:
                slot.corrected_words.discard(word)


@test
def test_scrub_lane_writebacks(sc):
    """Correctable words of one LEAF step in every lane but the one that a MODEL_CMD READ
    has already corrected, and correctable words of one NODE step in every lane, all in
    the inactive slot. A LEAF step writes back only its lowest lane's word, so the scrub
    finds the rest again pass after pass, while a NODE step writes back every lane's
    word at once. The ECC counts and the fault entries, one per step, must match."""
    rng = random.Random(484)
    items = same_partition(sc, 2)
    a, b = items
    feed = pf.Feed()
    start(sc, items)
    thresholds(sc, a, ALWAYS_HIGH)
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.status(b, rng)])])
    sc.wait_records()

    sc.comment("one leaf word of issue slot 0 and one node word of issue slot 1 in each lane")
    lanes = sc.lanes
    for lane in range(lanes):
        single(sc, regs.ARR_LEAF, 3 + lane)
        model_word(sc, 0, lane, LEAF_INDEX, True, fp.from_float(0.125 * (lane + 1)))
        single(sc, regs.ARR_NODE, 7 + lane)
        model_word(sc, 0, lanes + lane, NODE_INDEX, False, fp.from_float(2.5 + lane))
    check_ecc(sc, "after the flipped writes")

    sc.comment("a READ corrects one lane's leaf word before the scrub runs")
    model_read(sc, 0, HOST_READ_LANE, LEAF_INDEX, True, "leaf word of lane 2")
    sc.idle(200)
    check_ecc(sc, "after the READ")
    drain_faults(sc, "READ")

    sc.comment("the scrub at interval 1 until every lane's word is written back")
    sc.write(regs.SCRUB_INTERVAL, 1)
    sc.scrub_watch(100000, (regs.ARR_NODE, regs.ARR_LEAF))
    # a LEAF pass at this interval takes 2 * 4,096 / LANES cycles, and LANES - 1 passes
    # are needed
    sc.idle(20000)
    sc.write(regs.SCRUB_INTERVAL, 0)
    sc.idle(200)
    scrub_steps(sc, 0)
    check_ecc(sc, "after the scrub")
    check_irq(sc, "after the scrub")
    drain_faults(sc, "scrub")

    sc.comment("every word reads clean")
    for lane in range(lanes):
        model_read(sc, 0, lane, LEAF_INDEX, True, f"leaf word of lane {lane} clean")
        model_read(sc, 0, lanes + lane, NODE_INDEX, False, f"node word of lane {lane} clean")
    check_ecc(sc, "after the clean reads")
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.trade(b, rng)]) for _ in range(3)])
    finish(sc, items)


# -----------------------------------------------------------------------------
# Uncorrectable model words found by the scrub
# -----------------------------------------------------------------------------

BAD_NODE = (0, 10)
BAD_WORD = ("node", 0, 3, 1)
SCRUB_FAST = 8


def scrub_finds_bad_word(sc, slot_index, word):
    """The scrub reads an uncorrectable node or leaf word: the slot loses VERIFIED, and
    the active slot is retired with SLOT_RETIRED carrying PACKET_ID 0."""
    engine = sc.engine
    slot = engine.slots[slot_index]
    if word not in slot.bad_words:
        raise AssertionError(f"{sc.name}: no uncorrectable word {word} in slot {slot_index}")
    engine.hit(f"scrub_read_array_{word_array(word)}")
    engine.ecc_event(word_array(word), True, word_index(slot_index, word), 0)
    slot.verified = False
    if slot_index == engine.active_slot:
        engine.hit("scrub_retires_active_slot")
        engine.fault(regs.F_SLOT_RETIRED, 0, slot_index, 0)
        slot.retired = True
        engine.irq_retired = True


def scrub_until_found(sc, label):
    """Runs the scrub until the next uncorrectable NODE word is counted, then stops it.
    A NODE pass at this interval takes over 8,000 cycles, so the word is read once."""
    count = sc.engine.ecc_uncorrectable[regs.ARR_NODE] + 1
    sc.write(regs.SCRUB_INTERVAL, SCRUB_FAST)
    sc.poll(regs.ecc_uncorrectable_addr(regs.ARR_NODE), FULL, count, 60000, label)
    sc.write(regs.SCRUB_INTERVAL, 0)
    sc.idle(300)


@test
def test_scrub_uncorrectable_words(sc):
    """An uncorrectable node word of the active slot found by the scrub retires the slot:
    SLOT_RETIRED with PACKET_ID 0, IRQ_STATUS.RETIRED and irq_o, and every evaluation
    suppressed until a verified slot is activated. After the swap the same word sits in
    the inactive slot, and the scrub finding it again queues ECC_UNCORRECTED alone and
    leaves IRQ_STATUS.RETIRED clear. Then uncorrectable SYMBOL, THRESHOLD and STATE
    words found by the scrub are rewritten empty, as +inf and -inf and poisoned, so
    each is counted and queued once."""
    rng = random.Random(485)
    items = same_partition(sc, 2)
    a, b = items
    feed = pf.Feed()
    sc.write(regs.SCRUB_INTERVAL, 0)
    sc.write(regs.IRQ_ENABLE, IRQ_ERRORS)
    sc.wait_init()
    pf.configure(sc, items)
    thresholds(sc, a, ALWAYS_HIGH)
    sc.comment("slot 1 verified with one uncorrectable node word, then made active")
    bad_slot(sc, 1, pf.model_image(485), BAD_NODE + (False,), False)
    sc.activate()
    sc.set_enable(True)
    sc.send([feed.frame(0, [pf.status(a, rng), pf.status(b, rng)])])
    sc.idle(200)
    sc.read(regs.MODEL_STATUS, "MODEL_STATUS with slot 1 active")
    check_ecc(sc, "after the walk")
    check_irq(sc, "after the walk")
    drain_faults(sc, "walk")

    sc.comment("the scrub finds the word in the active slot")
    scrub_until_found(sc, "ECC_UNCORRECTABLE[10] from the active slot")
    scrub_finds_bad_word(sc, 1, BAD_WORD)
    sc.read(regs.MODEL_STATUS, "MODEL_STATUS after the scrub retired slot 1")
    check_ecc(sc, "after the retire")
    check_irq(sc, "after the retire")
    drain_faults(sc, "retire")
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.trade(b, rng)])])
    sc.wait_records()
    sc.write(regs.IRQ_STATUS, regs.IRQ_RETIRED)
    check_irq(sc, "after RETIRED is cleared")

    sc.comment("a verified slot 0 is activated, so the word is now in the inactive slot")
    sc.set_enable(False)
    sc.load_model(0, pf.model_image(486))
    sc.verify(True)
    sc.activate()
    sc.set_enable(True)
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.status(b, rng)])])
    sc.wait_records()
    sc.idle(200)
    sc.read(regs.MODEL_STATUS, "MODEL_STATUS after the swap")
    check_irq(sc, "after the swap")

    sc.comment("the scrub finds it again in the inactive slot")
    scrub_until_found(sc, "ECC_UNCORRECTABLE[10] from the inactive slot")
    scrub_finds_bad_word(sc, 1, BAD_WORD)
    sc.read(regs.MODEL_STATUS, "MODEL_STATUS after the inactive slot word")
    check_ecc(sc, "after the inactive slot word")
    check_irq(sc, "after the inactive slot word")
    drain_faults(sc, "inactive slot word")

    sc.comment("a model write repairs the word, so the scrub finds it no more")
    model_word(sc, 1, BAD_NODE[0], BAD_NODE[1], False, fp.from_float(0.5))
    drain_faults(sc, "model write over the word")

    sc.comment("uncorrectable SYMBOL, THRESHOLD and STATE words found by the scrub")
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.trade(b, rng)])])
    sc.wait_records()
    inject(sc, regs.ARR_STATE, bit_a=2, bit_b=21)
    sc.host_clear(a.symbol)
    inject(sc, regs.ARR_THRESHOLD, bit_a=4, bit_b=30)
    thresholds(sc, a, ALWAYS_HIGH)
    inject(sc, regs.ARR_SYMBOL, bit_a=0, bit_b=5)
    pf.map_symbol(sc, b.symbol, b.slot, b.partition)
    sc.write(regs.SCRUB_INTERVAL, 1)
    sc.scrub_watch(300000, SCRUBBED)
    sc.write(regs.SCRUB_INTERVAL, 0)
    sc.idle(200)
    sc.engine.scrub_read(regs.ARR_SYMBOL, b.symbol, b.symbol)
    sc.engine.scrub_read(regs.ARR_STATE, a.slot, a.slot)
    sc.engine.scrub_read(regs.ARR_THRESHOLD, a.slot, a.slot)
    check_ecc(sc, "after the scrub rewrites")
    check_irq(sc, "after the scrub rewrites")
    drain_faults(sc, "scrub rewrites")
    read_symbol(sc, b.symbol, "b rewritten empty")
    read_threshold(sc, a.slot, "a rewritten as +inf and -inf")
    sc.read(regs.THR_READ_LOWER, "a rewritten as +inf and -inf THR_READ_LOWER")
    sc.check_state(a.symbol, "a poisoned by the scrub", settle=0)
    check_ecc(sc, "after the reads of the rewritten words")

    sc.comment("a scores nothing and b is unknown until both are written again")
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.trade(b, rng)]) for _ in range(2)])
    sc.wait_records()
    pf.map_symbol(sc, b.symbol, b.slot, b.partition)
    thresholds(sc, a, ALWAYS_HIGH)
    sc.send([feed.frame(0, [pf.snapshot(a, rng), pf.quote(a, rng), pf.trade(b, rng)])
             for _ in range(3)])
    finish(sc, items)
