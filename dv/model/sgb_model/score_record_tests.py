# =============================================================================
# score_record_tests.py : top-level tests of scores, decisions and records
# =============================================================================

import random

from . import fp
from . import profile as pf
from . import regs
from .edge_tests import feature_program, message_type, rank_tree, raw_fields, raw_message
from .engine import ModelImage
from .error_tests import bad_slot, check_ecc, check_irq, drain_faults, finish
from .frames import MODE_BURST, MODE_LINE
from .scenario import SINK_READY, SINK_STALLED
from .tests import ALWAYS_HIGH, close, test, thresholds

# -----------------------------------------------------------------------------
# Selector image
# -----------------------------------------------------------------------------

T_PAIR = 13

MIN_SUB = 0x00000001
MAX_SUB = 0x007FFFFF
MIN_NORMAL = 0x00800000
NEG = 0x80000000


def f32(value):
    return fp.from_float(value)


# leaf k of a rank tree on thresholds 1 to 63 is reached by the feature value k
RANKS = [f32(float(k)) for k in range(1, 64)]

# Frames of one evaluation each follow one another at least 128 byte times apart, so
# that the reduced tree array, with a packet end behind every evaluation, keeps up
FRAME_GAP = 16

FIRST_TREE = 0
SECOND_TREE = 64


def pair_tables(scenario):
    message_type(scenario, T_PAIR, raw_fields(2), {}, marker=2)
    feature_program(scenario, {1: (pf.F_COPY, 1, 0), 2: (pf.F_COPY, 2, 0)})


def selector_image(first, second, seed, first_tree=FIRST_TREE, second_tree=SECOND_TREE):
    """Two rank trees pick one leaf each, by features 1 and 2, and every other tree ends
    at a leaf of -0. The score is then the one rounded sum of the two leaves picked."""
    rng = random.Random(seed)
    image = ModelImage()
    rank_tree(image, first_tree, 1, RANKS, rng)
    rank_tree(image, second_tree, 2, RANKS, rng)
    for tree, values in ((first_tree, first), (second_tree, second)):
        padded = list(values) + [fp.NEG_ZERO] * (64 - len(values))
        image.leaf[tree] = padded[:64]
    for tree in range(128):
        if tree not in (first_tree, second_tree):
            image.leaf[tree][0] = fp.NEG_ZERO
    image.touch()
    return image


def pair_message(item, first, second, rng):
    return raw_message(T_PAIR, 16, item, [f32(float(first)), f32(float(second))], rng)


def slot_items(count, base_symbol, base_slot, step=7, partition=0):
    return [pf.Instrument(base_symbol + k, base_slot + step * k, partition) for k in range(count)]


# -----------------------------------------------------------------------------
# Scores against the signal thresholds
# -----------------------------------------------------------------------------

# exact scores, each taken with a second leaf of -0
EXACT_SCORES = [
    fp.NEG_ZERO, fp.POS_ZERO, MIN_SUB, NEG | MIN_SUB, MAX_SUB, NEG | MAX_SUB, MIN_NORMAL,
    NEG | MIN_NORMAL,
    f32(1.0), 0x3F800001, 0x3F7FFFFF, f32(-1.0), 0xBF800001, 0xBF7FFFFF,
    f32(2.0), 0x40000001, 0x3FFFFFFF, f32(-2.0), 0xC0000001, 0xBFFFFFFF,
    f32(4.0), 0x40800001, 0x407FFFFF, f32(-4.0), 0xC0800001, 0xC07FFFFF,
    fp.MAX_NORMAL, NEG | fp.MAX_NORMAL, fp.POS_INF, fp.NEG_INF,
    fp.QNAN, 0x7F800001, 0xFFC00000, f32(0.5), f32(-0.5), f32(3.0), f32(-3.0),
]

SECOND_LEAVES = [
    fp.NEG_ZERO, f32(2.0 ** -24), 0x33800001, f32(-2.0 ** -25), 0xB3000001, f32(2.0 ** -25),
    f32(2.0 ** -23), f32(-2.0 ** -24), fp.MAX_NORMAL, f32(2.0 ** 103), f32(2.0 ** 102),
    fp.NEG_INF, fp.POS_INF, MIN_SUB, f32(-1.0), f32(1.0), fp.POS_ZERO, NEG | fp.MAX_NORMAL,
]

