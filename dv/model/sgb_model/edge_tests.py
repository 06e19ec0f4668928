# =============================================================================
# edge_tests.py : top-level tests at value, table and size limits
# =============================================================================

import random

from . import fp
from . import profile as pf
from . import regs
from .engine import ModelImage, KIND_FP32, KIND_SIGNED, KIND_SYMBOL, KIND_UNSIGNED
from .error_tests import (check_disarmed, check_ecc, check_irq, drain_faults, finish,
                          host_read_result, inject, start)
from .frames import MODE_BURST, MODE_FLOOD, MODE_LINE, Message, build_frame, packet_payload
from .scenario import SINK_RANDOM, SINK_READY, SINK_STALLED
from .tests import ALWAYS_HIGH, NEVER, close, same_partition, test, thresholds

IRQ_ERRORS = regs.IRQ_FAULT | regs.IRQ_OVERFLOW | regs.IRQ_GAP | regs.IRQ_RETIRED
FULL = 0xFFFFFFFF

# -----------------------------------------------------------------------------
# Rank trees
# -----------------------------------------------------------------------------

# Trees spread over every lane and issue slot of both configurations
RANK_TREES = [0, 1, 2, 3, 5, 10, 31, 60, 64, 77, 90, 101, 115, 124, 126, 127]

NEG_QNAN = 0xFFC00000
POS_SNAN = 0x7F800001
NEG_SNAN = 0xFFA00000
MIN_SUBNORMAL = 0x00000001
MAX_SUBNORMAL = 0x007FFFFF
MIN_NORMAL = 0x00800000

EDGE_VALUES = [
    fp.POS_ZERO, fp.NEG_ZERO, fp.POS_INF, fp.NEG_INF, fp.QNAN, NEG_QNAN, 0x7FC12345,
    0x7FFFFFFF, 0xFFFFFFFF, POS_SNAN, NEG_SNAN, 0x7FBFFFFF, MIN_SUBNORMAL, 0x80000001,
    0x00000002, MAX_SUBNORMAL, 0x807FFFFF, MIN_NORMAL, 0x80800000, 0x00800001, fp.MAX_NORMAL,
    0xFF7FFFFF, 0x7F7FFFFE, fp.from_float(1.0), fp.from_float(-1.0), 0x3F800001, 0x3F7FFFFF,
    fp.from_float(1.5), fp.from_float(-1.5), fp.from_float(2.0), fp.from_float(100.0),
    fp.from_float(1e30), fp.from_float(-1e30), fp.from_float(1e-30), fp.from_float(-1e-30),
]


def from_key(key):
    key = max(-2**31, min(2**31 - 1, key))
    return key if key >= 0 else 0x80000000 | (-key - 1)


def rank_thresholds(seed):
    """63 distinct thresholds in total order: the edge values and random numbers of
    every exponent."""
    rng = random.Random(seed)
    values = set(EDGE_VALUES)
    while len(values) < 63:
        values.add(rng.getrandbits(1) << 31 | rng.randint(0, 254) << 23 | rng.getrandbits(23))
    return sorted(values, key=fp.total_key)


def rank_tree(image, tree, feature, thresholds, rng):
    """A search tree over the thresholds, so that a feature that is neither missing nor
    a NaN reaches the leaf whose index counts the thresholds at or below it in total
    order. Leaf k holds k + 1, so every score is an exact integer."""
    for index in range(63):
        level = (index + 1).bit_length() - 1
        position = index - (2**level - 1)
        image.threshold[tree][index] = thresholds[(2 * position + 1) * 2**(5 - level) - 1]
        image.ctrl[tree][index] = feature | rng.randint(0, 1) << 8
    for leaf in range(64):
        image.leaf[tree][leaf] = fp.from_float(float(leaf + 1))


def rank_image(features, seed):
    rng = random.Random(seed)
    image = ModelImage()
    thresholds = rank_thresholds(seed)
    for tree, feature in zip(RANK_TREES, features):
        rank_tree(image, tree, feature, thresholds, rng)
    return image


def feature_program(sc, program):
    """Replaces the whole feature program; feature 0 stays off, so the empty trees walk
    left to leaf 0 (+0)."""
    for j in range(64):
        op, a, b = program.get(j, (pf.F_OFF, 0, 0))
        sc.write(regs.feature_addr(j), regs.encode_feature(op, a, b))


def message_type(sc, msg_type, fields, updates, evaluate=1, snapshot=0, symbol=0, marker=0):
    sc.write(regs.type_addr(msg_type), regs.encode_type(1, evaluate, snapshot, symbol, marker))
    for f in range(16):
        layout = fields.get(f)
        if layout is None:
            sc.write(regs.field_addr(msg_type, f), 0)
            continue
        valid, offset, size, kind, big_endian, frac = layout
        sc.write(regs.field_addr(msg_type, f),
                 regs.encode_field(valid, offset, size == 8, kind, big_endian, frac))
    for w in range(16):
        op, source, alpha, beta = updates.get(w, (0, 0, 0, 0))
        sc.write(regs.update_addr(msg_type, w), regs.encode_update0(op, source))
        sc.write(regs.update_addr(msg_type, w) + 4, regs.encode_update1(alpha, beta))


def raw_message(msg_type, length, item, values, rng, symbol_offset=4):
    msg = Message(msg_type, length, rng.randint(0, 255))
    msg.put(symbol_offset, 4, item.symbol)
    for k, bits in enumerate(values):
        msg.put(8 + 4 * k, 4, bits)
    return msg


def raw_fields(count):
    """Field layout of raw_message: the symbol and count FP32 values."""
    fields = {0: (1, 4, 4, KIND_SYMBOL, 0, 0)}
    for f in range(1, count + 1):
        fields[f] = (1, 8 + 4 * (f - 1), 4, KIND_FP32, 0, 0)
    return fields


# -----------------------------------------------------------------------------
# Total-order compare of raw FP32 features at every tree level
# -----------------------------------------------------------------------------

T_RAW = 10
RAW_FIELDS = 14