# pairs of leaves whose sum rounds onto a threshold or just past it
ROUNDED_SUMS = [
    (f32(1.0), f32(2.0 ** -24)), (0x3F800001, f32(2.0 ** -24)), (f32(1.0), 0x33800001),
    (f32(1.0), f32(-2.0 ** -25)), (f32(1.0), 0xB3000001), (0x3F7FFFFF, f32(2.0 ** -25)),
    (f32(2.0), f32(2.0 ** -23)), (0x40000001, f32(2.0 ** -23)), (f32(2.0), f32(-2.0 ** -24)),
    (f32(-2.0), f32(2.0 ** -24)), (0xC0000001, f32(2.0 ** -23)),
    (fp.MAX_NORMAL, fp.MAX_NORMAL), (fp.MAX_NORMAL, f32(2.0 ** 103)),
    (fp.MAX_NORMAL, f32(2.0 ** 102)), (NEG | fp.MAX_NORMAL, NEG | fp.MAX_NORMAL),
    (fp.POS_INF, fp.NEG_INF), (MAX_SUB, MIN_SUB), (MIN_SUB, MIN_SUB), (f32(1.0), f32(-1.0)),
    (fp.NEG_ZERO, fp.POS_ZERO), (f32(-1.0), f32(1.0)), (NEG | MIN_SUB, MIN_SUB),
    (fp.POS_INF, fp.MAX_NORMAL), (fp.NEG_INF, f32(1.0)),
]

# (UPPER, LOWER)
SIGNAL_PAIRS = [
    (f32(1.0), f32(-1.0)), (f32(-2.0), f32(-4.0)), (f32(4.0), f32(2.0)),
    (f32(-1.0), f32(1.0)), (fp.QNAN, f32(1.0)), (f32(-1.0), 0x7F800001),
    (fp.POS_ZERO, fp.NEG_ZERO), (fp.NEG_ZERO, fp.POS_ZERO), (MIN_SUB, NEG | MIN_SUB),
    (MAX_SUB, MIN_NORMAL), (fp.MAX_NORMAL, NEG | fp.MAX_NORMAL), (f32(1.0), f32(1.0)),
    (fp.NEG_INF, fp.NEG_INF), (0xFFC00001, fp.NEG_ZERO), (NEG | MIN_SUB, fp.NEG_INF),
    (f32(2.0), f32(2.0)), (fp.POS_INF, fp.POS_INF),
]


def score_cases():
    first = list(EXACT_SCORES)
    for value, _ in ROUNDED_SUMS:
        if value not in first:
            first.append(value)
    second = list(SECOND_LEAVES)
    for _, value in ROUNDED_SUMS:
        if value not in second:
            second.append(value)
    assert len(first) <= 64 and len(second) <= 64
    cases = [(first.index(value), 0) for value in EXACT_SCORES]
    cases += [(first.index(a), second.index(b)) for a, b in ROUNDED_SUMS]
    return first, second, cases


@test
def test_score_threshold_grid(sc):
    """Every exact score and every rounded sum is compared with every threshold pair:
    each side alone a NaN, negative UPPER, positive LOWER, inverted and equal pairs,
    signed zeros, subnormals and the largest numbers. Every ninth packet fails."""
    rng = random.Random(420)
    items = slot_items(len(SIGNAL_PAIRS), 3000, 3)
    feed = pf.Feed()
    first, second, cases = score_cases()
    image = selector_image(first, second, 420)
    pf.bring_up(sc, items, image=image, tables=pair_tables)
    for item, pair in zip(items, SIGNAL_PAIRS):
        thresholds(sc, item, pair)

    sc.comment(f"{len(cases)} scores against {len(items)} threshold pairs")
    frames = []
    for a, b in cases:
        for item in items:
            failing = len(frames) % 9 == 8
            mode = MODE_BURST if len(frames) % 4 == 1 else MODE_LINE
            messages = [pair_message(item, a, b, rng)]
            if len(frames) % 3 == 2:
                messages.insert(0, pf.status(item, rng, length=16 + len(frames) % 8))
            frames.append(feed.frame(0, messages, tuser=failing, advance=not failing,
                                     mode=mode, idle=FRAME_GAP))
    sc.send(frames)
    close(sc, items, partitions=(0,))