@test
def test_edge_tree_compare_values(sc):
    """Fourteen raw FP32 fields are copied into features 1 to 14, and the sixteen rank
    trees read them, so each score counts the thresholds at or below every feature.
    Feature 15 copies an absent field, and NaN and missing features take the default
    directions, which are drawn per node."""
    rng = random.Random(501)
    items = same_partition(sc, 2)
    a, b = items
    feed = pf.Feed()
    fields = raw_fields(RAW_FIELDS)

    def tables(scenario):
        message_type(scenario, T_RAW, fields, {}, marker=RAW_FIELDS)
        feature_program(scenario, {j: (pf.F_COPY, j, 0) for j in range(1, 16)})

    image = rank_image([1 + i % 15 for i in range(16)], 501)
    pf.bring_up(sc, items, image=image, tables=tables)
    thresholds(sc, a, ALWAYS_HIGH)
    thresholds(sc, b, ALWAYS_HIGH)

    thresholds_used = rank_thresholds(501)
    values = list(thresholds_used)
    for bits in thresholds_used:
        # the neighbours in total order, one pattern below and one above
        values += [from_key(fp.total_key(bits) - 1), from_key(fp.total_key(bits) + 1)]
    values = list(dict.fromkeys(values))
    sc.comment(f"{len(values)} feature values against 63 thresholds per tree")
    order = values[:]
    frames = []
    for _ in range(2):
        rng.shuffle(order)
        for start in range(0, len(order), RAW_FIELDS):
            chunk = order[start:start + RAW_FIELDS]
            chunk += [rng.choice(EDGE_VALUES) for _ in range(RAW_FIELDS - len(chunk))]
            item = a if (start // RAW_FIELDS) % 2 else b
            lead = pf.status(b, rng, length=16 + len(frames) % 8)
            frames.append(feed.frame(0, [lead, raw_message(T_RAW, 64, item, chunk, rng)]))
    sc.send(frames)
    close(sc, items, partitions=(0,))


# -----------------------------------------------------------------------------
# FP32 edge values through every update operation and feature operation
# -----------------------------------------------------------------------------

T_FP = 11
T_FP_SNAPSHOT = 12

BF16_ONE = 0x3F80
BF16_HALF = 0x3F00
BF16_QUARTER = 0x3E80
BF16_THREE_QUARTERS = 0x3F40

# word: (op, source, alpha, beta), with NaN, infinite, signed-zero, subnormal and
# extreme BF16 coefficients
FP_UPDATES = {
    0: (pf.U["store"], 1, 0, 0),
    1: (pf.U["min"], 1, 0, 0),
    2: (pf.U["max"], 1, 0, 0),
    3: (pf.U["ewma"], 1, BF16_QUARTER, BF16_THREE_QUARTERS),
    4: (pf.U["store"], 2, 0, 0),
    5: (pf.U["min"], 2, 0, 0),
    6: (pf.U["max"], 2, 0, 0),
    7: (pf.U["ewma"], 2, 0x0001, BF16_ONE),
    8: (pf.U["ewma"], 1, BF16_ONE, 0x7FC1),
    9: (pf.U["ewma"], 3, 0x7F80, 0xFF80),
    10: (pf.U["ewma"], 3, 0x8000, 0x7F00),
    11: (pf.U["min"], 3, 0, 0),
    12: (pf.U["max"], 4, 0, 0),
    13: (pf.U["ewma"], 4, 0x0080, BF16_HALF),
    14: (pf.U["ewma"], 5, 0x7F81, BF16_ONE),
    15: (pf.U["ewma"], 6, 0xBF80, BF16_ONE),
}

BEFORE = 16
AFTER = 32

# features on the edge values; the rank trees read all but 2 and 12
FP_FEATURES = {
    1: (pf.F_COPY, AFTER + 3, 0),
    2: (pf.F_COPY, AFTER + 7, 0),
    3: (pf.F_DELTA, 1, 2),
    4: (pf.F_DELTA, 1, BEFORE + 0),
    5: (pf.F_IMB, 1, 2),
    6: (pf.F_IMB, 3, 4),
    7: (pf.F_MIN, 1, 2),
    8: (pf.F_MAX, 3, 4),
    9: (pf.F_MIN, 1, BEFORE + 1),
    10: (pf.F_MAX, 2, BEFORE + 2),
    11: (pf.F_COPY, AFTER + 9, 0),
    12: (pf.F_COPY, AFTER + 10, 0),
    13: (pf.F_COPY, AFTER + 13, 0),
    14: (pf.F_COPY, BEFORE + 3, 0),
    15: (pf.F_DELTA, 5, 6),
    16: (pf.F_IMB, 5, BEFORE + 14),
    # by rule missing: an arithmetic operation on a word after the message, and code 48
    17: (pf.F_DELTA, AFTER + 1, 1),
    18: (pf.F_COPY, 48, 0),
}

FINITE_VALUES = [fp.from_float(v) for v in (1.0, -2.5, 0.375, 100.25, -7.0, 3e-3, 6.5e4)]


@test
def test_edge_update_values(sc):
    """Special FP32 values in six raw fields through store, min, max and EWMA with
    special coefficients, in ordinary messages, snapshots and failing packets. The
    committed words are read bit for bit after every packet, and the features built on
    them reach the rank trees."""
    rng = random.Random(502)
    items = same_partition(sc, 2)
    a, b = items
    feed = pf.Feed()
    fields = raw_fields(6)

    def tables(scenario):
        message_type(scenario, T_FP, fields, FP_UPDATES, marker=6)
        message_type(scenario, T_FP_SNAPSHOT, fields, FP_UPDATES, snapshot=1, marker=6)
        feature_program(scenario, FP_FEATURES)

    # words 7 and 10 are read through HOST_READ, so their copies give way to the
    # features that are missing by rule
    image = rank_image([1, 3, 4, 5, 6, 7, 8, 9, 10, 11, 13, 14, 15, 16, 17, 18], 502)
    pf.bring_up(sc, items, image=image, tables=tables)
    thresholds(sc, a, ALWAYS_HIGH)
    thresholds(sc, b, (fp.NEG_INF, fp.POS_INF))

    def values(special_share):
        return [rng.choice(EDGE_VALUES) if rng.random() < special_share
                else rng.choice(FINITE_VALUES) for _ in range(6)]

    def fp_message(item, share, snapshot=False):
        msg_type = T_FP_SNAPSHOT if snapshot else T_FP
        return raw_message(msg_type, 32, item, values(share), rng)

    sc.comment("a snapshot of finite values, then ordinary updates with special values")
    sc.send([feed.frame(0, [fp_message(a, 0.0, snapshot=True)])])
    sc.check_state(a.symbol, "a after the first snapshot")
    for k in range(18):
        share = [0.5, 1.0, 0.3][k % 3]
        item = a if k % 4 else b
        if k % 5 == 4:
            sc.comment("a failing packet with two messages for one instrument")
            sc.send([feed.frame(0, [fp_message(item, 1.0), pf.status(b, rng),
                                    fp_message(item, 1.0)], tuser=True, advance=False)])
        elif k % 6 == 5:
            sc.comment("a snapshot of special values, stored as they are")
            sc.send([feed.frame(0, [fp_message(item, 1.0, snapshot=True),
                                    pf.status(b, rng), fp_message(item, share)])])
        else:
            sc.send([feed.frame(0, [fp_message(item, share)])])
        sc.check_state(item.symbol, f"{'a' if item is a else 'b'} after packet {k}")
    sc.comment("exact cancellation, overflow and underflow of the EWMA words")
    for first, second in [(fp.from_float(3.0), fp.from_float(3.0)),
                          (fp.MAX_NORMAL, fp.MAX_NORMAL), (MIN_NORMAL, MIN_SUBNORMAL),
                          (0x00400000, 0x80400000)]:
        sc.send([feed.frame(0, [raw_message(T_FP, 32, a, [first] * 6, rng)])])
        sc.send([feed.frame(0, [raw_message(T_FP, 32, a, [second] * 6, rng)])])
        sc.check_state(a.symbol, "a after the pair")
    close(sc, items, partitions=(0,))


# -----------------------------------------------------------------------------
# Fixed-point conversion and field table limits
# -----------------------------------------------------------------------------

T_FIX32 = 13
T_FIX64 = 14
T_FIX64_SHORT = 15

# field: (valid, offset, size, kind, big_endian, frac); the symbol is field 15
FIX32_FIELDS = {
    15: (1, 4, 4, KIND_SYMBOL, 1, 3),
    0: (1, 8, 4, KIND_UNSIGNED, 0, 0),
    1: (1, 12, 4, KIND_UNSIGNED, 1, 0),
    2: (1, 16, 4, KIND_SIGNED, 0, 0),
    3: (1, 20, 4, KIND_SIGNED, 1, 31),
    4: (1, 24, 4, KIND_UNSIGNED, 0, 32),
    5: (1, 28, 4, KIND_SIGNED, 0, 63),
    6: (1, 32, 4, KIND_SYMBOL, 0, 0),
    7: (1, 36, 4, KIND_UNSIGNED, 0, 1),
    8: (1, 40, 4, KIND_SIGNED, 0, 1),
    9: (1, 44, 4, KIND_UNSIGNED, 1, 24),
    10: (1, 48, 4, KIND_SIGNED, 1, 8),
    11: (1, 52, 4, KIND_UNSIGNED, 0, 63),
    12: (1, 56, 4, KIND_SIGNED, 0, 16),
    13: (1, 60, 4, KIND_SYMBOL, 1, 40),
}
FIX32_UPDATES = {w: (pf.U["store"], w, 0, 0) for w in range(14)}
FIX32_UPDATES[14] = (pf.U["store"], 15, 0, 0)
FIX32_UPDATES[15] = (pf.U["ewma"], 0, BF16_HALF, BF16_HALF)

FIX64_FIELDS = {
    0: (1, 4, 4, KIND_SYMBOL, 0, 0),
    1: (1, 8, 8, KIND_UNSIGNED, 0, 0),
    2: (1, 16, 8, KIND_UNSIGNED, 1, 63),
    3: (1, 24, 8, KIND_SIGNED, 0, 0),
    4: (1, 32, 8, KIND_SIGNED, 0, 63),
    5: (1, 40, 8, KIND_SIGNED, 1, 32),
    6: (1, 48, 8, KIND_UNSIGNED, 0, 16),
    7: (1, 56, 8, KIND_SIGNED, 1, 1),
    # not usable: raw FP32 and symbol kinds of 8 bytes, an offset below 4, no VALID
    8: (1, 8, 8, KIND_FP32, 0, 0),
    9: (1, 2, 4, KIND_UNSIGNED, 0, 0),
    10: (1, 12, 4, KIND_UNSIGNED, 0, 0),
    11: (1, 60, 4, KIND_SIGNED, 0, 0),
    12: (0, 20, 4, KIND_UNSIGNED, 0, 0),
    13: (1, 28, 8, KIND_SYMBOL, 0, 0),
    # raw FP32 in big-endian order, FRAC ignored
    14: (1, 60, 4, KIND_FP32, 1, 17),
}
FIX64_UPDATES = {w: (pf.U["store"], w + 1, 0, 0) for w in range(13)}
FIX64_UPDATES[11] = (pf.U["store"], 14, 0, 0)
FIX64_UPDATES[13] = (pf.U["max"], 4, 0, 0)
FIX64_UPDATES[14] = (pf.U["min"], 3, 0, 0)
FIX64_UPDATES[15] = (pf.U["ewma"], 6, BF16_HALF, BF16_HALF)

CORNERS_32 = [0, 1, 2, 3, 0x7FFFFFFF, 0x80000000, 0x80000001, 0xFFFFFFFF, 0xFFFFFFFE,
              0x01000001, 0x01000003, 0x01000002, 0x00FFFFFF, 0x02000005, 0x0200000A,
              0xFFFFFF7F, 0xFF000001, 0x7FFFFFBF, 0x7FFFFFC0, 0x00000080]
CORNERS_64 = [0, 1, 2**64 - 1, 2**63, 2**63 - 1, 2**63 + 1, (2**24 + 1) << 39,
              (2**24 + 3) << 39, (2**24 + 1) << 40 | 1, 2**64 - 2**39, 2**64 - 2**40 + 1,
              0x0000000100000001, 0xFFFFFFFF00000000, 0x8000008000000000,
              0x7FFFFF8000000000, 0x7FFFFFBFFFFFFFFF, 0x0000000001000001]


@test
def test_edge_fixed_point_fields(sc):
    """32- and 64-bit fixed-point fields of both kinds and byte orders, FRAC from 0 to
    63, rounding ties, the extremes of every range, a symbol field with FRAC 3 read as
    field 15, fields that are not usable, and a short handover point that leaves the
    later fields absent, with the messages starting in every byte lane. Each field is
    stored into a state word, read bit for bit."""
    rng = random.Random(503)
    items = same_partition(sc, 2)
    a, b = items
    feed = pf.Feed()

    def tables(scenario):
        message_type(scenario, T_FIX32, FIX32_FIELDS, FIX32_UPDATES, symbol=15, marker=13)
        message_type(scenario, T_FIX64, FIX64_FIELDS, FIX64_UPDATES, marker=7)
        message_type(scenario, T_FIX64_SHORT, FIX64_FIELDS, FIX64_UPDATES, marker=2)

    pf.bring_up(sc, items, tables=tables)
    thresholds(sc, a, ALWAYS_HIGH)
    thresholds(sc, b, ALWAYS_HIGH)

    def fix32(item):
        msg = Message(T_FIX32, 64, rng.randint(0, 255))
        msg.put(4, 4, item.symbol, big_endian=True)
        for f in range(14):
            value = rng.choice(CORNERS_32) if rng.random() < 0.7 else rng.getrandbits(32)
            msg.put(8 + 4 * f, 4, value, big_endian=bool(FIX32_FIELDS[f][4]))
        return msg

    def fix64(item, msg_type=T_FIX64):
        msg = Message(msg_type, 64, rng.randint(0, 255))
        msg.put(4, 4, item.symbol)
        for f in range(1, 8):
            value = rng.choice(CORNERS_64) if rng.random() < 0.7 else rng.getrandbits(64)
            msg.put(8 * f, 8, value, big_endian=bool(FIX64_FIELDS[f][4]))
        return msg

    for k in range(24):
        item = a if k % 2 else b
        label = "a" if k % 2 else "b"
        if k % 3 == 0:
            messages = [fix32(item)]
        elif k % 3 == 1:
            messages = [fix64(item)]
        else:
            messages = [fix64(item), fix64(item, T_FIX64_SHORT)]
        # a leading message of 16 to 23 bytes moves the fields through every byte lane
        lead = pf.status(a if item is b else b, rng, length=16 + k % 8)
        sc.send([feed.frame(0, [lead] + messages)])
        sc.check_state(item.symbol, f"{label} after packet {k}")
    close(sc, items, partitions=(0,))


# -----------------------------------------------------------------------------
# Symbol table rewrites beside traffic
# -----------------------------------------------------------------------------


@test
def test_edge_symbol_remap_traffic(sc):
    """A second symbol aliases the slot of a, a is moved to another slot while failing
    packets that name it are in flight, and later to another partition after a gap
    there. The packets in flight never signal and never commit, so their outcome does
    not depend on the entry that each lookup sees. Packets that start after the write
    response must see the new entry."""
    rng = random.Random(504)
    items = pf.instruments(6, sc.instruments)
    a, b = items[0], items[3]
    c = items[1]
    alias = pf.Instrument(9000, a.slot, 0)
    moved = pf.Instrument(a.symbol, sc.instruments - 1, 0)
    feed = pf.Feed()
    sc.write(regs.IRQ_ENABLE, IRQ_ERRORS)
    pf.bring_up(sc, items)
    pf.map_symbol(sc, alias.symbol, alias.slot, 0)
    thresholds(sc, a, ALWAYS_HIGH)
    thresholds(sc, c, ALWAYS_HIGH)

    sc.comment("two symbols of one slot in one packet")
    spacer = [pf.status(b, rng) for _ in range(4)]
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.quote(alias, rng), pf.status(alias, rng)]
                        + spacer + [pf.trade(a, rng), pf.quote(b, rng)] + spacer
                        + [pf.quote(alias, rng)])])
    sc.check_state(a.symbol, "a after the aliased packet")
    sc.check_state(alias.symbol, "alias after the aliased packet", settle=0)

    sc.comment("a moved to the last slot while failing packets that name it are in flight")
    thresholds(sc, a, NEVER)
    thresholds(sc, moved, NEVER)
    frames = [feed.frame(0, [pf.status(b, rng), pf.status(b, rng), pf.quote(a, rng),
                             pf.status(b, rng), pf.status(b, rng)], tuser=True, advance=False)
              for _ in range(10)]
    batch = sc.send(frames, wait=False)
    sc.wait_beat(frames[4], 2)
    pf.map_symbol(sc, a.symbol, moved.slot, 0)
    sc.read(regs.SYMBOL_ENTRY, "SYMBOL_ENTRY of a after the move")
    sc.wait_sent(batch)
    sc.wait_records()
    thresholds(sc, moved, ALWAYS_HIGH)
    sc.comment("the next packets use the last slot, and the alias keeps the old one")
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.quote(alias, rng), pf.trade(a, rng)]),
             feed.frame(0, [pf.quote(a, rng)])])
    sc.check_state(a.symbol, "a in the last slot")
    sc.check_state(alias.symbol, "alias in the old slot", settle=0)

    sc.comment("the alias invalidated between packets, with slot bits left in the entry")
    sc.write(regs.SYMBOL_INDEX, alias.symbol)
    sc.write(regs.SYMBOL_ENTRY, regs.encode_symbol(False, sc.instruments + 3, 9),
             expect=regs.OKAY)
    sc.read(regs.SYMBOL_ENTRY, "SYMBOL_ENTRY of the invalidated alias")
    sc.send([feed.frame(0, [pf.quote(alias, rng), pf.quote(a, rng)])])

    sc.comment("a gap on partition 1, then a moved to partition 1: its slot is stale there")
    feed.next[1] += 6
    sc.send([feed.frame(1, [pf.quote(c, rng)])])
    pf.map_symbol(sc, a.symbol, moved.slot, 1)
    moved.partition = 1
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.quote(b, rng)]),
             feed.frame(1, [pf.quote(a, rng), pf.trade(a, rng), pf.quote(c, rng)])])
    sc.check_state(a.symbol, "a stale in partition 1")
    sc.comment("a host clear takes the epoch of partition 1, then a snapshot in a packet")
    sc.host_clear(a.symbol, settle=0)
    sc.send([feed.frame(1, [pf.quote(a, rng), pf.snapshot(a, rng), pf.quote(a, rng)])])
    sc.check_state(a.symbol, "a after the clear in partition 1")
    sc.comment("the last symbol of the table mapped to the last slot, then symbol 16384")
    last = pf.Instrument(16383, sc.instruments - 2, 1)
    pf.map_symbol(sc, last.symbol, last.slot, 1)
    thresholds(sc, last, ALWAYS_HIGH)
    huge = pf.Instrument(16384 + last.symbol, 0, 1)
    sc.send([feed.frame(1, [pf.quote(last, rng), pf.quote(huge, rng), pf.quote(last, rng)])])
    sc.wait_records()
    sc.set_enable(False)
    sc.check_counters()
    sc.check_sequence((0, 1))
    drain_faults(sc, "end")
    for item in (a, alias, b, c, last):
        sc.check_state(item.symbol, f"state of symbol {item.symbol}", settle=0)
    sc.finish()


# -----------------------------------------------------------------------------
# Sequence gaps on every partition under output backpressure
# -----------------------------------------------------------------------------


@test
def test_edge_gaps_all_partitions(sc):
    """One instrument in each of the 16 partitions. Rounds of interleaved packets give
    every partition an in-order packet, a gap, a restart, a whole or partial duplicate,
    a failing gapped packet or a gapped heartbeat, while the sink takes records at
    random. The sequence state of all partitions and the GAP entries are compared after
    every round."""
    rng = random.Random(505)
    items = []
    for p in range(16):
        item = pf.Instrument(2000 + 101 * p, (p * 37 + 11) % sc.instruments, p)
        item.upper, item.lower = 0.2, -0.2
        items.append(item)
    feed = pf.Feed()
    sc.write(regs.IRQ_ENABLE, IRQ_ERRORS)
    pf.bring_up(sc, [])
    for item in items:
        pf.map_symbol(sc, item.symbol, item.slot, item.partition)
        thresholds(sc, item, ALWAYS_HIGH if item.partition % 2 else NEVER)
    feed.next[15] = 2**64 - 3
    sc.sink(SINK_RANDOM, 50, 505)
    sc.comment("first packet of every partition")
    sc.send([feed.frame(item.partition, [pf.quote(item, rng)]) for item in items])

    def packet(item, kind):
        p = item.partition
        if kind == "in order":
            return feed.frame(p, [pf.quote(item, rng), pf.status(item, rng)])
        if kind == "gap":
            feed.next[p] += rng.choice([1, 2, 1000, 2**40])
            return feed.frame(p, [pf.quote(item, rng), pf.snapshot(item, rng),
                                  pf.quote(item, rng)])
        if kind == "restart":
            return feed.frame(p, [pf.quote(item, rng)], sequence=rng.getrandbits(64),
                              reset=True)
        if kind == "duplicate":
            return feed.frame(p, [pf.quote(item, rng)], sequence=feed.next[p] - 1,
                              advance=False)
        if kind == "partial duplicate":
            frame = feed.frame(p, [pf.quote(item, rng), pf.quote(item, rng),
                                   pf.status(item, rng)], sequence=feed.next[p] - 1,
                               advance=False)
            feed.next[p] += 2
            return frame
        if kind == "failing gap":
            return feed.frame(p, [pf.snapshot(item, rng), pf.quote(item, rng)],
                              sequence=feed.next[p] + 3, tuser=True, advance=False)
        if kind == "gapped heartbeat":
            feed.next[p] += 5
            return feed.frame(p, [])
        if kind == "mismatch":
            other = items[(p + 1) % 16]
            return feed.frame(p, [pf.quote(other, rng), pf.quote(item, rng)])
        raise ValueError(kind)

    kinds = ["in order", "gap", "restart", "duplicate", "partial duplicate", "failing gap",
             "gapped heartbeat", "mismatch"]
    for round_ in range(4):
        sc.comment(f"round {round_}")
        frames = []
        for item in rng.sample(items, 16):
            frames.append(packet(item, kinds[(item.partition + round_ * 3) % len(kinds)]))
        for item in rng.sample(items, 8):
            frames.append(packet(item, "in order"))
        sc.send(frames)
        sc.wait_records()
        sc.check_sequence(range(16))
        sc.read(regs.IRQ_STATUS, f"IRQ_STATUS after round {round_}", mask=IRQ_ERRORS)
        drain_faults(sc, f"round {round_}")
        sc.write(regs.IRQ_STATUS, regs.IRQ_GAP)
    sc.sink(SINK_READY)
    sc.wait_records()
    sc.set_enable(False)
    sc.check_counters()
    sc.check_sequence(range(16))
    for item in items:
        sc.check_state(item.symbol, f"state of partition {item.partition}", settle=0)
    sc.finish()


# -----------------------------------------------------------------------------
# Host accesses back to back beside line-rate traffic
# -----------------------------------------------------------------------------


def sparse_quotes(evaluating, other, rng, count):
    messages = []
    for _ in range(count):
        messages.append(pf.quote(evaluating, rng))
        messages += [pf.status(other, rng) for _ in range(6)]
    return messages