# -----------------------------------------------------------------------------
# Retire while later evaluations are in flight
# -----------------------------------------------------------------------------

IRQ_ERRORS = regs.IRQ_FAULT | regs.IRQ_OVERFLOW | regs.IRQ_GAP | regs.IRQ_RETIRED
RETIRE_STATUS = (regs.MST_ACTIVE_SLOT | regs.MST_VERIFIED0 | regs.MST_VERIFIED1
                 | regs.MST_RETIRED | regs.MST_ACTIVATE_PENDING | regs.MST_ACTIVATE_REFUSED)

# feature 1 at or above 2.0 takes the right edge of the probe tree, below it the left edge
BRANCH = 2.0
LEFT_VALUE = 0.0
RIGHT_VALUE = 3.0

# (probe tree, uncorrectable word on the right edge): trees 124 to 127 run in the last
# issue slot in both configurations, so their words are read after the next evaluation
# has started to issue
RETIRE_ROUNDS = [(127, "leaf"), (127, "node"), (124, "leaf"), (31, "leaf"), (0, "leaf"),
                 (125, "node")]


def branch_image(tree, round_index):
    """Every tree but one is empty. The probe tree sends feature 1 below BRANCH down its
    left edge to leaf 0 and at or above it down its right edge to leaf 63."""
    image = ModelImage()
    node = 0
    image.threshold[tree][0] = f32(BRANCH)
    image.ctrl[tree][0] = 1
    for _ in range(5):
        node = 2 * node + 1
        image.threshold[tree][node] = fp.POS_INF
        image.ctrl[tree][node] = 1
    node = 0
    for _ in range(5):
        node = 2 * node + 2
        image.threshold[tree][node] = f32(-1000.0 - round_index)
        image.ctrl[tree][node] = 1
    image.leaf[tree][0] = f32(1.0 + round_index / 4)
    image.leaf[tree][63] = f32(0.5 + round_index / 16)
    image.touch()
    return image


def probe(item, rng, value):
    return raw_message(T_PAIR, 16, item, [f32(value), f32(0.0)], rng)


def retire_bring_up(sc, rng, symbol_base, instrument_base):
    """Two instruments on a branch image with the scrub stopped, and one signal of a."""
    a, b = slot_items(2, symbol_base, instrument_base)
    feed = pf.Feed()
    sc.write(regs.SCRUB_INTERVAL, 0)
    sc.write(regs.IRQ_ENABLE, IRQ_ERRORS)
    pf.bring_up(sc, [a, b], image=branch_image(64, 0), tables=pair_tables)
    thresholds(sc, a, ALWAYS_HIGH)
    sc.send([feed.frame(0, [probe(a, rng, LEFT_VALUE)])])
    sc.wait_records()
    return a, b, feed


@test
def test_retire_in_flight(sc):
    """An uncorrectable word on the path of one evaluation retires the active slot while
    the evaluation before it is still in the reduction and the one after it has started
    to issue. The one before must signal, and the one after and every later evaluation
    of the slot must be suppressed. Six rounds put the word in leaves and level-5 nodes
    of trees in the last and the first issue slots, each in a freshly activated slot."""
    rng = random.Random(421)
    a, b, feed = retire_bring_up(sc, rng, 3100, 40)

    for round_index, (tree, kind) in enumerate(RETIRE_ROUNDS, start=1):
        slot = 1 - sc.engine.active_slot
        leaf = kind == "leaf"
        word = (tree, 63, True) if leaf else (tree, 62, False)
        sc.comment(f"round {round_index}: {kind} word of tree {tree} uncorrectable in slot "
                   f"{slot}")
        sc.idle(500)
        bad_slot(sc, slot, branch_image(tree, round_index), word, leaf)
        sc.activate()

        sc.comment("before, at and after the word, then a later packet at once")
        fillers = [pf.status(b, rng) for _ in range(8)]
        first = feed.frame(0, [probe(a, rng, LEFT_VALUE), probe(a, rng, RIGHT_VALUE),
                               probe(a, rng, LEFT_VALUE)] + fillers
                           + [probe(a, rng, LEFT_VALUE)])
        second = feed.frame(0, [probe(a, rng, LEFT_VALUE)], mode=MODE_BURST)
        sc.send([first])
        sc.spacing = False
        sc.send([second])
        sc.spacing = True
        sc.wait_records()
        sc.idle(300)
        sc.send([feed.frame(0, [probe(a, rng, LEFT_VALUE), pf.status(b, rng)])])
        sc.wait_records()
        sc.idle(300)

        sc.read(regs.MODEL_STATUS, f"MODEL_STATUS after round {round_index}",
                mask=RETIRE_STATUS)
        check_ecc(sc, f"round {round_index}")
        check_irq(sc, f"round {round_index}")
        drain_faults(sc, f"round {round_index}")
        sc.write(regs.IRQ_STATUS, regs.IRQ_RETIRED)

    sc.comment("a verified slot restores service")
    slot = 1 - sc.engine.active_slot
    sc.load_model(slot, branch_image(64, 0))
    sc.verify(True)
    sc.activate()
    sc.send([feed.frame(0, [probe(a, rng, LEFT_VALUE), probe(a, rng, RIGHT_VALUE)])])
    finish(sc, [a, b])


# -----------------------------------------------------------------------------
# Record fields of every kind and record order around retracts
# -----------------------------------------------------------------------------

# (first leaf, second leaf) of each score kind, as leaf indices of the selector image
HIGH, LOW, OVER, UNDER, TIE_EVEN, TIE_ODD, NAN, QUIET = (
    (0, 0), (1, 0), (2, 1), (3, 2), (4, 3), (5, 3), (6, 0), (7, 0))
KINDS = [HIGH, LOW, OVER, UNDER, TIE_ODD, NAN, TIE_EVEN, HIGH, LOW]
SECOND_SET = [fp.NEG_ZERO, fp.MAX_NORMAL, NEG | fp.MAX_NORMAL, f32(2.0 ** -24)]


def first_set(scale):
    return [f32(2.0 * scale), f32(-2.0 * scale), fp.MAX_NORMAL, NEG | fp.MAX_NORMAL, f32(1.0),
            0x3F800001, fp.QNAN, fp.POS_ZERO]


def scored(item, kind, rng):
    return pair_message(item, kind[0], kind[1], rng)