@test
def test_edge_host_ops_line_rate(sc):
    """Register, table, model and state accesses from the host, one after the other
    with no idle cycle, while full frames arrive at line rate and records leave. Every
    access reads or writes something that the traffic does not touch, so each value is
    fixed. The model READs of the active slot wait for free bank cycles."""
    rng = random.Random(506)
    items = pf.instruments(6, sc.instruments)
    a, b = items[0], items[3]
    c, d = items[1], items[2]
    feed = pf.Feed()
    image = pf.bring_up(sc, items)
    thresholds(sc, a, ALWAYS_HIGH)
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.quote(c, rng)]),
             feed.frame(2, [pf.quote(d, rng)])])
    sc.check_state(c.symbol, "c before the traffic")
    active = sc.engine.active_slot

    def burst(round_):
        sc.comment(f"host burst {round_}")
        for k in range(6):
            sc.read(regs.ID, "ID during traffic")
            sc.write(regs.COMMAND_ARG, rng.getrandbits(32))
            sc.read(regs.COMMAND_ARG, "COMMAND_ARG during traffic")
            tree, index = rng.choice([(0, rng.randint(0, 62)), (1, rng.randint(0, 62)),
                                      (rng.randint(0, 127), 0)])
            sc.write(regs.MODEL_ADDR, regs.encode_model_addr(active, tree, index, False))
            sc.model_command(regs.MCMD_READ)
            sc.read(regs.MODEL_DATA0, f"MODEL_DATA0 of node {index} of tree {tree}")
            sc.read(regs.MODEL_DATA1, f"MODEL_DATA1 of node {index} of tree {tree}")
            leaf = rng.randint(0, 63)
            sc.write(regs.MODEL_ADDR, regs.encode_model_addr(active, 1, leaf, True))
            sc.model_command(regs.MCMD_READ)
            sc.read(regs.MODEL_DATA0, f"MODEL_DATA0 of leaf {leaf} of tree 1")
            sc.read(regs.type_addr(pf.T_QUOTE), "TYPE of quotes")
            sc.read(regs.field_addr(pf.T_TRADE, k % 5), "FIELD of trades")
            sc.read(regs.update_addr(pf.T_QUOTE, 2), "UPDATE_OP of quotes")
            sc.read(regs.update_addr(pf.T_QUOTE, 2) + 4, "UPDATE_COEF of quotes")
            sc.read(regs.feature_addr(4 + k), "FEATURE during traffic")
            sc.read(regs.filter_port(1), "FILTER_PORT[1]")
            sc.read(regs.sequence_addr(2, 0), "EXPECTED_LO[2]")
            sc.read(regs.sequence_addr(1, 8), "EPOCH[1]")
            sc.write(regs.THR_UPPER, fp.from_float(0.25 * k))
            sc.write(regs.THR_LOWER, fp.from_float(-0.25 * k))
            sc.write(regs.THR_INSTR, d.slot)
            sc.write(regs.THR_INSTR, c.slot | 1 << 31)
            sc.read(regs.THR_READ_UPPER, "THR_READ_UPPER of c")
            sc.write(regs.SYMBOL_INDEX, 7000 + k)
            sc.write(regs.SYMBOL_ENTRY, regs.encode_symbol(True, 200 % sc.instruments, 3))
            sc.read(regs.SYMBOL_ENTRY, "SYMBOL_ENTRY of an idle symbol")
            sc.write(regs.IRQ_ENABLE, k)
            sc.read(regs.IRQ_ENABLE, "IRQ_ENABLE during traffic")
            sc.write(regs.MODEL_CRC, rng.getrandbits(32))
            sc.read(regs.MODEL_CRC, "MODEL_CRC during traffic")
            sc.write(regs.FEATURE_BASE, 1, expect=regs.SLVERR)
            sc.read(0x0500, "hole during traffic", mask=0, resp=regs.DECERR)
        sc.check_state(c.symbol, "c read during traffic", settle=0)
        sc.host_clear(d.symbol, settle=0)
        sc.check_state(d.symbol, "d cleared during traffic", settle=0)

    for round_ in range(3):
        frames = [feed.frame(0, sparse_quotes(a, b, rng, 6)) for _ in range(4)]
        frames[0].idle += 500
        batch = sc.send(frames, wait=False)
        sc.wait_beat(frames[0], 4)
        burst(round_)
        sc.wait_sent(batch)
        sc.wait_records()
    sc.write(regs.IRQ_ENABLE, 0)
    sc.idle(1000)
    sc.send([feed.frame(2, [pf.quote(d, rng)]), feed.frame(1, [pf.quote(c, rng)])])
    close(sc, items)


# -----------------------------------------------------------------------------
# Errors in several arrays found by one packet
# -----------------------------------------------------------------------------


@test
def test_edge_errors_one_packet(sc):
    """Scrub stopped. Correctable and uncorrectable words are placed in the THRESHOLD,
    SYMBOL and STATE arrays of six instruments and in the next ingress buffer beat, and
    one failing packet finds them all, each evaluating message 128 bytes after the one
    before. A good packet follows, and the rewritten words are read back."""
    rng = random.Random(507)
    items = same_partition(sc, 7)
    a, b, c, d, e, f, g = items
    feed = pf.Feed()
    sc.write(regs.SCRUB_INTERVAL, 0)
    sc.write(regs.IRQ_ENABLE, IRQ_ERRORS)
    pf.bring_up(sc, items)
    for item in items:
        thresholds(sc, item, ALWAYS_HIGH)
    sc.send([feed.frame(0, [pf.quote(item, rng) for item in (e, f)])])
    sc.wait_records()
    sc.set_enable(False)

    def arm(array, double, bit_a, bit_b=0):
        sc.write(regs.ECC_INJECT, regs.encode_inject(array, bit_a, bit_b, double))

    sc.comment("threshold pairs of a (one bit) and c (two bits)")
    arm(regs.ARR_THRESHOLD, False, 7)
    thresholds(sc, a, ALWAYS_HIGH)
    arm(regs.ARR_THRESHOLD, True, 3, 9)
    thresholds(sc, c, ALWAYS_HIGH)
    sc.comment("symbol entries of b (one bit) and d (two bits)")
    arm(regs.ARR_SYMBOL, False, 2)
    pf.map_symbol(sc, b.symbol, b.slot, b.partition)
    arm(regs.ARR_SYMBOL, True, 1, 5)
    pf.map_symbol(sc, d.symbol, d.slot, d.partition)
    sc.comment("state rows of e (one bit) and f (two bits), written by host clears")
    arm(regs.ARR_STATE, False, 1)
    sc.host_clear(e.symbol, settle=0)
    arm(regs.ARR_STATE, True, 2, 7)
    sc.host_clear(f.symbol, settle=0)
    sc.read(regs.ECC_INJECT, "ECC_INJECT.ARM after the clears", mask=1)
    sc.set_enable(True)

    sc.comment("one failing packet finds every word, the first beat with one flipped bit")
    messages = []
    for item in (a, b, c, d, e, f):
        messages.append(pf.quote(item, rng))
        messages += [pf.status(g, rng) for _ in range(6)]
    arm(regs.ARR_INGRESS_BUF, False, 48)
    sc.send([feed.frame(0, messages, tuser=True, advance=False)])
    sc.wait_records()
    sc.read(regs.ECC_INJECT, "ECC_INJECT.ARM after the packet", mask=1)
    sc.idle(500)
    sc.comment("a good packet reads the corrected and rewritten words")
    messages = []
    for item in (a, b, c, d, e, f):
        messages.append(pf.quote(item, rng))
        messages += [pf.status(g, rng) for _ in range(6)]
    sc.send([feed.frame(0, messages)])
    sc.wait_records()
    for item, name in ((a, "a"), (c, "c")):
        sc.write(regs.THR_INSTR, item.slot | 1 << 31)
        sc.read(regs.THR_READ_UPPER, f"THR_READ_UPPER of {name}")
        sc.read(regs.THR_READ_LOWER, f"THR_READ_LOWER of {name}")
    for item, name in ((b, "b"), (d, "d")):
        sc.write(regs.SYMBOL_INDEX, item.symbol)
        sc.read(regs.SYMBOL_ENTRY, f"SYMBOL_ENTRY of {name}")
    sc.set_enable(False)
    sc.check_counters()
    sc.check_sequence((0,))
    for array in range(16):
        sc.read(regs.ecc_corrected_addr(array), f"end ECC_CORRECTED[{array}]")
        sc.read(regs.ecc_uncorrectable_addr(array), f"end ECC_UNCORRECTABLE[{array}]")
    sc.read(regs.IRQ_STATUS, "end IRQ_STATUS", mask=IRQ_ERRORS)
    sc.irq_pin("end irq_o")
    # the beat position in the ingress buffer is not specified
    drain_faults(sc, "end", masks={(regs.F_ECC_CORRECTED, regs.ARR_INGRESS_BUF):
                                   (0x0000FFFF, 0xFFFFFFFF)})
    for item in items:
        sc.check_state(item.symbol, f"state of symbol {item.symbol}", settle=0)
    sc.finish()


# -----------------------------------------------------------------------------
# Reduction order and score flags
# -----------------------------------------------------------------------------

ROOT_SPECIALS = {3: (11, fp.MAX_NORMAL), 7: (11, fp.MAX_NORMAL), 64: (12, fp.POS_INF),
                 65: (13, fp.NEG_INF), 100: (14, 0x7FC12345), 127: (14, POS_SNAN)}
# fields of the special trees that go right, one set per message in turn
SPECIAL_CASES = [(), (11,), (), (12,), (), (13,), (), (12, 13), (), (14,), (), (11, 13)]


def wide_value(rng):
    choice = rng.random()
    if choice < 0.05:
        return rng.choice([fp.POS_ZERO, fp.NEG_ZERO])
    if choice < 0.1:
        return rng.getrandbits(1) << 31 | rng.getrandbits(23)
    return rng.getrandbits(1) << 31 | rng.randint(127 - 40, 127 + 40) << 23 | rng.getrandbits(23)


def reduction_image(seed):
    """Every root compares one raw field with +0 and the lower nodes go left, so a tree
    ends at leaf 0 or leaf 32. The leaves span 80 binades, so a sum taken in any other
    order than the specified one rounds differently."""
    rng = random.Random(seed)
    image = ModelImage()
    for tree in range(128):
        feature, right = ROOT_SPECIALS.get(tree, (1 + tree % 10, None))
        image.ctrl[tree][0] = feature | rng.randint(0, 1) << 8
        image.leaf[tree][0] = wide_value(rng)
        image.leaf[tree][32] = wide_value(rng) if right is None else right
    return image


@test
def test_edge_reduction_order(sc):
    """Scores of 128 leaves of 80 binades, chosen per message by the signs of ten raw
    fields, and four more fields that bring in the largest number twice, each infinity,
    a quiet NaN with a payload and a signalling NaN: overflow, invalid and NaN scores
    with their flags."""
    rng = random.Random(508)
    items = same_partition(sc, 2)
    a, b = items
    feed = pf.Feed()
    fields = raw_fields(RAW_FIELDS)

    def tables(scenario):
        message_type(scenario, T_RAW, fields, {}, marker=RAW_FIELDS)
        feature_program(scenario, {j: (pf.F_COPY, j, 0) for j in range(1, 15)})

    pf.bring_up(sc, items, image=reduction_image(508), tables=tables)
    thresholds(sc, a, ALWAYS_HIGH)
    thresholds(sc, b, (fp.NEG_INF, fp.NEG_INF))
    plus, minus = fp.from_float(1.0), fp.from_float(-1.0)
    frames = []
    for k in range(40):
        signs = [rng.choice([plus, minus, fp.POS_ZERO, fp.NEG_ZERO]) for _ in range(10)]
        specials = [plus if f in SPECIAL_CASES[k % len(SPECIAL_CASES)] else minus
                    for f in range(11, 15)]
        item = a if k % 3 else b
        frames.append(feed.frame(0, [raw_message(T_RAW, 64, item, signs + specials, rng)]))
    sc.send(frames)
    close(sc, items, partitions=(0,))


# -----------------------------------------------------------------------------
# Model swaps at dropped frames and failing packets
# -----------------------------------------------------------------------------


@test
def test_edge_swap_at_dropped_frame(sc):
    """The swap takes place at the first beat of any frame. ACTIVATE and REVERT are
    performed at frames dropped while ENABLE is 0, for the filter and as runts, around
    failing packets that hold reservations in a stalled FIFO, and an ACTIVATE of a slot
    that a write has unverified is refused. MODEL_SLOT of every signal names the slot
    of its packet."""
    rng = random.Random(509)
    items = same_partition(sc, 2)
    a, b = items
    feed = pf.Feed()
    pf.bring_up(sc, items)
    thresholds(sc, a, ALWAYS_HIGH)
    thresholds(sc, b, NEVER)
    sc.send([feed.frame(0, [pf.quote(a, rng)])])
    sc.wait_records()
    sc.idle(500)
    sc.load_model(0, pf.model_image(52))
    sc.verify(True)

    def status(label):
        sc.read(regs.MODEL_STATUS, f"MODEL_STATUS {label}",
                mask=regs.MST_ACTIVE_SLOT | regs.MST_VERIFIED0 | regs.MST_VERIFIED1
                | regs.MST_ACTIVATE_PENDING | regs.MST_ACTIVATE_REFUSED)

    sc.comment("ACTIVATE while disabled: a frame dropped as not ready performs the swap")
    sc.set_enable(False)
    sc.model_command(regs.MCMD_ACTIVATE)
    status("with the activation pending")
    sc.send([feed.frame(0, [pf.quote(a, rng)], advance=False)])
    status("after the dropped frame")
    sc.set_enable(True)
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.quote(b, rng)])])

    sc.wait_records()
    sc.idle(200)
    sc.comment("REVERT in a failing packet that holds a reservation, swap at a filter drop")
    sc.sink(SINK_STALLED)
    failing = feed.frame(0, [pf.quote(a, rng)] + [pf.status(b, rng) for _ in range(30)]
                         + [pf.quote(a, rng)], tuser=True, advance=False)
    batch = sc.send([failing], wait=False)
    sc.wait_beat(failing, 20)
    sc.model_command(regs.MCMD_REVERT)
    sc.wait_sent(batch)
    sc.send([feed.frame(0, [pf.quote(a, rng)], advance=False, dport=5999)])
    status("after the filter drop")
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.quote(a, rng)]),
             feed.frame(0, [pf.quote(a, rng)], tuser=True, advance=False)])
    sc.idle(3000)
    sc.read(regs.OUT_STATUS, "OUT_STATUS with the sink stalled")
    sc.sink(SINK_READY)
    sc.wait_records()
    sc.idle(200)

    sc.comment("ACTIVATE at a runt, then a write unverifies the slot of the next ACTIVATE")
    sc.model_command(regs.MCMD_ACTIVATE)
    sc.send([feed.frame(0, [pf.quote(a, rng)], advance=False, truncate=30)])
    status("after the runt")
    sc.send([feed.frame(0, [pf.quote(a, rng)])])
    sc.wait_records()
    sc.idle(500)
    inactive = 1 - sc.engine.active_slot
    image = sc.engine.slots[inactive].image
    sc.write(regs.MODEL_ADDR, regs.encode_model_addr(inactive, 2, 0, False))
    sc.write(regs.MODEL_DATA0, image.threshold[2][0])
    sc.write(regs.MODEL_DATA1, image.ctrl[2][0])
    sc.model_command(regs.MCMD_WRITE)
    sc.model_command(regs.MCMD_ACTIVATE)
    status("after the refused activation")
    sc.send([feed.frame(0, [pf.quote(a, rng)], advance=False, dport=5999),
             feed.frame(0, [pf.quote(a, rng), pf.quote(b, rng)])])
    status("at the end")
    close(sc, items, partitions=(0,))