@test
def test_record_fields_retract_order(sc):
    """Signals with both sides, both model slots, the overflow and inexact flags, message
    indices up to 90 (also behind a partial duplicate that skips 70), the largest symbol
    and the last instrument slot. Packets that end in a retract (tuser error, frame cut
    before the IPv4 total length, bytes left over) are followed at once by packets that
    signal, some of them on the slot that a swap written during the failing packet makes
    active. Scores that round onto UPPER must not signal."""
    rng = random.Random(422)
    a = pf.Instrument(16383, sc.instruments - 1, 0)
    c = pf.Instrument(0, 0, 0)
    b = pf.Instrument(4000, 100, 0)
    items = [a, c, b]
    feed = pf.Feed()
    pf.bring_up(sc, items, image=selector_image(first_set(1.0), SECOND_SET, 422),
                tables=pair_tables)
    for item in (a, c):
        thresholds(sc, item, (f32(1.0), f32(-1.0)))
    sc.send([feed.frame(0, [pf.status(b, rng)])])
    sc.load_model(0, selector_image(first_set(4.0), SECOND_SET, 423))
    sc.verify(True)

    def long_packet(evaluating, **args):
        messages = []
        for index in range(91):
            if index in evaluating:
                kind = KINDS[evaluating.index(index) % len(KINDS)]
                messages.append(scored(a if index % 2 else c, kind, rng))
            else:
                messages.append(pf.status(b, rng))
        return feed.frame(0, messages, **args)

    sc.comment("91 messages with signals up to index 90")
    sc.send([long_packet([0, 16, 32, 48, 63, 64, 80, 89, 90])])
    sc.comment("partial duplicate that skips 70 messages")
    start_sequence = feed.next[0]
    sc.send([long_packet([70, 79, 90], sequence=start_sequence - 70, advance=False)])
    feed.next[0] = start_sequence + 21
    sc.send([feed.frame(0, [scored(a, OVER, rng), scored(c, UNDER, rng)])])

    sc.comment("tuser error with a signal in the last beat, swap to slot 0 during it")
    failing = feed.frame(0, [pf.status(b, rng) for _ in range(10)]
                         + [scored(a, HIGH, rng), scored(c, LOW, rng)], tuser=True,
                         advance=False)
    after = feed.frame(0, [scored(a, LOW, rng), scored(c, TIE_ODD, rng)], mode=MODE_BURST)
    sc.send([failing], wait=False)
    sc.wait_beat(failing, 4)
    sc.activate()
    sc.spacing = False
    sc.send([after])
    sc.spacing = True
    sc.wait_records()

    sc.comment("frame cut inside its third message, then a signal at once")
    cut_frame = feed.frame(0, [scored(a, HIGH, rng), scored(c, OVER, rng),
                               pf.status(b, rng)], advance=False)
    cut_frame.data = cut_frame.data[:cut_frame.payload_offset + 16 + 32 + 8]
    sc.send([cut_frame])
    sc.spacing = False
    sc.send([feed.frame(0, [scored(c, HIGH, rng)], mode=MODE_BURST)])
    sc.comment("bytes left over after a signal, a heartbeat, then a signal")
    sc.send([feed.frame(0, [scored(a, UNDER, rng), scored(a, TIE_EVEN, rng)], trailer=bytes(4),
                        advance=False, mode=MODE_BURST),
             feed.frame(0, [], mode=MODE_BURST),
             feed.frame(0, [scored(a, TIE_ODD, rng)], mode=MODE_BURST)])
    sc.spacing = True
    sc.wait_records()

    sc.comment("revert to slot 1 during a failing packet with three signals")
    failing = feed.frame(0, [scored(a, LOW, rng)] + [pf.status(b, rng) for _ in range(8)]
                         + [scored(c, HIGH, rng), scored(a, NAN, rng), scored(a, OVER, rng)],
                         tuser=True, advance=False)
    after = feed.frame(0, [scored(c, LOW, rng), scored(a, QUIET, rng)], mode=MODE_BURST)
    sc.send([failing], wait=False)
    sc.wait_beat(failing, 4)
    sc.model_command(regs.MCMD_REVERT)
    sc.spacing = False
    sc.send([after])
    sc.spacing = True
    sc.read(regs.MODEL_STATUS, "MODEL_STATUS after the revert", mask=RETIRE_STATUS)
    close(sc, items, partitions=(0,))


# -----------------------------------------------------------------------------
# Output FIFO drops under a stalled sink
# -----------------------------------------------------------------------------

UP, DOWN, AT_UPPER, NAN_SCORE, BETWEEN = range(5)
DROP_SCORES = [f32(1.0), f32(-1.0), f32(0.5), fp.QNAN, fp.POS_ZERO]
DROP_PAIR = (f32(0.5), f32(-0.5))


def spaced(entries, filler, rng):
    """Evaluating messages 128 bytes apart, seven status messages of filler after each."""
    messages = []
    for item, score in entries:
        messages.append(pair_message(item, score, 0, rng))
        messages += [pf.status(filler, rng) for _ in range(7)]
    return messages


def pulse_sink(sc):
    """Holds m_axis_tready_i at 1 for one cycle, so one beat leaves. The host program is
    aligned to a rising edge first, and the sink changes its output at the falling edge
    after each command."""
    sc.idle(1)
    sc.host.append(f"K {SINK_READY} 100 1")
    sc.idle(1)
    sc.host.append(f"K {SINK_STALLED} 100 1")
    sc.idle(20)


@test
def test_fifo_drops_exact(sc):
    """The stalled sink leaves the FIFO with 2, 4 and 3 free entries ahead of packets whose
    signals lie between NaN scores, scores equal to UPPER and scores between the
    thresholds, which must neither take room nor count as drops. Every dropped signal
    must count once and enter one OUTPUT_FULL entry with its instrument and packet, a
    packet that queued nothing must get no closing record, and DROPPED must mark exactly
    the next record queued, a retract, a confirm or the first signal after the release.
    Then the full FIFO gives up one beat at a time: a record whose first beat has left
    still occupies its entry, and once its second beat has left one entry is free, which
    still refuses a first signal."""
    rng = random.Random(423)
    a, d, b = slot_items(3, 3200, 17, step=61)
    items = [a, d, b]
    feed = pf.Feed()
    sc.write(regs.IRQ_ENABLE, IRQ_ERRORS)
    pf.bring_up(sc, items, image=selector_image(DROP_SCORES, [], 424), tables=pair_tables)
    thresholds(sc, a, DROP_PAIR)
    thresholds(sc, d, DROP_PAIR)
    sc.send([feed.frame(0, [pf.status(b, rng)])])

    def fill(counts):
        for count in counts:
            entries = [(a if k % 2 else d, UP if k % 3 else DOWN) for k in range(count)]
            sc.send([feed.frame(0, spaced(entries, b, rng))])

    def out_status(label):
        sc.idle(1500)
        sc.read(regs.OUT_STATUS, f"OUT_STATUS {label}")

    sc.comment("30 entries held, then drops between NaN and quiet scores")
    sc.sink(SINK_STALLED)
    fill([5, 5, 5, 5, 5])
    out_status("with 30 entries")
    sc.send([feed.frame(0, spaced([(a, NAN_SCORE), (d, AT_UPPER), (a, UP), (d, DOWN),
                                   (a, NAN_SCORE), (d, UP)], b, rng), tuser=True,
                        advance=False)])
    sc.send([feed.frame(0, spaced([(d, UP), (a, NAN_SCORE)], b, rng))])
    sc.send([feed.frame(0, [])])
    cut_frame = feed.frame(0, spaced([(a, BETWEEN), (a, DOWN), (d, UP)], b, rng), advance=False)
    cut_frame.data = cut_frame.data[:cut_frame.payload_offset + 16 + 16 * 9 + 8]
    sc.send([cut_frame])
    out_status("full")
    check_irq(sc, "first drops")
    drain_faults(sc, "first drops")
    sc.sink(SINK_READY)
    sc.wait_records()
    sc.send([feed.frame(0, spaced([(d, DOWN), (a, UP)], b, rng))])
    sc.wait_records()

    sc.comment("four free entries, later signals dropped behind a held reservation")
    sc.sink(SINK_STALLED)
    fill([5, 5, 5, 5, 3])
    out_status("with 28 entries")
    sc.send([feed.frame(0, spaced([(a, UP), (d, AT_UPPER), (d, DOWN), (a, UP), (d, NAN_SCORE),
                                   (a, DOWN), (d, UP)], b, rng))])
    sc.send([feed.frame(0, spaced([(a, BETWEEN), (d, UP)], b, rng))])
    out_status("full again")
    drain_faults(sc, "later drops")
    sc.sink(SINK_READY)
    sc.wait_records()

    sc.comment("three free entries, one signal taken, then first signals refused")
    sc.sink(SINK_STALLED)
    fill([5, 5, 5, 5, 4])
    out_status("with 29 entries")
    sc.send([feed.frame(0, spaced([(d, AT_UPPER), (a, UP)], b, rng))])
    sc.send([feed.frame(0, spaced([(a, DOWN), (d, UP), (a, UP)], b, rng), tuser=True,
                        advance=False)])
    sc.send([feed.frame(0, spaced([(d, NAN_SCORE)], b, rng))])
    out_status("with one entry free")
    drain_faults(sc, "refused first signals")
    sc.sink(SINK_READY)
    sc.wait_records()
    sc.send([feed.frame(0, spaced([(a, AT_UPPER), (d, UP)], b, rng))])
    sc.wait_records()
    out_status("drained")

    def record_left():
        # the model follows the FIFO only while the sink is stalled, so the record that
        # two pulses let through is taken off here
        sc.engine.fifo_occupancy -= 1
        sc.host.append(f"Q 20000 {len(sc.engine.records) - sc.engine.fifo_occupancy}")

    sc.comment("32 entries held, then the oldest record taken beat by beat")
    sc.sink(SINK_STALLED)
    fill([5, 5, 5, 5, 5, 1])
    out_status("full for the pulses")
    pulse_sink(sc)
    out_status("with half a record sent")
    sc.send([feed.frame(0, spaced([(a, UP)], b, rng))])
    out_status("after a refused signal")
    pulse_sink(sc)
    record_left()
    out_status("with one entry free again")
    sc.send([feed.frame(0, spaced([(d, DOWN), (a, NAN_SCORE)], b, rng)), feed.frame(0, [])])
    out_status("after a refused first signal")
    pulse_sink(sc)
    pulse_sink(sc)
    record_left()
    out_status("with two entries free")
    sc.send([feed.frame(0, spaced([(a, AT_UPPER), (d, UP), (a, DOWN)], b, rng))])
    out_status("full after the pulses")
    drain_faults(sc, "drops after the pulses")
    sc.sink(SINK_READY)
    sc.wait_records()
    sc.send([feed.frame(0, spaced([(a, UP)], b, rng))])
    sc.wait_records()
    sc.set_enable(False)
    sc.check_counters()
    sc.check_sequence((0,))
    check_irq(sc, "end")
    drain_faults(sc, "end")
    for item in items:
        sc.check_state(item.symbol, f"state of symbol {item.symbol}", settle=0)
    sc.finish()