# -----------------------------------------------------------------------------
# Full configuration at its limits
# -----------------------------------------------------------------------------


@test
def test_edge_full_limits(sc):
    """Full configuration: slots 0 and INSTRUMENTS - 1, symbols 0 and 16383, partition
    15, the rank trees in lanes 0 to 15 and issue slots 0 to 7, and a packet that names
    91 instruments spread over all slots."""
    rng = random.Random(510)
    last = sc.instruments - 1
    edge = [pf.Instrument(0, last, 15), pf.Instrument(16383, 0, 15),
            pf.Instrument(8191, last // 2, 15)]
    crowd = [pf.Instrument(100 + 7 * k, (k * 181 + 3) % sc.instruments, 15) for k in range(91)]
    crowd = [item for item in crowd if item.slot not in (0, last, last // 2)]
    feed = pf.Feed()
    fields = raw_fields(RAW_FIELDS)
    updates = {w: (pf.U["store"], 1 + w % RAW_FIELDS, 0, 0) for w in range(16)}

    def tables(scenario):
        message_type(scenario, T_RAW, fields, updates, marker=RAW_FIELDS)
        program = {j: (pf.F_COPY, j, 0) for j in range(1, 15)}
        program[15] = (pf.F_COPY, BEFORE + 15, 0)
        feature_program(scenario, program)

    pf.bring_up(sc, [], image=rank_image([1 + i % 15 for i in range(16)], 510), tables=tables)
    for item in edge + crowd:
        pf.map_symbol(sc, item.symbol, item.slot, item.partition)
    for item in edge:
        thresholds(sc, item, ALWAYS_HIGH)
    feed.next[15] = 2**64 - 2

    def raw(item):
        return raw_message(T_RAW, 64, item, [rng.choice(EDGE_VALUES) for _ in range(14)], rng)

    sc.comment("each edge instrument scores, with a wrap of the partition 15 sequence")
    sc.send([feed.frame(15, [raw(item)]) for item in edge for _ in range(3)])
    sc.comment("91 instruments in one packet, then their edge neighbours")
    crowd_messages = [pf.status(item, rng) for item in crowd] + [pf.status(edge[0], rng)]
    sc.send([feed.frame(15, crowd_messages[:91])])
    sc.send([feed.frame(15, [raw(edge[0]), raw(edge[1])])])
    for item in edge:
        sc.write(regs.THR_INSTR, item.slot | 1 << 31)
        sc.read(regs.THR_READ_UPPER, f"THR_READ_UPPER of slot {item.slot}")
    sc.wait_records()
    sc.set_enable(False)
    sc.check_counters()
    sc.check_sequence((15,))
    for item in edge + [crowd[0], crowd[-1]]:
        sc.check_state(item.symbol, f"state of slot {item.slot}", settle=0)
    sc.finish()


# -----------------------------------------------------------------------------
# Reserved bits of the registers and command codes
# -----------------------------------------------------------------------------


@test
def test_edge_register_fields(sc):
    """Every RW register outside the error window is written with its reserved bits
    set and must read back its defined bits only. COMMAND and MODEL_CMD codes with
    reserved bits set act on bits 7:0, and the written values are then used by
    traffic."""
    rng = random.Random(511)
    items = same_partition(sc, 2)
    a, b = items
    feed = pf.Feed()
    sc.wait_init()
    ones = 0xFFFFFFFF
    last = sc.instruments - 1

    sc.comment("global, context, model and decision registers")
    sc.write(regs.IRQ_ENABLE, ones)
    sc.read(regs.IRQ_ENABLE, "IRQ_ENABLE with reserved bits written")
    sc.write(regs.IRQ_ENABLE, 0)
    sc.write(regs.COMMAND_ARG, ones)
    sc.read(regs.COMMAND_ARG, "COMMAND_ARG")
    sc.write(regs.SYMBOL_INDEX, ones)
    sc.read(regs.SYMBOL_INDEX, "SYMBOL_INDEX with reserved bits written")
    sc.write(regs.SYMBOL_ENTRY, ones & ~(0x3FF) | last)
    sc.read(regs.SYMBOL_ENTRY, "SYMBOL_ENTRY of symbol 16383 with reserved bits written")
    sc.write(regs.MODEL_ADDR, ones)
    sc.read(regs.MODEL_ADDR, "MODEL_ADDR with reserved bits written")
    sc.write(regs.MODEL_DATA1, ones)
    sc.read(regs.MODEL_DATA1, "MODEL_DATA1 with reserved bits written")
    sc.write(regs.THR_UPPER, fp.from_float(0.1))
    sc.write(regs.THR_LOWER, fp.from_float(-0.1))
    sc.write(regs.THR_INSTR, 0x7FFFFC00 | last)
    sc.read(regs.THR_INSTR, "THR_INSTR with reserved bits written")
    sc.read(regs.THR_READ_UPPER, "THR_READ_UPPER of the last slot")
    sc.write(regs.SCRUB_INTERVAL, 0xFFFF0040)
    sc.read(regs.SCRUB_INTERVAL, "SCRUB_INTERVAL with reserved bits written")
    sc.write(regs.ECC_INJECT, ones & ~1)
    sc.read(regs.ECC_INJECT, "ECC_INJECT with reserved bits written and ARM 0")
    sc.write(regs.ECC_INJECT, 0)
    sc.write(regs.MODEL_CRC, ones)
    sc.read(regs.MODEL_CRC, "MODEL_CRC")

    sc.comment("filter, type, field, update and feature words while idle")
    sc.write(regs.filter_port(15), 0x7FFF1388)
    sc.read(regs.filter_port(15), "FILTER_PORT[15] with reserved bits written")
    for t in (0, 15):
        sc.write(regs.type_addr(t), ones & ~1)
        sc.read(regs.type_addr(t), f"TYPE[{t}] with reserved bits written")
        sc.write(regs.field_addr(t, 15), ones & ~1)
        sc.read(regs.field_addr(t, 15), f"FIELD[{t}][15] with reserved bits written")
        sc.write(regs.update_addr(t, 15), ones & ~7)
        sc.read(regs.update_addr(t, 15), f"UPDATE_OP[{t}][15] with reserved bits written")
        sc.write(regs.update_addr(t, 15) + 4, ones)
        sc.read(regs.update_addr(t, 15) + 4, f"UPDATE_COEF[{t}][15]")
    for j in (0, 63):
        sc.write(regs.feature_addr(j), ones & ~7)
        sc.read(regs.feature_addr(j), f"FEATURE[{j}] with reserved bits written")
    sc.comment("then the usual configuration over the same words")
    pf.configure(sc, items)
    for t in (0, 15):
        sc.write(regs.type_addr(t), 0)
        sc.write(regs.field_addr(t, 15), 0)
        sc.write(regs.update_addr(t, 15), 0)
        sc.write(regs.update_addr(t, 15) + 4, 0)
    sc.write(regs.feature_addr(63), 0)
    sc.write(regs.filter_port(15), 0)
    sc.write(regs.SCRUB_INTERVAL, 64)
    sc.read(regs.feature_addr(0), "FEATURE[0] of the configuration")

    sc.comment("model commands with reserved bits set")
    image = pf.model_image(53)
    sc.load_model(1, image)
    sc.write(regs.MODEL_CRC, image.crc())
    sc.write(regs.MODEL_CMD, 0xFFFFFF00 | regs.MCMD_VERIFY)
    sc.verify_wait(True)
    sc.write(regs.MODEL_CMD, 0x5A5A5A00 | regs.MCMD_ACTIVATE)
    sc.read(regs.MODEL_STATUS, "MODEL_STATUS after the activation",
            mask=regs.MST_ACTIVATE_PENDING | regs.MST_ACTIVATE_REFUSED)
    sc.write(regs.MODEL_ADDR, regs.encode_model_addr(1, 0, 5, False) | 0xFFFF8000)
    sc.write(regs.MODEL_CMD, 0x00000100 | regs.MCMD_READ)
    sc.read(regs.MODEL_DATA0, "MODEL_DATA0 read with a command of reserved bits")
    sc.write(regs.CTRL, ones)
    sc.read(regs.CTRL, "CTRL with reserved bits written")
    thresholds(sc, a, ALWAYS_HIGH)
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.quote(b, rng)])])
    sc.wait_records()
    sc.comment("state commands with reserved bits set")
    sc.write(regs.COMMAND_ARG, a.symbol)
    sc.write(regs.COMMAND, 0xABCDEF00 | regs.CMD_HOST_READ)
    sc.poll(regs.COMMAND_STATUS, 1, 0, 100000, "COMMAND_STATUS.BUSY")
    sc.read(regs.STATE_VALID, "STATE_VALID after a HOST_READ with reserved bits")
    sc.read(regs.STATE_WORD, "STATE_WORD[0] after a HOST_READ with reserved bits")
    sc.write(regs.COMMAND_ARG, b.symbol)
    sc.write(regs.COMMAND, 0xFFFFFF00 | regs.CMD_HOST_CLEAR)
    sc.poll(regs.COMMAND_STATUS, 1, 0, 100000, "COMMAND_STATUS.BUSY")
    sc.send([feed.frame(0, [pf.quote(b, rng), pf.quote(a, rng)])])
    sc.wait_records()
    sc.set_enable(False)
    sc.write(regs.COMMAND, 0x00000100 | regs.CMD_STATS_SNAPSHOT)
    sc.read(regs.counter_addr("PKT_COMMITTED"), "PKT_COMMITTED after a snapshot with "
            "reserved bits")
    close(sc, items, partitions=(0,))


# -----------------------------------------------------------------------------
# Frame, payload and sequence checks at their bounds
# -----------------------------------------------------------------------------


@test
def test_edge_frame_bounds(sc):
    """Messages skipped for the layout of their symbol or marker field, frames one byte
    either side of the runt bound with and without a VLAN tag, IPv4 total lengths 43
    and 44, messages of 16, 64 and 65 bytes, a heartbeat with bytes left over, and
    duplicates whose messages break the format: a whole duplicate is not checked, while
    a partial duplicate checks the messages it skips."""
    rng = random.Random(512)
    items = same_partition(sc, 2, partition=2)
    a, b = items
    feed = pf.Feed()
    sc.write(regs.IRQ_ENABLE, IRQ_ERRORS)
    store = {0: (pf.U["store"], 1, 0, 0)}
    layouts = [
        {0: (1, 4, 4, KIND_UNSIGNED, 0, 0), 1: (1, 8, 4, KIND_UNSIGNED, 0, 0)},
        {0: (1, 4, 4, KIND_SYMBOL, 0, 0), 1: (1, 8, 8, KIND_SYMBOL, 0, 0)},
        {0: (1, 4, 4, KIND_SYMBOL, 0, 0), 1: (0, 8, 4, KIND_UNSIGNED, 0, 0)},
        {0: (1, 4, 8, KIND_SYMBOL, 0, 0), 1: (1, 12, 4, KIND_UNSIGNED, 0, 0)},
        {0: (1, 4, 4, KIND_SYMBOL, 0, 0), 1: (1, 3, 4, KIND_UNSIGNED, 0, 0)},
    ]

    def tables(scenario):
        for k, fields in enumerate(layouts):
            message_type(scenario, 10 + k, fields, store, marker=1)

    pf.bring_up(sc, items, tables=tables)
    thresholds(sc, a, ALWAYS_HIGH)
    sc.send([feed.frame(2, [pf.quote(a, rng), pf.quote(b, rng)])])

    sc.comment("messages skipped for their layout: symbol field not of the symbol kind, "
               "marker of 8 bytes of the symbol kind, marker not valid, symbol field of 8 "
               "bytes, marker below offset 4")
    skipped = [Message(10 + k, 16).put(4, 4, a.symbol).put(8, 4, 5) for k in range(5)]
    sc.send([feed.frame(2, skipped + [pf.quote(a, rng)])])

    sc.comment("runt bounds: 41 and 42 bytes untagged, 45 and 46 tagged")
    sc.send([feed.frame(2, [pf.quote(a, rng)], advance=False, truncate=41),
             feed.frame(2, [pf.quote(a, rng)], advance=False, truncate=42),
             feed.frame(2, [pf.quote(a, rng)], advance=False, truncate=45, vlan=3),
             feed.frame(2, [pf.quote(a, rng)], advance=False, truncate=46, vlan=3)])

    sc.comment("IPv4 total length 43 (dropped) and 44 (a heartbeat in order)")
    header = packet_payload(2, feed.next[2], [])
    sc.send([build_frame(header[:15]), build_frame(header)])

    sc.comment("messages of 16 and 64 bytes, and a LENGTH of 65")
    shortest = Message(pf.T_STATUS, 16, 0x11).put(4, 4, a.symbol)
    longest = pf.quote(a, rng, length=64)
    sc.send([feed.frame(2, [shortest, longest, pf.status(b, rng, length=64)]),
             feed.frame(2, [shortest, pf.quote(a, rng).set_length_field(65)], advance=False),
             feed.frame(2, [longest], vlan=4090)])

    sc.comment("a heartbeat with bytes after its header")
    sc.send([feed.frame(2, [], trailer=bytes(16), advance=False),
             feed.frame(2, [pf.quote(a, rng)])])

    sc.comment("duplicates whose messages break the format")
    start = feed.next[2]
    bad = pf.quote(a, rng).set_length_field(80)
    sc.send([
        feed.frame(2, [bad, pf.quote(a, rng)], sequence=start - 2, advance=False),
        feed.frame(2, [pf.quote(a, rng)], sequence=start - 1, trailer=bytes(9),
                   advance=False),
        feed.frame(2, [pf.quote(a, rng), bad, pf.quote(a, rng), pf.quote(a, rng)],
                   sequence=start - 2, advance=False),
        feed.frame(2, [pf.quote(a, rng), pf.quote(a, rng)], sequence=start - 1,
                   trailer=bytes(5), advance=False),
        feed.frame(2, [pf.quote(a, rng), pf.quote(a, rng), pf.quote(b, rng)],
                   sequence=start - 1),
    ])
    close_faults(sc, items, 2)


def close_faults(sc, items, partition):
    sc.wait_records()
    sc.set_enable(False)
    sc.check_counters()
    sc.check_sequence((partition,))
    drain_faults(sc, "end")
    sc.read(regs.IRQ_STATUS, "end IRQ_STATUS", mask=IRQ_ERRORS)
    for item in items:
        sc.check_state(item.symbol, f"state of symbol {item.symbol}", settle=0)
    sc.finish()


# -----------------------------------------------------------------------------
# Idle with records waiting, command arguments and model command refusals
# -----------------------------------------------------------------------------