# -----------------------------------------------------------------------------
# Score flags raised below the last addition
# -----------------------------------------------------------------------------

T_LEVELS = 14

# tree 0 meets tree 2^(k-1) in the k-th addition level, and tree 127 only in the last
LEVEL_TREES = [1, 2, 4, 8, 16, 32, 64]
LAST_TREE = 127
LEVEL_FIRST = [fp.NEG_ZERO, f32(1.0), fp.MAX_NORMAL, 0x3F800001, f32(-1.0)]
LEVEL_SECOND = [fp.NEG_ZERO, f32(2.0 ** -30), fp.MAX_NORMAL, f32(2.0 ** -24), f32(1.0)]
LEVEL_LAST = [fp.NEG_ZERO, f32(4.0), f32(-4.0), f32(2.0 ** -30)]


def level_tables(scenario):
    count = len(LEVEL_TREES) + 2
    message_type(scenario, T_LEVELS, raw_fields(count), {}, marker=count)
    feature_program(scenario, {j: (pf.F_COPY, j, 0) for j in range(1, count + 1)})


def level_image(seed):
    """Tree 0 reads feature 1, the trees of LEVEL_TREES features 2 to 8 and tree 127
    feature 9. Every other tree ends at a leaf of -0, and feature value 0 picks -0."""
    rng = random.Random(seed)
    image = ModelImage()
    rank_tree(image, 0, 1, RANKS, rng)
    image.leaf[0] = LEVEL_FIRST + [fp.NEG_ZERO] * (64 - len(LEVEL_FIRST))
    for feature, tree in enumerate(LEVEL_TREES, start=2):
        rank_tree(image, tree, feature, RANKS, rng)
        image.leaf[tree] = LEVEL_SECOND + [fp.NEG_ZERO] * (64 - len(LEVEL_SECOND))
    rank_tree(image, LAST_TREE, len(LEVEL_TREES) + 2, RANKS, rng)
    image.leaf[LAST_TREE] = LEVEL_LAST + [fp.NEG_ZERO] * (64 - len(LEVEL_LAST))
    for tree in range(128):
        if tree and tree not in LEVEL_TREES and tree != LAST_TREE:
            image.leaf[tree][0] = fp.NEG_ZERO
    image.touch()
    return image