@test
def test_edge_idle_and_commands(sc):
    """STATUS.IDLE must rise while records wait in the output FIFO of a stalled sink,
    and a table write is then taken. A HOST_READ or HOST_CLEAR uses the COMMAND_ARG of
    its write even when COMMAND_ARG is changed at once. Counters read the shadow of the
    last STATS_SNAPSHOT while traffic goes on. ACTIVATE, REVERT and VERIFY meet a
    pending activation and an unverified slot."""
    rng = random.Random(513)
    items = same_partition(sc, 2)
    a, b = items
    feed = pf.Feed()
    pf.bring_up(sc, items)
    thresholds(sc, a, ALWAYS_HIGH)
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.trade(b, rng)])])
    sc.wait_records()

    sc.comment("records held by a stalled sink do not hold IDLE at 0")
    sc.sink(SINK_STALLED)
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.quote(a, rng)]) for _ in range(3)])
    sc.idle(2000)
    sc.set_enable(False)
    sc.read(regs.OUT_STATUS, "OUT_STATUS while IDLE with the sink stalled")
    sc.write(regs.type_addr(12), regs.encode_type(1, 0, 0, 0, 1), expect=regs.OKAY)
    sc.write(regs.field_addr(12, 0), regs.encode_field(1, 4, False, KIND_SYMBOL, 0, 0))
    sc.write(regs.field_addr(12, 1), regs.encode_field(1, 8, False, KIND_UNSIGNED, 0, 0))
    sc.sink(SINK_READY)
    sc.wait_records()
    sc.set_enable(True)

    sc.comment("COMMAND_ARG changed at once after HOST_READ and HOST_CLEAR")
    sc.idle(1000)
    sc.write(regs.COMMAND_ARG, a.symbol)
    sc.write(regs.COMMAND, regs.CMD_HOST_READ)
    sc.write(regs.COMMAND_ARG, b.symbol)
    sc.poll(regs.COMMAND_STATUS, 1, 0, 100000, "COMMAND_STATUS.BUSY")
    sc.read(regs.STATE_VALID, "STATE_VALID of a, the argument at the write")
    sc.read(regs.STATE_WORD, "STATE_WORD[0] of a, the argument at the write")
    sc.write(regs.COMMAND_ARG, b.symbol)
    sc.write(regs.COMMAND, regs.CMD_HOST_CLEAR)
    sc.write(regs.COMMAND_ARG, a.symbol)
    sc.read(regs.COMMAND_ARG, "COMMAND_ARG changed after the clear")
    sc.poll(regs.COMMAND_STATUS, 1, 0, 100000, "COMMAND_STATUS.BUSY")
    sc.check_state(a.symbol, "a after the clear of b", settle=0)
    sc.check_state(b.symbol, "b after its clear", settle=0)

    sc.comment("counters read the shadow of the last snapshot while traffic goes on")
    sc.write(regs.COMMAND, regs.CMD_STATS_SNAPSHOT)
    sc.send([feed.frame(0, [pf.quote(a, rng), Message(12, 16).put(4, 4, b.symbol)])])
    sc.wait_records()
    sc.read(regs.counter_addr("PKT_COMMITTED"), "PKT_COMMITTED before a new snapshot",
            value=sc.engine.shadow[regs.COUNTER_ID["PKT_COMMITTED"]])
    sc.read(regs.counter_addr("SIGNALS"), "SIGNALS before a new snapshot",
            value=sc.engine.shadow[regs.COUNTER_ID["SIGNALS"]])

    sc.comment("model commands against a pending activation")
    sc.idle(500)
    sc.load_model(0, pf.model_image(54))
    sc.verify(True)
    sc.model_command(regs.MCMD_ACTIVATE)
    sc.write(regs.MODEL_CMD, regs.MCMD_VERIFY, expect=regs.SLVERR)
    sc.model_command(regs.MCMD_ACTIVATE)
    sc.model_command(regs.MCMD_REVERT)
    sc.read(regs.MODEL_STATUS, "MODEL_STATUS with one activation pending")
    sc.send([feed.frame(0, [pf.quote(a, rng)])])
    sc.read(regs.MODEL_STATUS, "MODEL_STATUS after the swap")
    sc.model_command(regs.MCMD_REVERT)
    sc.read(regs.MODEL_STATUS, "MODEL_STATUS with the revert pending")
    sc.send([feed.frame(0, [pf.quote(a, rng)])])
    sc.wait_records()
    sc.idle(500)
    sc.comment("a write unverifies the inactive slot: REVERT refused, then accepted again")
    inactive = 1 - sc.engine.active_slot
    image = sc.engine.slots[inactive].image
    sc.write(regs.MODEL_ADDR, regs.encode_model_addr(inactive, 1, 3, True))
    sc.write(regs.MODEL_DATA0, image.leaf[1][3])
    sc.model_command(regs.MCMD_WRITE)
    sc.model_command(regs.MCMD_REVERT)
    sc.read(regs.MODEL_STATUS, "MODEL_STATUS after the refused revert")
    sc.verify(True)
    sc.model_command(regs.MCMD_ACTIVATE)
    sc.read(regs.MODEL_STATUS, "MODEL_STATUS after the accepted activation")
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.quote(b, rng)])])
    close(sc, items, partitions=(0,))


# -----------------------------------------------------------------------------
# State access counts
# -----------------------------------------------------------------------------

T_NONE_OPS = 10
T_ABSENT_SOURCE = 11
T_SAME_VALUE = 12


@test
def test_edge_state_access_counts(sc):
    """STATE_READS and STATE_WRITES after every packet: a type whose update entries
    are all OP 5 to 7, one whose sources are absent, one that stores the value the word
    already holds, skipped messages, a stale instrument, a snapshot that stores nothing,
    and failing packets."""
    rng = random.Random(514)
    items = same_partition(sc, 3)
    a, b, c = items
    feed = pf.Feed()
    symbol_field = {0: (1, 4, 4, KIND_SYMBOL, 0, 0), 1: (1, 8, 4, KIND_UNSIGNED, 0, 0),
                    2: (1, 20, 4, KIND_UNSIGNED, 0, 0)}

    def tables(scenario):
        message_type(scenario, T_NONE_OPS, symbol_field,
                     {w: (5 + w % 3, 1, 0, 0) for w in range(16)}, evaluate=0, marker=1)
        message_type(scenario, T_ABSENT_SOURCE, symbol_field,
                     {0: (pf.U["store"], 2, 0, 0), 1: (pf.U["ewma"], 3, BF16_HALF, BF16_HALF),
                      2: (pf.U["max"], 2, 0, 0)}, evaluate=0, marker=1)
        message_type(scenario, T_SAME_VALUE, symbol_field,
                     {3: (pf.U["store"], 1, 0, 0)}, evaluate=0, marker=1)
        message_type(scenario, 13, symbol_field, {3: (pf.U["store"], 2, 0, 0)}, evaluate=0,
                     snapshot=1, marker=1)

    pf.bring_up(sc, items, tables=tables)
    thresholds(sc, a, ALWAYS_HIGH)

    def message(msg_type, item, value=7):
        return Message(msg_type, 16).put(4, 4, item.symbol).put(8, 4, value)

    def counts(label):
        # counts are complete once no input has arrived for 2,000 cycles
        sc.idle(2000)
        sc.write(regs.COMMAND, regs.CMD_STATS_SNAPSHOT)
        sc.read(regs.counter_addr("STATE_READS"), f"STATE_READS {label}")
        sc.read(regs.counter_addr("STATE_WRITES"), f"STATE_WRITES {label}")

    steps = [
        ("operations 5 to 7 only", [message(T_NONE_OPS, a), message(T_NONE_OPS, b)], {}),
        ("sources absent", [message(T_ABSENT_SOURCE, a), message(T_ABSENT_SOURCE, b)], {}),
        ("the same value twice", [message(T_SAME_VALUE, a, 9)], {}),
        ("the same value again", [message(T_SAME_VALUE, a, 9), message(T_NONE_OPS, a)], {}),
        ("a snapshot whose source is absent", [message(13, c)], {}),
        ("one store among skipped messages",
         [Message(14, 16), message(T_SAME_VALUE, pf.Instrument(4321, 0, 0)),
          message(T_SAME_VALUE, b, 3), message(T_SAME_VALUE, items[0], 3)], {}),
        ("a failing packet that stores and reads", [message(T_SAME_VALUE, c, 5),
                                                      pf.quote(a, rng)],
         dict(tuser=True, advance=False)),
    ]
    for label, messages, frame_args in steps:
        sc.comment(label)
        sc.send([feed.frame(0, messages, **frame_args)])
        sc.wait_records()
        counts(f"after {label}")
    sc.comment("a gap makes the instruments stale, so their stores modify nothing")
    feed.next[0] += 4
    sc.send([feed.frame(0, [message(T_SAME_VALUE, a, 1), message(T_SAME_VALUE, b, 2)])])
    counts("after the gapped packet")
    sc.send([feed.frame(0, [message(T_SAME_VALUE, a, 1), message(13, b),
                            message(T_SAME_VALUE, b, 2)])])
    counts("after a snapshot that stores nothing")
    close(sc, items, partitions=(0,))


# -----------------------------------------------------------------------------
# Interrupt sources one at a time
# -----------------------------------------------------------------------------


@test
def test_edge_interrupt_sources(sc):
    """Each interrupt source alone drives irq_o through its own IRQ_ENABLE bit: INIT_DONE
    and VERIFY_DONE are cleared by writing 1, FAULT follows the queue and ignores a
    write, GAP is set by a gapped commit, and IRQ_STATUS.OVERFLOW and
    FAULT_FLAGS.OVERFLOW are cleared one at a time."""
    rng = random.Random(515)
    items = same_partition(sc, 1)
    a = items[0]
    feed = pf.Feed()
    sc.wait_init()

    def level(label):
        sc.read(regs.IRQ_STATUS, f"IRQ_STATUS {label}")
        sc.irq_pin(f"irq_o {label}")

    level("after initialization")
    sc.write(regs.IRQ_ENABLE, regs.IRQ_INIT_DONE)
    level("with INIT_DONE enabled")
    sc.write(regs.IRQ_STATUS, 0xFFFFFFFF & ~regs.IRQ_INIT_DONE)
    level("after a write of 1 to every other bit")
    sc.write(regs.IRQ_STATUS, regs.IRQ_INIT_DONE)
    level("after INIT_DONE is cleared")

    sc.write(regs.SCRUB_INTERVAL, 0)
    pf.bring_up(sc, items)
    sc.write(regs.IRQ_ENABLE, regs.IRQ_FAULT | regs.IRQ_GAP)
    level("after the verify with VERIFY_DONE masked")
    sc.write(regs.IRQ_ENABLE, regs.IRQ_VERIFY_DONE)
    level("with VERIFY_DONE enabled")
    sc.write(regs.IRQ_STATUS, regs.IRQ_VERIFY_DONE)
    level("after VERIFY_DONE is cleared")

    sc.comment("a FORMAT fault: FAULT follows the queue")
    sc.write(regs.IRQ_ENABLE, regs.IRQ_FAULT)
    sc.send([feed.frame(0, [pf.status(a, rng)], trailer=bytes(4), advance=False)])
    sc.idle(200)
    level("with one fault queued")
    sc.write(regs.IRQ_STATUS, regs.IRQ_FAULT)
    level("after a write of 1 to FAULT")
    drain_faults(sc, "one fault")
    level("with the queue empty")

    sc.comment("a gapped commit sets GAP, after a first packet syncs the partition")
    sc.write(regs.IRQ_ENABLE, regs.IRQ_GAP)
    sc.send([feed.frame(0, [pf.status(a, rng)])])
    feed.next[0] += 3
    sc.send([feed.frame(0, [pf.status(a, rng)])])
    sc.idle(200)
    level("after the gap")
    drain_faults(sc, "gap")
    level("after the GAP entry is read")
    sc.write(regs.IRQ_STATUS, regs.IRQ_GAP)
    level("after GAP is cleared")

    sc.comment("66 FORMAT faults overflow the queue, and the two OVERFLOW bits clear apart")
    sc.write(regs.IRQ_ENABLE, regs.IRQ_OVERFLOW)
    sc.send([feed.frame(0, [pf.status(a, rng)], trailer=bytes(4), advance=False)
             for _ in range(66)])
    sc.idle(200)
    level("with the queue overflowed")
    sc.read(regs.FAULT_FLAGS, "FAULT_FLAGS with the queue overflowed")
    sc.write(regs.IRQ_STATUS, regs.IRQ_OVERFLOW)
    level("after IRQ_STATUS.OVERFLOW is cleared")
    sc.read(regs.FAULT_FLAGS, "FAULT_FLAGS after IRQ_STATUS.OVERFLOW is cleared")
    sc.send([feed.frame(0, [pf.status(a, rng)], trailer=bytes(4), advance=False)])
    sc.idle(200)
    level("after a fault dropped again")
    sc.write(regs.FAULT_FLAGS, 1)
    sc.read(regs.FAULT_FLAGS, "FAULT_FLAGS after its clear")
    level("after FAULT_FLAGS.OVERFLOW is cleared")
    drain_faults(sc, "full queue")
    sc.write(regs.IRQ_STATUS, regs.IRQ_OVERFLOW)
    sc.write(regs.IRQ_ENABLE, 0x3F)
    level("at the end with every source enabled")
    sc.send([feed.frame(0, [pf.status(a, rng)])])
    close(sc, items, partitions=(0,))


# -----------------------------------------------------------------------------
# Unused addresses, write-only and read-only registers
# -----------------------------------------------------------------------------

# unused addresses inside the global, context, model, decision and error windows
HOLES = [0x0024, 0x00FC, 0x0C08, 0x0C0C, 0x0C18, 0x0C3C, 0x0C80, 0x0CFC, 0x201C, 0x20FC,
         0x2118, 0x21FC, 0x2218, 0x221C, 0x2224, 0x223C]
READ_ONLY = [regs.ID, regs.VERSION, regs.STATUS, regs.COMMAND_STATUS, regs.STATE_VALID,
             regs.STATE_EPOCH, regs.STATE_WORD + 60, regs.MODEL_STATUS, regs.MODEL_CRC_RESULT,
             regs.OUT_STATUS, regs.THR_READ_UPPER, regs.THR_READ_LOWER, regs.FAULT_COUNT,
             regs.FAULT_LO, regs.FAULT_HI, regs.SCRUB_PASSES, regs.ecc_corrected_addr(5),
             regs.ecc_uncorrectable_addr(15), regs.SCRUB_PASSES_ARRAY + 4 * 15,
             regs.sequence_addr(15, 12), regs.counter_addr("FRAMES")]


@test
def test_edge_unused_addresses(sc):
    """Reads of write-only registers and of unused addresses inside the windows return
    OKAY and 0, and writes to them and to every kind of read-only register get SLVERR
    and change nothing, before and after traffic."""
    rng = random.Random(516)
    items = same_partition(sc, 2)
    a, b = items
    feed = pf.Feed()
    sc.wait_init()

    def sweep(label):
        sc.read(regs.COMMAND, f"COMMAND {label}")
        sc.read(regs.MODEL_CMD, f"MODEL_CMD {label}")
        for addr in HOLES:
            sc.read(addr, f"hole 0x{addr:04x} {label}")
            sc.write(addr, 0xFFFFFFFF, expect=regs.SLVERR)
        for addr in READ_ONLY:
            sc.write(addr, 0xFFFFFFFF, expect=regs.SLVERR)

    sc.comment("after initialization")
    sweep("after initialization")
    pf.bring_up(sc, items)
    thresholds(sc, a, ALWAYS_HIGH)
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.quote(b, rng)])])
    sc.wait_records()
    sc.check_state(a.symbol, "a before the sweep")
    sc.write(regs.THR_INSTR, a.slot | 1 << 31)
    sc.comment("after traffic, with a HOST_READ result and a threshold pair loaded")
    sweep("after traffic")
    sc.read(regs.STATE_VALID, "STATE_VALID after the refused writes")
    sc.read(regs.STATE_WORD + 4, "STATE_WORD[1] after the refused writes")
    sc.read(regs.THR_READ_UPPER, "THR_READ_UPPER after the refused writes")
    sc.read(regs.MODEL_STATUS, "MODEL_STATUS after the refused writes")
    sc.read(regs.CTRL, "CTRL after the refused writes")
    sc.send([feed.frame(0, [pf.quote(a, rng)])])
    close(sc, items, partitions=(0,))


# -----------------------------------------------------------------------------
# Scrub at its shortest interval beside traffic
# -----------------------------------------------------------------------------


@test
def test_edge_scrub_every_cycle(sc):
    """SCRUB_INTERVAL = 1 from before the configuration: the scrub reads every array in
    every free port cycle while the tables, the model and the thresholds are written,
    a second image is verified and activated, and traffic with failing packets, a gap,
    snapshots, host clears and reads runs. Every record and the committed state must
    be as without the scrub."""
    rng = random.Random(519)
    items = pf.instruments(6, sc.instruments)
    feed = pf.Feed()
    sc.wait_init()
    sc.write(regs.SCRUB_INTERVAL, 1)
    pf.bring_up(sc, items)
    for item in items[:3]:
        thresholds(sc, item, ALWAYS_HIGH)

    def batch(count):
        frames = []
        for k in range(count):
            item = rng.choice(items)
            kind = rng.choice(["quote", "trade", "status", "snapshot"])
            messages = [getattr(pf, kind)(item, rng)]
            messages += [pf.status(item, rng) for _ in range(rng.randint(0, 6))]
            if rng.random() < 0.2:
                frames.append(feed.frame(item.partition, messages, tuser=True, advance=False))
            else:
                frames.append(feed.frame(item.partition, messages))
        sc.send(frames)

    batch(30)
    sc.comment("a gap on partition 1, then host operations")
    feed.next[1] += 2
    batch(10)
    sc.host_clear(items[1].symbol)
    sc.check_state(items[0].symbol, "state read with the scrub at every cycle")
    sc.comment("a second image verified and activated while the scrub runs")
    sc.load_model(0, pf.model_image(55))
    sc.verify(True)
    sc.activate()
    batch(30)
    sc.write(regs.SCRUB_INTERVAL, 0)
    sc.read(regs.ecc_corrected_addr(regs.ARR_STATE), "ECC_CORRECTED[5] at the end")
    sc.read(regs.ecc_uncorrectable_addr(regs.ARR_NODE), "ECC_UNCORRECTABLE[10] at the end")
    close(sc, items)


# -----------------------------------------------------------------------------
# Handover points one beat apart
# -----------------------------------------------------------------------------

T_EARLY = 11    # symbol field is also the marker, so the handover point is byte 8
T_LATE = 12     # an 8-byte marker field that ends at message byte 32


def early_and_late_types(sc):
    message_type(sc, T_EARLY, {0: (1, 4, 4, KIND_SYMBOL, 0, 0), 1: (1, 8, 4, KIND_FP32, 0, 0)},
                 {14: (pf.U["store"], 0, 0, 0), 15: (pf.U["max"], 1, 0, 0)})
    message_type(sc, T_LATE, {0: (1, 4, 4, KIND_SYMBOL, 1, 0), 1: (1, 24, 8, KIND_SIGNED, 0, 8),
                              2: (1, 8, 8, KIND_UNSIGNED, 1, 20)},
                 {12: (pf.U["store"], 1, 0, 0), 13: (pf.U["min"], 2, 0, 0)},
                 evaluate=0, marker=1)


def early(item, rng, length=16):
    msg = Message(T_EARLY, length, rng.randint(0, 255))
    msg.put(4, 4, item.symbol)
    msg.put(8, 4, fp.from_float(rng.uniform(-5.0, 5.0)))
    return msg


def late(item, rng):
    msg = Message(T_LATE, 32, rng.randint(0, 255))
    msg.put(4, 4, item.symbol, big_endian=True)
    msg.put(8, 8, rng.getrandbits(64), big_endian=True)
    msg.put(24, 8, rng.randint(-2**40, 2**40))
    return msg