def level_message(item, first, level, second, last, rng):
    values = [0.0] * (len(LEVEL_TREES) + 2)
    values[0] = float(first)
    if level:
        values[level] = float(second)
    values[-1] = float(last)
    return raw_message(T_LEVELS, 8 + 4 * len(values), item, [f32(v) for v in values], rng)


@test
def test_score_flags_inner_levels(sc):
    """An inexact sum, a tie and an overflow are made in one addition level at a time,
    and the last addition is exact, so FLAGS of the signal can only come from the lower
    level. The ties round onto UPPER or one step past it."""
    rng = random.Random(424)
    a, c = slot_items(2, 3300, 9, step=113)
    feed = pf.Feed()
    pf.bring_up(sc, [a, c], image=level_image(424), tables=level_tables)
    thresholds(sc, a, (f32(4.5), f32(-4.5)))
    thresholds(sc, c, (f32(1.0), f32(-1.0)))

    # (first, second, last leaf index, instrument)
    cases = [(1, 1, 1, a), (4, 1, 2, a), (2, 2, 1, a), (2, 2, 2, a), (4, 4, 2, c),
             (1, 3, 0, c), (3, 3, 0, c), (4, 1, 0, c), (1, 0, 3, c), (4, 4, 1, c)]
    frames = []
    for level in range(1, len(LEVEL_TREES) + 1):
        sc.comment(f"lower sums in addition level {level}")
        for first, second, last, item in cases:
            message = level_message(item, first, level, second, last, rng)
            frames.append(feed.frame(0, [message], idle=FRAME_GAP))
    sc.send(frames)
    close(sc, [a, c], partitions=(0,))


# -----------------------------------------------------------------------------
# Retire, then a swap while the retired slot still has evaluations in flight
# -----------------------------------------------------------------------------

@test
def test_retire_swap_in_flight(sc):
    """The first evaluation of a packet retires its slot, and an ACTIVATE written later in
    the packet swaps to a verified slot at the first beat of the next packet, which
    follows at once. The packet's last evaluating message ends the packet, so its
    evaluation meets the swap, after which the retired slot is inactive and no longer
    RETIRED but still unverified. It must be suppressed, and the next packet must signal
    from the new slot. The word is found early in the issue, before the next evaluation
    of the packet starts."""
    rng = random.Random(426)
    a, b, feed = retire_bring_up(sc, rng, 3400, 50)

    for round_index, (tree, kind, beat) in enumerate([(0, "leaf", 12), (3, "node", 60),
                                                      (64, "leaf", 110)], start=1):
        slot = 1 - sc.engine.active_slot
        leaf = kind == "leaf"
        word = (tree, 63, True) if leaf else (tree, 62, False)
        sc.comment(f"round {round_index}: {kind} word of tree {tree} uncorrectable in slot "
                   f"{slot}, ACTIVATE after beat {beat}")
        sc.idle(500)
        bad_slot(sc, slot, branch_image(tree, round_index), word, leaf)
        sc.activate()
        sc.send([feed.frame(0, [pf.status(b, rng)])])
        sc.wait_records()
        sc.idle(300)
        sc.load_model(1 - slot, branch_image(64 + round_index, round_index + 4))
        sc.verify(True)

        messages = [probe(a, rng, RIGHT_VALUE)]
        for _ in range(5):
            messages += [pf.status(b, rng) for _ in range(11)] + [probe(a, rng, LEFT_VALUE)]
        retiring = feed.frame(0, messages)
        after = feed.frame(0, [probe(a, rng, LEFT_VALUE), pf.status(b, rng)], mode=MODE_BURST)
        sc.send([retiring], wait=False)
        sc.wait_beat(retiring, beat)
        sc.activate()
        sc.spacing = False
        sc.send([after])
        sc.spacing = True
        sc.wait_records()
        sc.idle(300)
        sc.read(regs.MODEL_STATUS, f"MODEL_STATUS after round {round_index}",
                mask=RETIRE_STATUS)
        check_ecc(sc, f"round {round_index}")
        check_irq(sc, f"round {round_index}")
        drain_faults(sc, f"round {round_index}")
        sc.write(regs.IRQ_STATUS, regs.IRQ_RETIRED)
    finish(sc, [a, b])