@test
def test_edge_adjacent_handovers(sc):
    """Every message whose handover point is its last byte is followed by one whose
    handover point is byte 8, so the two handover bytes are exactly 8 bytes apart and
    fall in consecutive beats. A leading 16- to 23-byte message moves the pair through
    every byte lane, at line rate and in bursts. The earlier message's last field ends
    in its last byte (4 or 8 bytes long), the later one's symbol field is both symbol and
    marker, and both are stored into state words. Only the later message of each pair
    evaluates, and the frames are spaced, so that the evaluation queue of the reduced
    tree array never fills."""
    rng = random.Random(520)
    items = same_partition(sc, 3)
    a, b, c = items
    feed = pf.Feed()

    def tables(scenario):
        early_and_late_types(scenario)
        for msg_type in (pf.T_TICK, pf.T_QUOTE, pf.T_WIDE):
            _, snapshot, symbol, marker = pf.TYPES[msg_type]
            scenario.write(regs.type_addr(msg_type),
                           regs.encode_type(1, 0, snapshot, symbol, marker))

    pf.bring_up(sc, items, tables=tables)
    for item in items:
        thresholds(sc, item, ALWAYS_HIGH)
    frames = []
    for k in range(48):
        shift, kind = k % 8, (k // 8) % 3
        second = [a, b][(k + k // 8) % 2]
        messages = [pf.status(c, rng, length=16 + shift)]
        if kind == 0:
            messages += [pf.tick(a, rng), early(second, rng), pf.quote(a, rng),
                         early(second, rng, length=24)]
        elif kind == 1:
            messages += [pf.wide(a, rng), early(second, rng), late(a, rng),
                         early(second, rng, length=40)]
        else:
            messages += [early(a, rng), pf.status(b, rng), late(b, rng),
                         early(a, rng, length=64)]
        # the idle time keeps the reduced tree array well ahead of the two evaluations
        mode = MODE_BURST if k >= 24 else MODE_LINE
        frames.append(feed.frame(0, messages, vlan=(5 if k % 3 == 2 else None), mode=mode,
                                 idle=80))
    sc.send(frames)
    close(sc, items, partitions=(0,))


@test
def test_latency_adjacent_markers(sc):
    """Group 1 (limit 56 cycles): full frames of 32-byte evaluating messages at line
    rate in which every message with its handover point at byte 32 is followed by one
    with its handover point at byte 8, so the two evaluations arrive one beat apart and
    the second waits for the issue slots of the first. Then isolated pairs."""
    rng = random.Random(156)
    items = same_partition(sc, 3)
    feed = pf.Feed()
    pf.bring_up(sc, items, tables=early_and_late_types)
    for item in items:
        thresholds(sc, item, ALWAYS_HIGH)
    sc.limits[1] = 56
    sc.comment("group 1: pairs of handover bytes one beat apart in full frames")
    frames = []
    for k in range(6):
        messages = []
        for i in range(22):
            messages += [pf.quote(items[(k + i) % 3], rng),
                         early(items[(k + i + 1) % 3], rng, length=32)]
        messages.append(pf.quote(items[k % 3], rng))
        frames.append(feed.frame(0, messages, vlan=(3 if k % 2 else None), group=1))
    sc.send(frames)
    sc.comment("group 1: isolated pairs")
    sc.send([feed.frame(0, [pf.quote(items[k % 3], rng),
                            early(items[(k + 1) % 3], rng, length=32)], idle=300, group=1)
             for k in range(12)])
    close(sc, items, partitions=(0,))


# -----------------------------------------------------------------------------
# Host writes against the write-back of a corrected word
# -----------------------------------------------------------------------------

T_LOOKUP = 13   # resolves its symbol, updates nothing and does not evaluate
SYMBOL_TRIALS = 32
THRESHOLD_TRIALS = 96
FILTER_TRIALS = 24


def arm_single(sc, array, bit):
    sc.write(regs.ECC_INJECT, regs.encode_inject(array, bit, 0, False))


@test
def test_edge_write_back_races(sc):
    """Scrub stopped. A word is written with one flipped bit, a reader finds it and
    writes the corrected old word back, and the host writes a new value to the same
    word, one cycle later in each trial. The readers are a message's symbol lookup, an
    evaluation's threshold prefetch and a frame's filter lookup. The lookup may see the
    old or the new word, and both give the same records and counts, but the word read
    back afterwards must be the new one. The lookups' ECC_CORRECTED count must lie
    strictly between 0 and the number of trials, so the sweep runs from before the read
    to after it, and the first trial whose write follows the read lands it in the cycle
    after the read, before or with the write-back. Then TYPE, FIELD, UPDATE and FEATURE
    words are raced against the scrub at SCRUB_INTERVAL 1, whose read cycles are not
    seen at the ports, so those counts are only reported."""
    rng = random.Random(521)
    items = same_partition(sc, 4)
    a, x, y, probe = items
    feed = pf.Feed()
    sc.write(regs.SCRUB_INTERVAL, 0)

    def tables(scenario):
        message_type(scenario, T_LOOKUP, {0: (1, 4, 4, KIND_SYMBOL, 0, 0)}, {}, evaluate=0)

    pf.bring_up(sc, items, tables=tables)
    thresholds(sc, a, ALWAYS_HIGH)
    sc.send([feed.frame(0, [pf.quote(a, rng)])])

    sc.comment("symbol entry remapped behind the lookup that corrects it")
    symbol = 5000
    slots = (x.slot, y.slot)
    sc.write(regs.SYMBOL_INDEX, symbol)
    for delay in range(SYMBOL_TRIALS):
        old, new = slots[delay % 2], slots[1 - delay % 2]
        arm_single(sc, regs.ARR_SYMBOL, delay % 10)
        sc.write(regs.SYMBOL_ENTRY, regs.encode_symbol(True, old, 0))
        msg = Message(T_LOOKUP, 16, rng.randint(0, 255)).put(4, 4, symbol)
        frame = feed.frame(0, [msg])
        batch = sc.send([frame], wait=False)
        # message byte 7 is frame byte 65, in beat 8
        sc.wait_beat(frame, 8)
        sc.idle(delay)
        sc.write(regs.SYMBOL_ENTRY, regs.encode_symbol(True, new, 0))
        sc.wait_sent(batch)
        sc.idle(40)
        sc.read(regs.SYMBOL_ENTRY, f"SYMBOL_ENTRY remapped {delay} cycles behind the lookup")

    sc.comment("threshold pair rewritten behind the prefetch that corrects it")
    pairs = [(0x7F7FFFFF, 0xFF7FFFFF), (fp.POS_INF, fp.NEG_INF)]
    for delay in range(THRESHOLD_TRIALS):
        old, new = pairs[delay % 2], pairs[1 - delay % 2]
        sc.write(regs.THR_UPPER, old[0])
        sc.write(regs.THR_LOWER, old[1])
        arm_single(sc, regs.ARR_THRESHOLD, delay % 10)
        sc.write(regs.THR_INSTR, probe.slot)
        frame = feed.frame(0, [pf.quote(probe, rng)])
        batch = sc.send([frame], wait=False)
        # beat 2 precedes the handover beat of the quote (11) and the prefetch after it
        sc.wait_beat(frame, 2)
        sc.idle(delay)
        sc.write(regs.THR_UPPER, new[0])
        sc.write(regs.THR_LOWER, new[1])
        sc.write(regs.THR_INSTR, probe.slot)
        sc.wait_sent(batch)
        sc.idle(150)
        sc.write(regs.THR_INSTR, probe.slot | 1 << 31)
        sc.read(regs.THR_READ_UPPER, f"THR_READ_UPPER rewritten {delay} cycles behind")
        sc.read(regs.THR_READ_LOWER, f"THR_READ_LOWER rewritten {delay} cycles behind")

    sc.comment("filter entry rewritten behind the frame lookup that corrects it")
    for delay in range(FILTER_TRIALS):
        old, new = 0x1100 + delay, 0x2200 + delay
        arm_single(sc, regs.ARR_FILTER, delay % 10)
        sc.write(regs.filter_port(5), old)
        frame = feed.frame(0, [])
        batch = sc.send([frame], wait=False)
        # the destination address and port end in beat 4
        sc.wait_beat(frame, 3)
        sc.idle(delay)
        sc.write(regs.filter_port(5), new)
        sc.wait_sent(batch)
        sc.idle(40)
        sc.read(regs.filter_port(5), f"FILTER_PORT[5] rewritten {delay} cycles behind")

    sc.comment("program table words rewritten while the scrub reads every free cycle")
    sc.set_enable(False)
    feature = sc.engine.feature_reg[63]
    words = [(regs.ARR_TYPE, regs.type_addr(14), (0x0010, 0x0020)),
             (regs.ARR_FIELD, regs.field_addr(14, 3), (0x0008, 0x0010)),
             (regs.ARR_UPDATE, regs.update_addr(14, 3), (0x0000, 0x0011)),
             (regs.ARR_FEATURE, regs.feature_addr(63), (feature, feature ^ 0x0008))]
    for delay in range(32):
        for array, addr, values in words:
            old, new = values[delay % 2], values[1 - delay % 2]
            arm_single(sc, array, delay % 10)
            sc.write(addr, old)
            sc.write(regs.SCRUB_INTERVAL, 1)
            sc.idle(delay)
            sc.write(addr, new)
            sc.write(regs.SCRUB_INTERVAL, 0)
            sc.read(addr, f"array {array} word rewritten {delay} cycles into the scrub")
    sc.set_enable(True)

    sc.comment("the remapped symbol and the rewritten pair in use")
    # the last symbol trial left the symbol on the slot of x
    moved = pf.Instrument(symbol, x.slot, 0)
    thresholds(sc, probe, ALWAYS_HIGH)
    sc.send([feed.frame(0, [pf.quote(moved, rng), pf.quote(probe, rng)])])
    sc.wait_records()
    for array, trials in ((regs.ARR_SYMBOL, SYMBOL_TRIALS),
                          (regs.ARR_THRESHOLD, THRESHOLD_TRIALS),
                          (regs.ARR_FILTER, FILTER_TRIALS)):
        sc.report(regs.ecc_corrected_addr(array), f"ECC_CORRECTED[{array}] of the races", 6,
                  bound=trials)
    for array in (regs.ARR_TYPE, regs.ARR_FIELD, regs.ARR_UPDATE, regs.ARR_FEATURE):
        sc.report(regs.ecc_corrected_addr(array), f"ECC_CORRECTED[{array}] of the scrub races")
    close(sc, items + [moved], partitions=(0,))


# -----------------------------------------------------------------------------
# Host filter writes beside the write-back of another corrected filter word
# -----------------------------------------------------------------------------

PROBE_ENTRY = 6
PROBE_DESTINATION = (0x0A060006, 7006)
WRITTEN_ENTRIES = {3: (0x0A030003, 7003), 11: (0x0A0B000B, 7011)}
FRAME_DELAYS = 32
READ_DELAYS = 12


def address_text(value):
    return ".".join(str(value >> shift & 0xFF) for shift in (24, 16, 8, 0))


def filter_word(entry, port):
    return regs.filter_port(entry) if port else regs.filter_addr(entry)


def filter_value(sc, entry, port):
    return sc.engine.filter_port[entry] if port else sc.engine.filter_addr[entry]


def filter_frame(feed, entry_value, **args):
    """A heartbeat of partition 0 to one destination, accepted or dropped as the filter
    decides."""
    address, port = entry_value
    return feed.frame(0, [], dst=address_text(address), dport=port, **args)


@test
def test_edge_filter_writes_meet(sc):
    """Scrub stopped. A filter word is stored with one flipped bit, a reader finds it and
    writes the corrected word back, and the host writes another filter word around the
    same cycle. The reader is a frame's filter lookup, and the host write follows a fixed
    beat of that frame by 0 to 31 cycles. Then the reader is a host read, and the write
    is presented together with it or held back by up to 11 cycles. The written word is an
    entry that the frame does not match, or the other word of the probe entry rewritten
    with its own value, so the frame is accepted in every order. After every attempt both
    words must read back as written, the corrected word without a second ECC event, and
    frames to the old and the new destination of the written entry must be dropped and
    accepted. The ECC counters and the ECC_CORRECTED entries are compared exactly after
    each sweep. An entry found by a frame carries the ID of that frame's packet."""
    rng = random.Random(524)
    items = same_partition(sc, 2)
    a = items[0]
    feed = pf.Feed()
    start(sc, items)
    filters = dict(WRITTEN_ENTRIES)
    filters[PROBE_ENTRY] = PROBE_DESTINATION
    for entry, (address, port) in sorted(filters.items()):
        sc.write(regs.filter_addr(entry), address)
        sc.write(regs.filter_port(entry), port | 1 << 31)
    thresholds(sc, a, ALWAYS_HIGH)
    sc.send([feed.frame(0, [pf.quote(a, rng)]), filter_frame(feed, PROBE_DESTINATION)])

    def new_value(entry, port, attempt):
        if entry == PROBE_ENTRY:
            return filter_value(sc, entry, port)
        address, base = WRITTEN_ENTRIES[entry]
        if port:
            return (base + 100 * (attempt % 2)) | 1 << 31
        return (address & 0xFFFF00FF) | (attempt + 1) << 8

    def destination(entry):
        return (sc.engine.filter_addr[entry], sc.engine.filter_port[entry] & 0xFFFF)

    def check_words(corrected, written, label):
        sc.read(filter_word(*written), f"{label} written word")
        sc.read(filter_word(*corrected), f"{label} corrected word")

    def check_destinations(entry, before, label):
        """Frames to the entry's destination before the write and after it."""
        if entry == PROBE_ENTRY:
            return
        after = destination(entry)
        sc.comment(f"{label}: {address_text(before[0])}:{before[1]} dropped, "
                   f"{address_text(after[0])}:{after[1]} accepted")
        sc.send([filter_frame(feed, before), filter_frame(feed, after)])

    def arm_probe(corrected, attempt):
        # a port word keeps its flip in the port bits, so an uncorrected word misses
        bit = attempt % 16 if corrected[1] else (attempt * 7) % 32
        arm_single(sc, regs.ARR_FILTER, bit)
        sc.write(filter_word(*corrected), filter_value(sc, *corrected))

    def frame_sweep(corrected, written, label):
        sc.comment(f"{label}, found by a frame's filter lookup")
        for delay in range(FRAME_DELAYS):
            attempt = f"{label} {delay} cycles behind beat 3"
            before = destination(written[0])
            arm_probe(corrected, delay)
            frame = filter_frame(feed, PROBE_DESTINATION)
            batch = sc.send([frame], wait=False)
            # the destination address and port end in beat 4
            sc.wait_beat(frame, 3)
            sc.idle(delay)
            sc.write(filter_word(*written), new_value(*written, delay))
            sc.wait_sent(batch)
            sc.idle(40)
            check_words(corrected, written, attempt)
            check_destinations(written[0], before, attempt)
        close_sweep(label)

    def read_sweep(corrected, written, label):
        sc.comment(f"{label}, found by a host read")
        for delay in range(READ_DELAYS):
            attempt = f"{label} write held {delay} cycles"
            before = destination(written[0])
            arm_probe(corrected, delay)
            sc.host_timing(delay, delay, 0, 0)
            sc.held_command(filter_word(*written), new_value(*written, delay))
            sc.read(filter_word(*corrected), f"{attempt} corrected word as read")
            sc.held_answer(attempt, timeout=1000)
            sc.host_timing(0, 0, 0, 0)
            sc.idle(20)
            check_words(corrected, written, attempt)
            check_destinations(written[0], before, attempt)
        close_sweep(label)

    def close_sweep(label):
        sc.idle(100)
        check_ecc(sc, label)
        check_irq(sc, label)
        drain_faults(sc, label)

    frame_sweep((PROBE_ENTRY, 0), (3, 0), "address of entry 6 corrected, address of entry 3 "
                "written")
    frame_sweep((PROBE_ENTRY, 1), (11, 1), "port of entry 6 corrected, port of entry 11 "
                "written")
    frame_sweep((PROBE_ENTRY, 0), (PROBE_ENTRY, 1), "address of entry 6 corrected, its port "
                "rewritten")
    frame_sweep((PROBE_ENTRY, 1), (PROBE_ENTRY, 0), "port of entry 6 corrected, its address "
                "rewritten")
    read_sweep((PROBE_ENTRY, 1), (3, 0), "port of entry 6 corrected, address of entry 3 "
               "written")
    read_sweep((PROBE_ENTRY, 0), (PROBE_ENTRY, 1), "address of entry 6 corrected, its port "
               "rewritten")

    sc.comment("traffic through the probe entry and the written entries")
    sc.send([feed.frame(0, [pf.quote(a, rng)], dst=address_text(PROBE_DESTINATION[0]),
                        dport=PROBE_DESTINATION[1])]
            + [filter_frame(feed, destination(entry)) for entry in sorted(WRITTEN_ENTRIES)])
    finish(sc, items)


@test
def test_edge_filter_fault_packet_id(sc):
    """Scrub stopped. A correctable FILTER word found by the filter lookup of a frame
    that the filter accepts enters ECC_CORRECTED with the PACKET_ID of that packet, for
    an address word and for a port word, and the signal and confirm records of the
    packet carry the same ID. The entry of a dropped frame carries the ID that the
    next accepted packet takes."""
    rng = random.Random(526)
    items = same_partition(sc, 2)
    a = items[0]
    feed = pf.Feed()
    start(sc, items)
    thresholds(sc, a, ALWAYS_HIGH)
    sc.send([feed.frame(0, [pf.quote(a, rng)])])
    for port in (False, True):
        label = f"{'port' if port else 'address'} word of entry 0 found by a packet"
        sc.comment(label)
        arm_single(sc, regs.ARR_FILTER, 9 if port else 20)
        sc.write(filter_word(0, port), filter_value(sc, 0, port))
        sc.send([feed.frame(0, [pf.quote(a, rng)])])
        sc.wait_records()
        check_ecc(sc, label)
        drain_faults(sc, label)
    label = "port word of entry 1 found by a dropped frame"
    sc.comment(label)
    arm_single(sc, regs.ARR_FILTER, 4)
    sc.write(filter_word(1, True), filter_value(sc, 1, True))
    sc.send([feed.frame(0, [pf.quote(a, rng)], dst="10.99.0.1", advance=False)])
    sc.idle(100)
    check_ecc(sc, label)
    drain_faults(sc, label)
    sc.send([feed.frame(0, [pf.quote(a, rng)])])
    finish(sc, items)


# -----------------------------------------------------------------------------
# Gap declarations in quick succession
# -----------------------------------------------------------------------------

GAP_SPACINGS = [0, 1, 2, 3, 4, 5, 6, 7, 8, 10, 12, 14, 16, 20, 24, 32, 48, 64]
CORRUPT_TYPE = 14
HOST_DELAYS = 40
BEHIND_DELAYS = 32


def read_faults_in_order(sc, label):
    """Every entry of the queue through FAULT_LO and FAULT_HI, in queue order. The test
    holds only entries of the message framer here, which enter in the order of their
    events."""
    count = len(sc.engine.fault_queue)
    sc.read(regs.FAULT_COUNT, f"{label} FAULT_COUNT")
    for k in range(count):
        sc.read(regs.FAULT_LO, f"{label} entry {k} FAULT_LO")
        sc.read(regs.FAULT_HI, f"{label} entry {k} FAULT_HI")
    sc.read(regs.FAULT_COUNT, f"{label} FAULT_COUNT after reading")


@test
def test_edge_gaps_back_to_back(sc):
    """Scrub stopped, one instrument in each of partitions 0 to 3, every instrument
    signaling. Short packets at one beat per cycle, 0 to 64 idle cycles apart, declare
    gaps on two or three partitions in a row: gapped packets and heartbeats, a RESET
    packet right behind a gap on the same partition, a failing gapped packet among them,
    which declares nothing, and gapped heartbeats queued behind 91 status messages. The
    in-order packets that follow must score their instruments as stale, and a snapshot
    or a host clear makes them current again. A host operation on a fourth partition is
    then written 0 to 39 cycles behind three gapped heartbeats. Next a TYPE word of an
    unused type is made uncorrectable, so every packet aborts and declares a gap, and
    the same sweeps run with in-order packets and heartbeats. After the word is
    rewritten every instrument must score as stale until its snapshot or a host clear.
    Last, an UPDATE word is made uncorrectable in each of 32 rounds, found by a status
    message behind an evaluating quote, and the heartbeats that follow declare gaps
    while the packets between them end in format errors. EPOCH of every partition, the
    counters and the GAP entries are compared after every batch, in the order of the
    packets where the Interface Specification fixes it."""
    rng = random.Random(525)
    items = []
    for p in range(4):
        item = pf.Instrument(2600 + 17 * p, (p * 41 + 9) % sc.instruments, p)
        items.append(item)
    partitions = tuple(range(4))
    feed = pf.Feed()
    start(sc, items)
    for item in items:
        thresholds(sc, item, ALWAYS_HIGH)

    def fill(group):
        """Packets that leave every instrument of the group current with valid words."""
        return [feed.frame(item.partition, [pf.quote(item, rng), pf.trade(item, rng),
                                            pf.tick(item, rng), pf.status(item, rng)])
                for item in group]

    sc.send(fill(items))

    def burst(frames, spacing, delays=None, wait=True):
        """Frames back to back at one beat per cycle, spacing idle cycles apart, or the
        idle cycles that delays gives for a frame."""
        sc.spacing = False
        for k, frame in enumerate(frames):
            frame.mode = MODE_FLOOD
            frame.idle = 300 if k == 0 else (delays or {}).get(k, spacing)
        batch = sc.send(frames, wait=wait)
        sc.spacing = True
        return batch

    def check_batch(label, ordered=True):
        sc.wait_records()
        sc.set_enable(False)
        sc.check_counters(label)
        sc.check_sequence(partitions)
        sc.read(regs.IRQ_STATUS, f"{label} IRQ_STATUS", mask=IRQ_ERRORS)
        sc.write(regs.IRQ_STATUS, regs.IRQ_GAP)
        if ordered:
            read_faults_in_order(sc, label)
        else:
            drain_faults(sc, label)
        sc.set_enable(True)

    def backlog(item):
        return feed.frame(item.partition, [pf.status(item, rng) for _ in range(91)])

    def gapped(item, messages, skip=2, **args):
        p = item.partition
        return feed.frame(p, messages, sequence=feed.next[p] + skip, **args)

    def refresh(stale, round_):
        """A snapshot for half of the stale instruments and a host clear for the others,
        each followed by a quote that shows the instrument current again."""
        for k, item in enumerate(stale):
            if (k + round_) % 2:
                sc.send([feed.frame(item.partition, [pf.snapshot(item, rng),
                                                     pf.quote(item, rng)])])
            else:
                sc.host_clear(item.symbol)
                sc.send(fill([item]))

    def host_operation_sweep(kind, declaring):
        """Three declaring heartbeats at one beat per cycle, and a host operation on the
        fourth partition written 0 to HOST_DELAYS - 1 cycles after the first one ends."""
        for delay in range(HOST_DELAYS):
            p, q, r, s = [items[(delay + k) % 4] for k in range(4)]
            code = regs.CMD_HOST_READ if delay % 2 else regs.CMD_HOST_CLEAR
            label = f"{kind} with a host operation {delay} cycles behind"
            sc.comment(label)
            frames = [declaring(item) for item in (p, q, r)]
            sc.write(regs.COMMAND_ARG, s.symbol)
            batch = burst(frames, 0, wait=False)
            sc.wait_beat(frames[0], len(frames[0].beats()) - 1)
            sc.idle(delay)
            sc.write(regs.COMMAND, code)
            sc.poll(regs.COMMAND_STATUS, 1, 0, 100000, "COMMAND_STATUS.BUSY")
            sc.wait_sent(batch)
            check_batch(label)

    sc.comment("gapped packets of different partitions in quick succession")
    for round_, spacing in enumerate(GAP_SPACINGS):
        p, q, r, s = [items[(round_ + k) % 4] for k in range(4)]
        pattern = round_ % 5
        label = f"gap round {round_}, {spacing} cycles apart"
        sc.comment(label)
        if pattern == 0:
            frames = [gapped(p, [pf.quote(p, rng)]), gapped(q, []),
                      feed.frame(p.partition, [pf.quote(p, rng)]),
                      feed.frame(q.partition, [pf.quote(q, rng)])]
            stale = [p, q]
        elif pattern == 1:
            frames = [gapped(p, []), gapped(q, []), gapped(r, [], skip=1000),
                      feed.frame(p.partition, [pf.quote(p, rng)]),
                      feed.frame(r.partition, [pf.quote(r, rng)])]
            stale = [p, q, r]
        elif pattern == 2:
            restart = rng.getrandbits(64)
            frames = [gapped(p, [pf.status(p, rng)]), gapped(q, [pf.quote(q, rng)]),
                      feed.frame(p.partition, [pf.quote(p, rng)], sequence=restart,
                                 reset=True),
                      feed.frame(p.partition, [pf.quote(p, rng)])]
            stale = [p, q]
        elif pattern == 3:
            frames = [gapped(p, [pf.quote(p, rng)]),
                      gapped(q, [pf.snapshot(q, rng)], advance=False, tuser=True),
                      gapped(r, [pf.status(r, rng)]),
                      feed.frame(q.partition, [pf.quote(q, rng)]),
                      feed.frame(r.partition, [pf.quote(r, rng)])]
            stale = [p, r]
        else:
            # 91 status messages arrive faster than the state path takes them, so the
            # gapped heartbeats behind them leave the ingress buffer back to back
            frames = [backlog(s), gapped(p, []), gapped(q, []), gapped(r, []),
                      feed.frame(p.partition, [pf.quote(p, rng)])]
            stale = [p, q, r]
        burst(frames, spacing)
        check_batch(label)
        refresh(stale, round_)

    host_operation_sweep("gapped heartbeats", lambda item: gapped(item, []))

    sc.comment(f"TYPE[{CORRUPT_TYPE}] uncorrectable, so every packet aborts and declares a gap")
    sc.set_enable(False)
    inject(sc, regs.ARR_TYPE, bit_a=3, bit_b=9)
    sc.write(regs.type_addr(CORRUPT_TYPE), 0)
    check_disarmed(sc, f"the write of TYPE[{CORRUPT_TYPE}]")
    sc.read(regs.type_addr(CORRUPT_TYPE), "corrupt TYPE word as read", mask=0)
    check_ecc(sc, "corrupt TYPE word")
    drain_faults(sc, "corrupt TYPE word")
    sc.set_enable(True)
    for round_, spacing in enumerate(GAP_SPACINGS):
        p, q, r, s = [items[(round_ + k) % 4] for k in range(4)]
        label = f"corrupt table round {round_}, {spacing} cycles apart"
        sc.comment(label)
        if round_ % 4 == 3:
            frames = [backlog(s)] + [feed.frame(item.partition, []) for item in (p, q, r, p, q)]
        elif round_ % 4 == 0:
            frames = [feed.frame(p.partition, []), feed.frame(q.partition, []),
                      feed.frame(r.partition, []), feed.frame(s.partition, [])]
        elif round_ % 4 == 1:
            frames = [feed.frame(p.partition, [pf.quote(p, rng)]),
                      feed.frame(q.partition, [pf.status(q, rng)]),
                      gapped(p, []), feed.frame(p.partition, [pf.quote(p, rng)])]
        else:
            frames = [feed.frame(p.partition, [pf.status(p, rng)]),
                      feed.frame(q.partition, [pf.quote(q, rng)], advance=False, tuser=True),
                      feed.frame(q.partition, [pf.quote(q, rng)],
                                 sequence=feed.next[q.partition] - 1, advance=False),
                      feed.frame(r.partition, [pf.quote(r, rng)])]
        burst(frames, spacing)
        # The GAP entry of a gap that a corrupt table declares can follow that of a
        # later gapped packet, so a batch with both is matched in any order
        check_batch(label, ordered=round_ % 4 != 1)

    host_operation_sweep("corrupt table", lambda item: feed.frame(item.partition, []))

    sc.comment(f"TYPE[{CORRUPT_TYPE}] rewritten: every instrument is stale until refreshed")
    sc.set_enable(False)
    sc.write(regs.type_addr(CORRUPT_TYPE), 0)
    sc.set_enable(True)
    sc.send([feed.frame(item.partition, [pf.quote(item, rng)]) for item in items])
    refresh(items, 0)
    sc.send([feed.frame(item.partition, [pf.quote(item, rng)]) for item in items])

    sc.comment("declarations released behind an evaluation, among format errors")
    update_word = regs.update_addr(pf.T_STATUS, 10)
    update_value = sc.engine.update_reg[pf.T_STATUS][10][0]
    for delay in range(BEHIND_DELAYS):
        a, b = items[delay % 4], items[(delay + 1) % 4]
        label = f"declarations behind an evaluation, {delay} cycles later"
        sc.comment(label)
        sc.set_enable(False)
        inject(sc, regs.ARR_UPDATE, bit_a=2, bit_b=5)
        sc.write(update_word, update_value)
        sc.set_enable(True)
        # b's status message finds the word, and the heartbeats behind it declare
        # gaps while the framer meets the format errors of the packets after them
        frames = [feed.frame(a.partition, [pf.quote(a, rng)]),
                  feed.frame(b.partition, [pf.status(b, rng)])]
        for k in range(4):
            item = items[(delay + k) % 4]
            frames += [feed.frame(item.partition, []),
                       feed.frame(item.partition, [], advance=False, trailer=bytes(8)),
                       build_frame(packet_payload(16 + k, 5, []))]
        burst(frames, 0, {2: delay})
        check_batch(label, ordered=False)
        sc.set_enable(False)
        sc.write(update_word, update_value)
        sc.set_enable(True)
    refresh(items, 1)
    sc.send([feed.frame(item.partition, [pf.quote(item, rng)]) for item in items])
    finish(sc, items, partitions=partitions)


# -----------------------------------------------------------------------------
# Result registers of a HOST_READ without a result
# -----------------------------------------------------------------------------


@test
def test_edge_host_read_invalid_result(sc):
    """Each HOST_READ that gives RESULT_VALID = 0 follows one with a valid result, a
    nonzero epoch and valid words, and every result register must then read 0: an
    unmapped symbol, a symbol of 16,384 or more, an entry written invalid with its slot
    bits set, and an uncorrectable state row. A HOST_CLEAR leaves the result of the last
    HOST_READ in place."""
    rng = random.Random(522)
    items = same_partition(sc, 3)
    a, b, c = items
    feed = pf.Feed()
    start(sc, items)
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.quote(b, rng), pf.quote(c, rng)])])
    sc.comment("a gap moves EPOCH to 1, and snapshots refresh a and c")
    feed.next[0] += 4
    sc.send([feed.frame(0, [pf.snapshot(a, rng), pf.quote(a, rng), pf.snapshot(c, rng)])])
    sc.wait_records()
    sc.set_enable(False)
    sc.write(regs.IRQ_STATUS, regs.IRQ_GAP)
    pf.map_symbol(sc, 4321, b.slot, 0, valid=False)

    for symbol, label in [(777, "unmapped symbol"), (16384 + a.symbol, "symbol past the table"),
                          (0xFFFFFFFF, "largest argument"), (4321, "entry written invalid")]:
        host_read_result(sc, a.symbol, f"a before the {label}")
        host_read_result(sc, symbol, label)

    sc.comment("a HOST_CLEAR leaves the result of the last HOST_READ")
    host_read_result(sc, a.symbol, "a before the clears")
    sc.host_clear(b.symbol, settle=0)
    sc.host_clear(777, settle=0)
    sc.read(regs.STATE_VALID, "STATE_VALID after the clears")
    sc.read(regs.STATE_EPOCH, "STATE_EPOCH after the clears")
    for w in range(16):
        sc.read(regs.STATE_WORD + 4 * w, f"STATE_WORD[{w}] after the clears")

    sc.comment("an uncorrectable row of c after a valid result, then the poisoned row")
    host_read_result(sc, a.symbol, "a before the uncorrectable row")
    inject(sc, regs.ARR_STATE, bit_a=4, bit_b=11)
    sc.host_clear(c.symbol, settle=0)
    check_disarmed(sc, "the clear of c")
    host_read_result(sc, c.symbol, "uncorrectable row of c")
    host_read_result(sc, c.symbol, "poisoned row of c")
    sc.set_enable(True)
    sc.send([feed.frame(0, [pf.snapshot(c, rng), pf.quote(a, rng)])])
    finish(sc, items)


# -----------------------------------------------------------------------------
# Table writes while the block is not idle
# -----------------------------------------------------------------------------


@test
def test_edge_table_write_busy(sc):
    """ENABLE is cleared in the middle of a long frame and just after the last beat of a
    frame whose four evaluations are still queued. A write to each program table window
    must then get SLVERR, because a frame is in progress or the pipeline is not empty,
    and STATUS.IDLE must read 0. Once IDLE is 1 the same writes are taken, and the
    traffic after them uses the tables as the accepted writes left them."""
    rng = random.Random(523)
    items = same_partition(sc, 3)
    a, b, c = items
    feed = pf.Feed()
    pf.bring_up(sc, items)
    thresholds(sc, a, ALWAYS_HIGH)
    thresholds(sc, c, ALWAYS_HIGH)
    engine = sc.engine
    table_words = [
        (regs.type_addr(pf.T_TICK), engine.type_reg[pf.T_TICK]),
        (regs.field_addr(pf.T_QUOTE, 3), engine.field_reg[pf.T_QUOTE][3]),
        (regs.update_addr(pf.T_QUOTE, 15), engine.update_reg[pf.T_QUOTE][15][0]),
        (regs.update_addr(pf.T_QUOTE, 15) + 4, engine.update_reg[pf.T_QUOTE][15][1]),
        (regs.feature_addr(31), regs.encode_feature(pf.F_COPY, AFTER + 15, 0)),
    ]

    def refused(label):
        engine.busy = True
        for addr, data in table_words:
            sc.write(addr, data ^ 0x5, expect=regs.SLVERR)
        sc.read(regs.STATUS, f"STATUS {label}", mask=regs.STATUS_IDLE | regs.STATUS_RUNNING,
                value=0)
        engine.busy = False

    sc.comment("ENABLE cleared in the middle of a frame of 80 updates")
    frame = feed.frame(0, [pf.status(b, rng) for _ in range(80)])
    batch = sc.send([frame], wait=False)
    sc.wait_beat(frame, 30)
    sc.write(regs.CTRL, 0)
    refused("with a frame in progress")
    sc.wait_sent(batch)
    sc.poll(regs.STATUS, regs.STATUS_IDLE, regs.STATUS_IDLE, 100000, "STATUS.IDLE")
    sc.set_enable(True)

    sc.comment("ENABLE cleared after the last beat of a frame with four queued evaluations")
    frame = feed.frame(0, [pf.status(b, rng) for _ in range(6)]
                       + [pf.quote(a, rng) for _ in range(4)])
    batch = sc.send([frame], wait=False)
    sc.wait_beat(frame, len(frame.beats()) - 1)
    sc.write(regs.CTRL, 0)
    refused("with evaluations in flight")
    sc.wait_sent(batch)
    sc.poll(regs.STATUS, regs.STATUS_IDLE, regs.STATUS_IDLE, 100000, "STATUS.IDLE")
    sc.wait_records()

    sc.comment("the same writes once idle, and traffic on the tables they leave")
    for addr, data in table_words:
        sc.write(addr, data)
    sc.set_enable(True)
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.tick(c, rng), pf.quote(c, rng)])
             for _ in range(3)])
    close(sc, items, partitions=(0,))


# -----------------------------------------------------------------------------
# COMMAND_ARG rewritten while a host operation waits
# -----------------------------------------------------------------------------

# Cycles between the COMMAND write's response and the first COMMAND_ARG rewrite
REWRITE_OFFSETS = [0, 1, 2, 3, 4, 5, 6, 7, 8, 10, 12, 16, 24, 32, 48, 64, 96, 128]
UNMAPPED_SYMBOL = 4321


@test
def test_edge_command_arg_rewrite(sc):
    """A HOST_CLEAR or HOST_READ is written 20 beats into the first of three long frames
    at line rate, while the framer is inside a packet. COMMAND_ARG is written with the
    other instrument 0 to 128 cycles after the COMMAND response, then with a traffic
    instrument, an unmapped symbol or the largest argument, and with the other
    instrument again. The operation must act on the symbol of the COMMAND write alone.
    The result registers, the committed state of both instruments and their later
    signals are compared, and every packet must get its records. BUSY after the
    rewrites is only printed, because the operation may be placed before the packet in
    flight."""
    rng = random.Random(527)
    items = same_partition(sc, 4)
    a, b, c, d = items
    feed = pf.Feed()
    pf.bring_up(sc, items)
    for item in (a, b, c):
        thresholds(sc, item, ALWAYS_HIGH)
    others = [c.symbol, UNMAPPED_SYMBOL, FULL, d.symbol]

    def refill():
        sc.send([feed.frame(0, [pf.quote(a, rng), pf.trade(b, rng), pf.quote(b, rng),
                                pf.status(a, rng), pf.tick(a, rng), pf.status(b, rng)])])

    refill()
    sc.check_state(a.symbol, "a before the sweep")
    sc.check_state(b.symbol, "b before the sweep", settle=0)

    for index, offset in enumerate(REWRITE_OFFSETS):
        target, untouched = (a, b) if index % 2 == 0 else (b, a)
        for code, name in ((regs.CMD_HOST_CLEAR, "HOST_CLEAR"), (regs.CMD_HOST_READ,
                                                                  "HOST_READ")):
            label = f"{name} of {target.symbol}, rewritten {offset} cycles later"
            sc.comment(label)
            refill()

            # Long frames of c and d only, the first 1,000 cycles behind the refill
            frames = [feed.frame(0, sparse_quotes(c, d, rng, 8)) for _ in range(3)]
            frames[0].idle += 1000
            batch = sc.send(frames, wait=False)
            sc.wait_beat(frames[0], 20)

            # Operation and rewrites
            sc.write(regs.COMMAND_ARG, target.symbol)
            sc.timed_write(regs.COMMAND, code, 4, f"{name} with frames in flight")
            if offset:
                sc.idle(offset)
            sc.write(regs.COMMAND_ARG, untouched.symbol)
            sc.write(regs.COMMAND_ARG, others[(2 * index + code) % len(others)])
            sc.write(regs.COMMAND_ARG, untouched.symbol)
            sc.read(regs.COMMAND_ARG, f"COMMAND_ARG after the rewrites, {label}")
            sc.report(regs.COMMAND_STATUS, f"BUSY after the rewrites, {label}")
            sc.poll(regs.COMMAND_STATUS, 1, 0, 100000, "COMMAND_STATUS.BUSY")

            # Result of the operation
            sc.read(regs.STATE_VALID, f"STATE_VALID after {label}")
            sc.read(regs.STATE_EPOCH, f"STATE_EPOCH after {label}")
            for w in (0, 4, 5, 10, 15):
                sc.read(regs.STATE_WORD + 4 * w, f"STATE_WORD[{w}] after {label}")
            sc.read(regs.COMMAND_ARG, f"COMMAND_ARG after BUSY fell, {label}")
            sc.wait_sent(batch)
            sc.wait_records()
            sc.check_state(target.symbol, f"target after {label}", settle=0)
            sc.check_state(untouched.symbol, f"untouched after {label}", settle=0)

    sc.comment("signals of both instruments after the sweep")
    refill()
    sc.send([feed.frame(0, [pf.quote(b, rng), pf.quote(a, rng)])])
    close(sc, items, partitions=(0,))
