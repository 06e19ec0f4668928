# =============================================================================
# value_tests.py : field conversion and exact feature values
# =============================================================================

import random
import struct

from . import fp
from . import profile as pf
from .edge_tests import (EDGE_VALUES, feature_program, from_key, message_type, raw_fields,
                         raw_message)
from .engine import ModelImage, KIND_FP32, KIND_SIGNED, KIND_SYMBOL, KIND_UNSIGNED
from .frames import Message
from .tests import ALWAYS_HIGH, close, same_partition, test, thresholds

BEFORE = 16
AFTER = 32

# Trees spread over the lanes and issue slots of both configurations
PROBE_TREES = [0, 1, 2, 3, 5, 6, 10, 17, 31, 33, 48, 60, 64, 70, 77, 85, 90, 99, 101, 110,
               115, 124, 126, 127]

LARGEST_NAN = 0x7FFFFFFF

# Feature indices for the probes, spread over all 64 so that the upper half and both
# ends reach the trees
SPREAD_INDICES = [63, 32, 0, 47, 33, 62, 16, 48, 31, 1, 55, 40, 8, 24, 39, 56, 15, 50, 61,
                  34, 2, 45, 52, 30]


def successor(bits):
    return from_key(fp.total_key(bits) + 1)


# -----------------------------------------------------------------------------
# Rounding ties of the fixed-point conversion
# -----------------------------------------------------------------------------

T_TIES64 = 10
T_TIES32 = 11

# field: (valid, offset, size, kind, big_endian, frac); fields 8 to 15 read the bytes
# of the others again with another kind, byte order or alignment
TIES64_FIELDS = {
    0: (1, 4, 4, KIND_SYMBOL, 0, 0),
    1: (1, 8, 8, KIND_UNSIGNED, 0, 0),
    2: (1, 16, 8, KIND_SIGNED, 0, 0),
    3: (1, 24, 8, KIND_UNSIGNED, 1, 13),
    4: (1, 32, 8, KIND_SIGNED, 1, 63),
    5: (1, 40, 8, KIND_SIGNED, 0, 32),
    6: (1, 48, 8, KIND_UNSIGNED, 0, 40),
    7: (1, 56, 8, KIND_SIGNED, 1, 1),
    8: (1, 8, 8, KIND_SIGNED, 0, 7),
    9: (1, 16, 8, KIND_UNSIGNED, 0, 0),
    10: (1, 24, 8, KIND_SIGNED, 1, 0),
    11: (1, 32, 8, KIND_UNSIGNED, 1, 62),
    12: (1, 40, 8, KIND_SIGNED, 1, 0),
    13: (1, 52, 4, KIND_SIGNED, 0, 0),
    14: (1, 56, 4, KIND_UNSIGNED, 1, 3),
    15: (1, 13, 8, KIND_SIGNED, 0, 5),
}
TIES64_UNSIGNED = (1, 3, 6)
TIES64_SIGNED = (2, 4, 5, 7)

TIES32_FIELDS = {0: (1, 4, 4, KIND_SYMBOL, 1, 0), 15: (1, 9, 8, KIND_UNSIGNED, 1, 20)}
for _f in range(1, 15):
    TIES32_FIELDS[_f] = (1, 4 + 4 * _f, 4, KIND_SIGNED if _f % 2 else KIND_UNSIGNED,
                         (_f // 2) % 2, [0, 0, 1, 5, 16, 31, 32, 45, 63, 0, 2, 0, 24, 9][_f - 1])

# raw FP32 fields in both byte orders, with FRAC set (it must be ignored)
T_RAW_ORDER = 12
RAW_ORDER_FIELDS = {0: (1, 4, 4, KIND_SYMBOL, 0, 0), 15: (1, 10, 4, KIND_FP32, 1, 0)}
for _f in range(1, 15):
    RAW_ORDER_FIELDS[_f] = (1, 4 + 4 * _f, 4, KIND_FP32, _f % 2, 3 * _f)

# every field into its own word, the symbol into word 15
TIES_UPDATES = {w: (pf.U["store"], w + 1, 0, 0) for w in range(15)}
TIES_UPDATES[15] = (pf.U["store"], 0, 0, 0)


def tie_patterns(width, top, rng):
    """Magnitudes with their leading one at bit p for p from 24 to top: ties with an
    even and an odd kept bit, a tie with the lowest sticky bit, the largest value
    below a tie, and the tie of all ones that carries into the next binade."""
    out = []
    for p in range(24, top + 1):
        mantissa = rng.getrandbits(23) | 1 << 23
        shift = p - 23
        half = 1 << (shift - 1)
        out += [(mantissa & ~1) << shift | half, (mantissa | 1) << shift | half,
                0xFFFFFF << shift | half]
        if shift >= 2:
            out += [mantissa << shift | half | 1, mantissa << shift | (half - 1)]
    return [value for value in out if value < 1 << width]


def signed_patterns(width, rng):
    magnitudes = tie_patterns(width, width - 2, rng)
    out = []
    for value in magnitudes:
        out += [value, (-value) & ((1 << width) - 1)]
    out += [1 << (width - 1), (1 << (width - 1)) + 1, (1 << width) - 1]
    return out


@test
def test_fixed_point_ties(sc):
    """Fixed-point fields at every rounding position of the conversion, with the tie
    rounded to even either way, the sticky bit beside the tie, the value just below
    it and the carry into the next binade, for unsigned and for negative and positive
    signed values of both widths. The same bytes are read again as other fields (the
    other kind, the other byte order, a half or an unaligned window). Raw FP32 fields of
    both byte orders carry NaNs, infinities, zeros and subnormals. Eight instruments
    take one message each per packet, and every word is read back bit for bit."""
    rng = random.Random(320)
    items = same_partition(sc, 9)
    lead_item, checked = items[0], items[1:]
    feed = pf.Feed()

    def tables(scenario):
        message_type(scenario, T_TIES64, TIES64_FIELDS, TIES_UPDATES, evaluate=0, marker=7)
        message_type(scenario, T_TIES32, TIES32_FIELDS, TIES_UPDATES, evaluate=0, marker=14)
        message_type(scenario, T_RAW_ORDER, RAW_ORDER_FIELDS, TIES_UPDATES, evaluate=0,
                     marker=14)

    pf.bring_up(sc, items, tables=tables)

    # message values: 64-bit fields
    unsigned64 = tie_patterns(64, 63, rng)
    signed64 = signed_patterns(64, rng)
    rng.shuffle(unsigned64)
    rng.shuffle(signed64)
    messages64 = []
    while unsigned64 or signed64:
        values = {}
        for f in TIES64_UNSIGNED:
            values[f] = unsigned64.pop() if unsigned64 else rng.getrandbits(64)
        for f in TIES64_SIGNED:
            values[f] = signed64.pop() if signed64 else rng.getrandbits(64)
        messages64.append(values)

    # message values: 32-bit fields
    unsigned32 = tie_patterns(32, 31, rng)
    signed32 = signed_patterns(32, rng)
    rng.shuffle(unsigned32)
    rng.shuffle(signed32)
    messages32 = []
    while unsigned32 or signed32:
        values = {}
        for f in range(1, 15):
            pool = signed32 if f % 2 else unsigned32
            values[f] = pool.pop() if pool else rng.getrandbits(32)
        messages32.append(values)
    sc.comment(f"{len(messages64)} messages of 64-bit fields, {len(messages32)} of 32-bit")

    def build(item, msg_type, values):
        layout = {T_TIES64: TIES64_FIELDS, T_TIES32: TIES32_FIELDS,
                  T_RAW_ORDER: RAW_ORDER_FIELDS}[msg_type]
        msg = Message(msg_type, 64, rng.randint(0, 255))
        msg.put(4, 4, item.symbol, big_endian=bool(layout[0][4]))
        for f, value in values.items():
            _, offset, size, _, big_endian, _ = layout[f]
            msg.put(offset, size, value, big_endian=bool(big_endian))
        return msg

    queue = [(T_TIES64, values) for values in messages64]
    queue += [(T_TIES32, values) for values in messages32]

    # message values: NaN payloads of both signs, infinities, zeros and subnormals
    specials = list(EDGE_VALUES) * 2
    rng.shuffle(specials)
    while specials:
        queue.append((T_RAW_ORDER, {f: specials.pop() if specials else rng.getrandbits(32)
                                    for f in range(1, 15)}))
    rng.shuffle(queue)
    packet = 0
    while queue:
        group, queue = queue[:len(checked)], queue[len(checked):]
        # a leading message of 16 to 23 bytes moves the fields through every byte lane
        lead = pf.status(lead_item, rng, length=16 + packet % 8)
        body = [build(item, msg_type, values)
                for item, (msg_type, values) in zip(checked, group)]
        sc.send([feed.frame(0, [lead] + body)])
        for k, item in enumerate(checked[:len(group)]):
            sc.check_state(item.symbol, f"packet {packet} instrument {k}",
                           settle=1000 if k == 0 else 0)
        packet += 1
    close(sc, items, partitions=(0,))


# -----------------------------------------------------------------------------
# EWMA rounding with BF16 coefficients
# -----------------------------------------------------------------------------

T_EWMA = 12

# (alpha, beta): full BF16 mantissas, negative, subnormal and large coefficients
EWMA_COEFFICIENTS = [
    (0x3EAB, 0x3F2B), (0x3DCD, 0x3F66), (0x3F01, 0x3F7F), (0x3C23, 0x3F7B),
    (0x3E4D, 0xBF35), (0xBE99, 0x3F59), (0x3F7F, 0x3F7F), (0x3FB5, 0x3E17),
    (0x0005, 0x3F6B), (0x3F13, 0x007F), (0x7E95, 0x3A03), (0x3F2B, 0x3EAB),
    (0x4049, 0xC0B7), (0x3B8F, 0x3F7E), (0x3F5D, 0x3E0B), (0x3E2F, 0x3F73),
]
EWMA_UPDATES = {w: (pf.U["ewma"], 1 + w % 6, alpha, beta)
                for w, (alpha, beta) in enumerate(EWMA_COEFFICIENTS)}


def ewma_value(rng, scale):
    if rng.random() < 0.1:
        return rng.choice([fp.from_float(1.0), 0x00800001, 0x00123456, 0x7F000001,
                           0xFE7FFFFF, 0x3F800001, 0xBF7FFFFF])
    exponent = max(1, min(254, 127 + scale + rng.randint(-3, 3)))
    return rng.getrandbits(1) << 31 | exponent << 23 | rng.getrandbits(23)


@test
def test_ewma_rounding(sc):
    """Chains of EWMA updates with BF16 coefficients of full mantissa, so that the
    product alpha times x is inexact and its rounding shows in the word. The words run
    from missing through several messages of one packet and across packets, for two
    instruments, and every word is read back bit for bit after each packet. The test
    itself counts the updates whose word would differ if the product were not rounded
    or if beta times s were rounded apart from the sum."""
    rng = random.Random(321)
    items = same_partition(sc, 2)
    a, b = items
    feed = pf.Feed()

    def tables(scenario):
        message_type(scenario, T_EWMA, raw_fields(6), EWMA_UPDATES, evaluate=0, marker=6)

    pf.bring_up(sc, items, tables=tables)

    words = {a.symbol: [None] * 16, b.symbol: [None] * 16}
    telling = {"unrounded product": 0, "rounded beta times s": 0}

    def apply(item, values):
        state = words[item.symbol]
        for w, (alpha_half, beta_half) in enumerate(EWMA_COEFFICIENTS):
            x = values[w % 6]
            s = state[w]
            if s is None:
                state[w] = x
                continue
            alpha = fp.bf16_to_f32(alpha_half)
            beta = fp.bf16_to_f32(beta_half)
            product, _ = fp.mul(alpha, x)
            result, _ = fp.mul_add(beta, s, product)
            if not fp.is_nan(result):
                # one rounding of the whole sum, through the exact product in FP64
                try:
                    exact = fp.from_float(_f64(beta) * _f64(s) + _f64(alpha) * _f64(x))
                except OverflowError:
                    exact = result
                if exact != result:
                    telling["unrounded product"] += 1
                apart, _ = fp.add(fp.mul(beta, s)[0], product)
                if apart != result:
                    telling["rounded beta times s"] += 1
            state[w] = result

    for k in range(14):
        scale = [0, 0, 10, -20, 60, -100, 0][k % 7]
        messages = []
        for m in range(1 + k % 4):
            item = a if (k + m) % 3 else b
            values = [ewma_value(rng, scale) for _ in range(6)]
            for f in range(6):
                if rng.random() < 0.6:
                    values[f] = cancelling(words[item.symbol][f], *EWMA_COEFFICIENTS[f],
                                           rng, values[f])
            apply(item, values)
            messages.append(raw_message(T_EWMA, 32, item, values, rng))
        sc.send([feed.frame(0, messages)])
        sc.check_state(a.symbol, f"a after packet {k}")
        sc.check_state(b.symbol, f"b after packet {k}", settle=0)
    sc.comment(f"updates that tell the rounding apart: {telling}")
    if min(telling.values()) < 20:
        raise AssertionError(f"test_ewma_rounding: too few telling updates {telling}")
    close(sc, items, partitions=(0,))


def cancelling(s, alpha_half, beta_half, rng, fallback):
    """An x for which alpha times x nearly cancels beta times s, so that the rounding
    of the product reaches the last bits of the word."""
    if s is None or (s & 0x7F800000) == 0x7F800000:
        return fallback
    alpha = _f64(fp.bf16_to_f32(alpha_half))
    beta = _f64(fp.bf16_to_f32(beta_half))
    try:
        return fp.from_float(-beta * _f64(s) / alpha * (1 + rng.uniform(-2**-9, 2**-9)))
    except (OverflowError, ZeroDivisionError):
        return fallback


def _f64(bits):
    return struct.unpack(">f", struct.pack(">I", bits & 0xFFFFFFFF))[0]


# -----------------------------------------------------------------------------
# Exact feature values
# -----------------------------------------------------------------------------

T_FEATURE = 13

FEATURE_UPDATES = {0: (pf.U["store"], 5, 0, 0), 1: (pf.U["ewma"], 6, 0x3EAB, 0x3F2B)}

PROBE_FEATURES = {
    1: (pf.F_IMB, 1, 2),
    2: (pf.F_DELTA, 1, 2),
    3: (pf.F_MIN, 1, 2),
    4: (pf.F_MAX, 1, 2),
    5: (pf.F_IMB, 3, 4),
    6: (pf.F_DELTA, 3, 4),
    7: (pf.F_DELTA, 5, BEFORE + 0),
    8: (pf.F_IMB, 5, BEFORE + 0),
    9: (pf.F_COPY, AFTER + 1, 0),
    10: (pf.F_MIN, BEFORE + 1, 6),
    11: (pf.F_MAX, 6, BEFORE + 1),
    12: (pf.F_COPY, BEFORE + 1, 0),
}

F = fp.from_float
MAX = fp.MAX_NORMAL

# (A, B) of the first pair of fields: the ends of the imbalance scale, overflowing and
# subnormal differences, signed zeros, NaNs and infinities
SPECIAL_PAIRS = [
    (MAX, F(1.0)), (0x7F000000, 0x7E800000), (0x7E800000, 0x7E000000),
    (MAX, 0xFEFFFFFF), (0xFF7FFFFF, 0x7EFFFFFF), (0x7F000000, 0xFEFFFFFF),
    (0x00C00000, 0x00BFFFFF), (0x00400000, 0x00400000), (0x80400000, 0x80400000),
    (0x00600000, 0x80200000), (0x00700000, 0x00100000), (F(1.0), F(-1.0)),
    (fp.NEG_ZERO, fp.NEG_ZERO), (fp.POS_ZERO, fp.NEG_ZERO), (fp.NEG_ZERO, fp.POS_ZERO),
    (fp.POS_INF, F(1.0)), (fp.QNAN, F(1.0)), (F(1.0), 0x7F800001), (F(3.0), F(1.0)),
    (F(-3.0), F(1.0)), (F(1.0), 0x33800000), (0x3F800001, 0x33800000),
    (0x71800000, 0x0D800000), (fp.POS_INF, fp.POS_INF), (0xFFC00000, F(1.0)),
    (fp.QNAN, fp.NEG_INF), (fp.NEG_INF, 0xFFC00001), (0x00000001, 0x80000001),
    (0x7F7FFFFE, 0x7F7FFFFF), (0x00FFFFFF, 0x00000001), (0x80FFFFFF, 0x00800000),
    (0x7EFFFFFF, 0x7EFFFFFF), (0x7F000000, 0x7EFFFFFF), (0xC0000000, 0x3FFFFFFF),
]


def random_pair(rng):
    exponent = rng.randint(1, 254)
    a = rng.getrandbits(1) << 31 | exponent << 23 | rng.getrandbits(23)
    other = max(1, min(254, exponent - rng.randint(-2, 26)))
    b = rng.getrandbits(1) << 31 | other << 23 | rng.getrandbits(23)
    return (a, b) if rng.random() < 0.5 else (b, a)


def imbalance(a, b):
    total, _ = fp.add(a, b)
    e = fp.exponent(total)
    if e in (0, 255):
        return None
    difference, _ = fp.sub(a, b)
    return fp.mul(difference, (254 - e) << 23 if e <= 253 else 0x00400000)[0]


def minimum(a, b):
    return a if fp.lt_total(a, b) else b


def maximum(a, b):
    return a if fp.lt_total(b, a) else b


def probe_tree(image, tree, feature, targets, rng):
    """A search tree whose thresholds hold every target and its successor in total
    order, so a feature reaches the leaf of a target exactly when it has the target's
    bits. Leaf k holds k + 1, and NaN and missing features take drawn default
    directions."""
    values = []
    for bits in targets:
        values += [bits, successor(bits)]
    values = list(dict.fromkeys(values))[:63]
    while len(values) < 63:
        values.append(rng.getrandbits(1) << 31 | rng.randint(0, 254) << 23
                      | rng.getrandbits(23))
        values = list(dict.fromkeys(values))
    values.sort(key=fp.total_key)
    for index in range(63):
        level = (index + 1).bit_length() - 1
        position = index - (2**level - 1)
        image.threshold[tree][index] = values[(2 * position + 1) * 2**(5 - level) - 1]
        image.ctrl[tree][index] = feature | rng.randint(0, 1) << 8
    for leaf in range(64):
        image.leaf[tree][leaf] = fp.from_float(float(leaf + 1))


@test
def test_feature_exact(sc):
    """Delta, minimum, maximum, imbalance and copy features on raw FP32 fields and on
    the state words before and after the message, at the ends of the imbalance scale
    (sum exponents 1, 2, 253 and 254, the last with the subnormal scale), with
    overflowing and subnormal differences, signed zeros, infinities and NaNs. The test
    computes every expected feature value and places it with its successor in total
    order among the thresholds of a tree that reads the feature, so a feature one bit
    off reaches another leaf and changes the score."""
    rng = random.Random(322)
    items = same_partition(sc, 2)
    a, b = items
    feed = pf.Feed()

    # message fields and the features they give, with the state the test keeps
    pairs = SPECIAL_PAIRS + [random_pair(rng) for _ in range(12)]
    rng.shuffle(pairs)
    plan = []
    words = {a.symbol: [None, None], b.symbol: [None, None]}
    targets = {j: [] for j in PROBE_FEATURES}
    alpha, beta = fp.bf16_to_f32(0x3EAB), fp.bf16_to_f32(0x3F2B)
    for k, (first, second) in enumerate(pairs):
        item = a if k % 3 else b
        third, fourth = random_pair(rng)
        fifth = rng.choice([random_pair(rng)[0], F(rng.uniform(-8, 8)), fp.POS_ZERO,
                            fp.NEG_ZERO, 0x00000003])
        sixth = random_pair(rng)[0] if k % 4 else F(rng.uniform(0.5, 2.0))
        before0, before1 = words[item.symbol]
        if before1 is None:
            after1 = sixth
        else:
            after1 = fp.mul_add(beta, before1, fp.mul(alpha, sixth)[0])[0]
        values = {1: imbalance(first, second), 2: fp.sub(first, second)[0],
                  3: minimum(first, second), 4: maximum(first, second),
                  5: imbalance(third, fourth), 6: fp.sub(third, fourth)[0], 9: after1}
        if before0 is not None:
            values[7] = fp.sub(fifth, before0)[0]
            values[8] = imbalance(fifth, before0)
        if before1 is not None:
            values[10] = minimum(before1, sixth)
            values[11] = maximum(sixth, before1)
            values[12] = before1
        for j, bits in values.items():
            if bits is not None and not fp.is_nan(bits):
                targets[j].append(bits)
        words[item.symbol] = [fifth, after1]
        plan.append((item, [first, second, third, fourth, fifth, sixth]))

    # two probe trees per feature, each with half of its targets
    image = ModelImage()
    trees = iter(PROBE_TREES)
    for j in PROBE_FEATURES:
        unique = list(dict.fromkeys(targets[j]))
        half = (len(unique) + 1) // 2
        probe_tree(image, next(trees), SPREAD_INDICES[j], unique[:half], rng)
        probe_tree(image, next(trees), SPREAD_INDICES[j], unique[half:], rng)
        if len(unique) > 62:
            raise AssertionError(f"test_feature_exact: feature {j} has {len(unique)} "
                                 "targets, more than two trees hold")

    def tables(scenario):
        message_type(scenario, T_FEATURE, raw_fields(6), FEATURE_UPDATES, marker=6)
        feature_program(scenario, {SPREAD_INDICES[j]: feature
                                   for j, feature in PROBE_FEATURES.items()})

    pf.bring_up(sc, items, image=image, tables=tables)
    thresholds(sc, a, ALWAYS_HIGH)
    thresholds(sc, b, ALWAYS_HIGH)

    for start in range(0, len(plan), 3):
        messages = []
        for item, values in plan[start:start + 3]:
            messages.append(raw_message(T_FEATURE, 32, item, values, rng))
        lead = pf.status(b, rng, length=16 + (start // 3) % 8)
        sc.send([feed.frame(0, [lead] + messages)])
    sc.check_state(a.symbol, "a after the probes")
    sc.check_state(b.symbol, "b after the probes", settle=0)
    close(sc, items, partitions=(0,))


# -----------------------------------------------------------------------------
# Missing features of stale instruments
# -----------------------------------------------------------------------------

T_STALE_QUOTE = 14
T_STALE_SNAPSHOT = 15

# field 4 ends after the handover point (byte 20) and is absent
STALE_FIELDS = {
    0: (1, 4, 4, KIND_SYMBOL, 0, 0),
    1: (1, 8, 4, KIND_FP32, 0, 0),
    2: (1, 12, 4, KIND_FP32, 1, 0),
    3: (1, 16, 4, KIND_UNSIGNED, 0, 4),
    4: (1, 20, 4, KIND_FP32, 0, 0),
}
STALE_QUOTE_UPDATES = {
    0: (pf.U["store"], 1, 0, 0),
    1: (pf.U["ewma"], 2, 0x3F00, 0x3F00),
    2: (pf.U["max"], 3, 0, 0),
    3: (pf.U["min"], 1, 0, 0),
    5: (pf.U["store"], 4, 0, 0),
}
STALE_SNAPSHOT_UPDATES = {0: (pf.U["store"], 1, 0, 0), 2: (pf.U["store"], 3, 0, 0)}

# feature: (op, a, b), one bit of the score each
MISSING_FEATURES = [
    (pf.F_COPY, 1, 0),
    (pf.F_COPY, BEFORE + 0, 0),
    (pf.F_COPY, AFTER + 0, 0),
    (pf.F_COPY, BEFORE + 1, 0),
    (pf.F_COPY, AFTER + 1, 0),
    (pf.F_COPY, AFTER + 3, 0),
    (pf.F_DELTA, 1, BEFORE + 0),
    (pf.F_IMB, 1, 2),
    (pf.F_MIN, 3, BEFORE + 2),
    (pf.F_MAX, BEFORE + 2, 3),
    (pf.F_COPY, AFTER + 2, 0),
    (pf.F_DELTA, BEFORE + 0, BEFORE + 1),
    (pf.F_COPY, BEFORE + 15, 0),
    (pf.F_COPY, 4, 0),
    (pf.F_MIN, AFTER + 0, 1),
    (pf.F_DELTA, 3, BEFORE + 3),
    (pf.F_IMB, BEFORE + 0, 2),
    (pf.F_COPY, AFTER + 5, 0),
    (pf.F_MAX, 2, 2),
    (pf.F_COPY, 50, 0),
]


def mask_image(count):
    """Tree k reads feature SPREAD_INDICES[k] and sends any number left to leaf 0 (+0)
    and a missing or NaN feature right to leaf 63, which holds 2^k, so the score is the
    mask of the missing features."""
    image = ModelImage()
    for k in range(count):
        tree = PROBE_TREES[k]
        for index in range(63):
            image.threshold[tree][index] = LARGEST_NAN
            image.ctrl[tree][index] = SPREAD_INDICES[k] | 1 << 8
        image.leaf[tree][63] = fp.from_float(float(1 << k))
    return image


def mask_program(features):
    return {SPREAD_INDICES[k]: feature for k, feature in enumerate(features)}


def stale_message(msg_type, item, rng):
    msg = Message(msg_type, 24, rng.randint(0, 255))
    msg.put(4, 4, item.symbol)
    msg.put(8, 4, F(rng.uniform(1.0, 4.0)))
    msg.put(12, 4, F(rng.uniform(0.5, 2.0)), big_endian=True)
    msg.put(16, 4, rng.randint(1, 1 << 20))
    msg.put(20, 4, F(7.0))
    return msg


@test
def test_stale_features(sc):
    """The score is the mask of missing features (copies of fields and of state words
    before and after the message, arithmetic on them, an absent field and the rule
    cases), for current, never written, stale, refreshed and host-cleared instruments:
    a gapped packet with a stale message, an evaluating snapshot and a message behind
    it, later packets before and after a host clear, a failing gapped packet whose
    snapshot is discarded, and a restart. Then one slot is named by a symbol of
    partition 0 and an alias of partition 1, so its stored epoch, written through one
    partition, is compared with the epoch of the other."""
    rng = random.Random(323)
    items = same_partition(sc, 3)
    a, b, c = items
    feed = pf.Feed()

    def tables(scenario):
        message_type(scenario, T_STALE_QUOTE, STALE_FIELDS, STALE_QUOTE_UPDATES, marker=3)
        message_type(scenario, T_STALE_SNAPSHOT, STALE_FIELDS, STALE_SNAPSHOT_UPDATES,
                     snapshot=1, marker=3)
        feature_program(scenario, mask_program(MISSING_FEATURES))

    pf.bring_up(sc, items, image=mask_image(len(MISSING_FEATURES)), tables=tables)
    for item in items:
        thresholds(sc, item, (fp.NEG_ZERO, fp.NEG_INF))

    def quote(item):
        return stale_message(T_STALE_QUOTE, item, rng)

    def snap(item):
        return stale_message(T_STALE_SNAPSHOT, item, rng)

    def check(label):
        for item in items:
            sc.check_state(item.symbol, f"{label}, {'abc'[items.index(item)]}",
                           settle=1000 if item is a else 0)

    sc.comment("in order: snapshots and updates of current instruments")
    sc.send([feed.frame(0, [snap(a), quote(a), quote(b), snap(c), quote(a)])])
    check("after the first packet")

    sc.comment("a gap of five: a stale, refreshed by a snapshot, then current")
    gap = feed.next[0] + 5
    sc.send([feed.frame(0, [quote(a), snap(a), quote(a), quote(b), quote(a)], sequence=gap)])
    check("after the gapped packet")

    sc.comment("in order: b and c stay stale, a is current")
    sc.send([feed.frame(0, [quote(b), quote(a), quote(c), quote(b)])])
    sc.host_clear(c.symbol)
    sc.send([feed.frame(0, [quote(c), quote(c), quote(b)])])
    check("after the host clear of c")

    sc.comment("a failing gapped packet refreshes b and discards it")
    sc.send([feed.frame(0, [snap(b), quote(b), quote(a)], sequence=feed.next[0] + 2,
                        tuser=True, advance=False)])
    sc.send([feed.frame(0, [quote(b), quote(a), snap(b), quote(b)])])
    check("after the failing gapped packet")

    sc.comment("a restart makes every instrument stale")
    sc.send([feed.frame(0, [quote(c), quote(a), snap(c), quote(c)], reset=True,
                        sequence=feed.next[0] + 100)])
    sc.send([feed.frame(0, [quote(a), quote(c)])])
    check("after the restart")

    sc.comment("one slot under a symbol of partition 0 and an alias of partition 1")
    d = pf.Instrument(9000, sc.instruments - 1, 0)
    alias = pf.Instrument(9001, d.slot, 1)
    pf.map_symbol(sc, d.symbol, d.slot, 0)
    pf.map_symbol(sc, alias.symbol, d.slot, 1)
    thresholds(sc, d, (fp.NEG_ZERO, fp.NEG_INF))

    def check_slot(label):
        sc.check_state(d.symbol, label)
        sc.check_state(alias.symbol, f"{label}, through the alias", settle=0)

    sc.comment("the alias snapshot stores EPOCH[1] 1, stale for partition 0 at EPOCH[0] 2")
    sc.send([feed.frame(1, [quote(alias)])])
    sc.send([feed.frame(1, [snap(alias), quote(alias)], sequence=feed.next[1] + 3)])
    sc.send([feed.frame(0, [quote(d), quote(a)])])
    check_slot("after the alias snapshot at epoch 1")

    sc.comment("a second gap of partition 1, then a snapshot at epoch 2, current for both")
    sc.send([feed.frame(1, [quote(alias)], sequence=feed.next[1] + 2)])
    sc.send([feed.frame(1, [snap(alias), quote(alias)])])
    sc.send([feed.frame(0, [quote(d), quote(d)])])
    check_slot("after the alias snapshot at epoch 2")

    sc.comment("host clears through either symbol take the epoch of its partition")
    sc.host_clear(alias.symbol)
    sc.send([feed.frame(0, [quote(d)], sequence=feed.next[0] + 1)])
    sc.send([feed.frame(1, [quote(alias), quote(alias)])])
    sc.host_clear(d.symbol)
    sc.send([feed.frame(0, [quote(d)]), feed.frame(1, [quote(alias)])])
    check_slot("after the host clears")
    close(sc, items + [d, alias], partitions=(0, 1))


# -----------------------------------------------------------------------------
# Handover point set by the marker or the symbol field
# -----------------------------------------------------------------------------

T_MARKER_FIRST = 10
T_MARKER_LAST = 11
T_MARKER_SYMBOL = 12

# the marker (field 1) ends at byte 12 and the symbol at byte 28, so H = 28; fields 4
# to 6 end after it and are absent
MARKER_FIRST_FIELDS = {
    0: (1, 24, 4, KIND_SYMBOL, 0, 0),
    1: (1, 8, 4, KIND_FP32, 0, 0),
    2: (1, 12, 8, KIND_SIGNED, 1, 8),
    3: (1, 20, 8, KIND_UNSIGNED, 0, 20),
    4: (1, 24, 8, KIND_UNSIGNED, 0, 0),
    5: (1, 26, 4, KIND_FP32, 0, 0),
    6: (1, 40, 4, KIND_FP32, 0, 0),
    7: (1, 4, 4, KIND_FP32, 1, 0),
}
# the marker is an 8-byte field in the last bytes of a 64-byte message
MARKER_LAST_FIELDS = {
    0: (1, 4, 4, KIND_SYMBOL, 1, 2),
    1: (1, 56, 8, KIND_SIGNED, 0, 31),
    2: (1, 9, 8, KIND_UNSIGNED, 1, 0),
    3: (1, 30, 4, KIND_FP32, 0, 0),
    4: (1, 52, 8, KIND_SIGNED, 0, 4),
    5: (1, 60, 4, KIND_FP32, 1, 0),
    6: (1, 17, 4, KIND_SIGNED, 0, 0),
    7: (1, 44, 8, KIND_UNSIGNED, 1, 63),
}
# the symbol is its own marker, so H = 8: only fields within bytes 4 to 7 are present
MARKER_SYMBOL_FIELDS = {
    0: (1, 4, 4, KIND_SYMBOL, 0, 0),
    1: (1, 4, 4, KIND_FP32, 0, 0),
    2: (1, 4, 4, KIND_SIGNED, 1, 7),
    3: (1, 5, 4, KIND_UNSIGNED, 0, 0),
    4: (1, 4, 8, KIND_UNSIGNED, 0, 0),
    5: (1, 8, 4, KIND_FP32, 0, 0),
    6: (1, 12, 4, KIND_FP32, 0, 0),
    7: (1, 60, 4, KIND_FP32, 0, 0),
}
# Fields 8 to 11 end past byte 64, so they are never present. Their ends need seven
# bits, and a six-bit sum would wrap them to bytes 3 to 7.
BEYOND_FIELDS = {
    8: (1, 57, 8, KIND_UNSIGNED, 0, 0),
    9: (1, 60, 8, KIND_SIGNED, 1, 0),
    10: (1, 63, 4, KIND_FP32, 0, 0),
    11: (1, 61, 4, KIND_UNSIGNED, 0, 0),
}
for _layout in (MARKER_FIRST_FIELDS, MARKER_LAST_FIELDS, MARKER_SYMBOL_FIELDS):
    _layout.update(BEYOND_FIELDS)

# a symbol field or a marker that ends past byte 64 puts H beyond every LENGTH
T_SYMBOL_BEYOND = 13
T_MARKER_BEYOND = 14
SYMBOL_BEYOND_FIELDS = {0: (1, 62, 4, KIND_SYMBOL, 0, 0), 1: (1, 8, 4, KIND_FP32, 0, 0)}
MARKER_BEYOND_FIELDS = {0: (1, 4, 4, KIND_SYMBOL, 0, 0), 1: (1, 60, 8, KIND_UNSIGNED, 0, 0)}

MARKER_UPDATES = {w: (pf.U["store"], w + 1, 0, 0) for w in range(7)}
MARKER_UPDATES[7] = (pf.U["store"], 0, 0, 0)
MARKER_UPDATES[8] = (pf.U["ewma"], 2, 0x3EAB, 0x3F2B)
for _f in BEYOND_FIELDS:
    MARKER_UPDATES[_f + 1] = (pf.U["store"], _f, 0, 0)

# feature k of the list sets bit k of the score when it is missing
MARKER_FEATURES = [(pf.F_COPY, f, 0) for f in range(8)] + [
    (pf.F_COPY, BEFORE + 0, 0), (pf.F_COPY, AFTER + 1, 0), (pf.F_COPY, AFTER + 3, 0),
    (pf.F_COPY, BEFORE + 8, 0), (pf.F_COPY, AFTER + 8, 0), (pf.F_DELTA, 1, BEFORE + 1),
    (pf.F_COPY, 63, 0),
] + [(pf.F_COPY, f, 0) for f in BEYOND_FIELDS]


def marker_message(msg_type, item, rng):
    layout, length = {T_MARKER_FIRST: (MARKER_FIRST_FIELDS, 48),
                      T_MARKER_LAST: (MARKER_LAST_FIELDS, 64),
                      T_MARKER_SYMBOL: (MARKER_SYMBOL_FIELDS, 64)}[msg_type]
    msg = Message(msg_type, length, rng.randint(0, 255))
    for offset in range(4, length):
        msg.data[offset] = rng.randint(0, 255)
    _, offset, _, _, big_endian, _ = layout[0]
    msg.put(offset, 4, item.symbol, big_endian=bool(big_endian))
    if msg_type == T_MARKER_FIRST:
        msg.put(8, 4, F(rng.uniform(-100.0, 100.0)))
    return msg


def handover(msg_type):
    return {T_MARKER_FIRST: 28, T_MARKER_LAST: 64, T_MARKER_SYMBOL: 8}[msg_type]


@test
def test_marker_handover(sc):
    """Handover points set by a symbol field that ends after the marker, by an 8-byte
    marker in the last bytes of the message and by a symbol field that is its own
    marker. Fields that end at the handover point are present and those that end after
    it are absent, overlapping fields included, as the mask of missing features in the
    score and the stored words show. Frames that end before their IPv4 total length
    with exactly byte H - 1 of their last message, in every byte lane, must evaluate
    that message and retract its signal, and frames one byte shorter must not evaluate
    it. The instrument then reads its state from before the failing packet."""
    rng = random.Random(324)
    items = same_partition(sc, 3)
    a, b, lead_item = items
    feed = pf.Feed()

    def tables(scenario):
        message_type(scenario, T_MARKER_FIRST, MARKER_FIRST_FIELDS, MARKER_UPDATES, marker=1)
        message_type(scenario, T_MARKER_LAST, MARKER_LAST_FIELDS, MARKER_UPDATES, marker=1)
        message_type(scenario, T_MARKER_SYMBOL, MARKER_SYMBOL_FIELDS, MARKER_UPDATES,
                     marker=0)
        message_type(scenario, T_SYMBOL_BEYOND, SYMBOL_BEYOND_FIELDS, MARKER_UPDATES,
                     marker=1)
        message_type(scenario, T_MARKER_BEYOND, MARKER_BEYOND_FIELDS, MARKER_UPDATES,
                     marker=1)
        feature_program(scenario, mask_program(MARKER_FEATURES))

    pf.bring_up(sc, items, image=mask_image(len(MARKER_FEATURES)), tables=tables)
    for item in items:
        thresholds(sc, item, (fp.NEG_ZERO, fp.NEG_INF))
    kinds = [T_MARKER_FIRST, T_MARKER_LAST, T_MARKER_SYMBOL]

    sc.comment("whole messages of each layout, in every byte lane")
    for k in range(8):
        lead = pf.status(lead_item, rng, length=16 + k)
        messages = [marker_message(kinds[(k + m) % 3], a if m % 2 else b, rng)
                    for m in range(4)]
        sc.send([feed.frame(0, [lead] + messages)])
        sc.check_state(a.symbol, f"a after packet {k}")
        sc.check_state(b.symbol, f"b after packet {k}", settle=0)

    sc.comment("symbol fields and markers that end past byte 64 (MSG_FORMAT)")
    for k in range(4):
        skipped = []
        for msg_type in (T_SYMBOL_BEYOND, T_MARKER_BEYOND):
            msg = Message(msg_type, 64 - 8 * k, rng.randint(0, 255))
            for offset in range(4, len(msg.data)):
                msg.data[offset] = rng.randint(0, 255)
            msg.put(4, 4, a.symbol)
            skipped.append(msg)
        lead = pf.status(lead_item, rng, length=16 + 2 * k)
        sc.send([feed.frame(0, [lead, skipped[0], marker_message(T_MARKER_SYMBOL, a, rng),
                                skipped[1]])])
    sc.check_state(a.symbol, "a after the skipped layouts")

    sc.comment("frames that end at byte H - 1 of their last message and one byte before")
    for k in range(24):
        msg_type = kinds[k % 3]
        shift = (k // 3) % 8
        lead = pf.status(lead_item, rng, length=16 + shift)
        first = marker_message(kinds[(k + 1) % 3], b, rng)
        last = marker_message(msg_type, a, rng)
        messages = [lead, first, last]
        whole = feed.frame(0, messages, advance=False)
        start = len(whole.data) - len(last.data)
        for cut in (0, 1):
            end = start + handover(msg_type) - cut
            sc.send([feed.frame(0, messages, advance=False, truncate=end)])
        sc.check_state(a.symbol, f"a after cut {k}")
        sc.send([feed.frame(0, [marker_message(msg_type, a, rng)])])
    close(sc, items, partitions=(0,))


# -----------------------------------------------------------------------------
# Exact features of back-to-back updates at line rate
# -----------------------------------------------------------------------------

T_RUN_UPDATE = 13
T_RUN_EVALUATE = 14

# the two types differ only in the scale of field 2, so a layout taken from the
# message before shows in the words
RUN_FRAC = {T_RUN_UPDATE: 10, T_RUN_EVALUATE: 3}
RUN_FIELDS = {msg_type: {0: (1, 4, 4, KIND_SYMBOL, 0, 0), 1: (1, 8, 4, KIND_FP32, 0, 0),
                         2: (1, 12, 4, KIND_UNSIGNED, 1, frac)}
              for msg_type, frac in RUN_FRAC.items()}
RUN_COEFFICIENTS = {0: (0x3EAB, 0x3F2B), 3: (0x3F01, 0x3E4D)}
RUN_UPDATES = {
    0: (pf.U["ewma"], 1, 0x3EAB, 0x3F2B),
    1: (pf.U["max"], 2, 0, 0),
    2: (pf.U["store"], 1, 0, 0),
    3: (pf.U["ewma"], 2, 0x3F01, 0x3E4D),
}
RUN_FEATURES = {
    1: (pf.F_COPY, BEFORE + 0, 0),
    2: (pf.F_COPY, AFTER + 0, 0),
    3: (pf.F_DELTA, 1, BEFORE + 0),
    4: (pf.F_COPY, AFTER + 3, 0),
    5: (pf.F_IMB, 1, BEFORE + 2),
    6: (pf.F_MAX, BEFORE + 1, 2),
    7: (pf.F_COPY, BEFORE + 3, 0),
    8: (pf.F_DELTA, BEFORE + 0, BEFORE + 3),
}


def run_update(words, x1, x2):
    """Next words of the run update program, None for a missing word."""
    after = list(words)
    for w, x in ((0, x1), (3, x2)):
        if words[w] is None:
            after[w] = x
        else:
            alpha, beta = (fp.bf16_to_f32(half) for half in RUN_COEFFICIENTS[w])
            after[w] = fp.mul_add(beta, words[w], fp.mul(alpha, x)[0])[0]
    after[1] = x2 if words[1] is None else maximum(words[1], x2)
    after[2] = x1
    return after


def run_features(before, after, x1, x2):
    values = {1: before[0], 2: after[0], 4: after[3], 7: before[3]}
    if before[0] is not None:
        values[3] = fp.sub(x1, before[0])[0]
    if before[2] is not None:
        values[5] = imbalance(x1, before[2])
    if before[1] is not None:
        values[6] = maximum(before[1], x2)
    if before[0] is not None and before[3] is not None:
        values[8] = fp.sub(before[0], before[3])[0]
    return values


@test
def test_feature_back_to_back(sc):
    """Frames of 90 16-byte messages at line rate update EWMA, maximum and store words
    of one instrument back to back, of two in turn and of three in rotation, and every
    eighth message (every second with 16 lanes, at the tree issue rate) evaluates
    features on the words before and after it. Its feature
    values are placed exactly among the thresholds of probe trees, as in
    test_feature_exact, so a word that the update pipeline forwards a message
    late or early changes the score."""
    rng = random.Random(325)
    items = same_partition(sc, 3)
    feed = pf.Feed()

    patterns = [[0], [0, 1], [0, 1, 2], [0, 0, 1], [1, 0, 0, 2]]
    period = 2 if sc.lanes == 16 else 8
    words = {item.symbol: [None] * 4 for item in items}
    frames = []
    targets = {j: [] for j in RUN_FEATURES}
    for pattern in patterns:
        messages = []
        for m in range(90):
            item = items[pattern[m % len(pattern)]]
            evaluate = m % period == period - 1
            msg_type = T_RUN_EVALUATE if evaluate else T_RUN_UPDATE
            x1 = rng.getrandbits(1) << 31 | rng.randint(120, 134) << 23 | rng.getrandbits(23)
            raw2 = rng.getrandbits(32)
            x2 = fp.from_fixed(raw2, False, False, RUN_FRAC[msg_type])
            before = words[item.symbol]
            after = run_update(before, x1, x2)
            if evaluate:
                for j, bits in run_features(before, after, x1, x2).items():
                    if bits is not None and not fp.is_nan(bits):
                        targets[j].append(bits)
            words[item.symbol] = after
            msg = Message(msg_type, 16, 0)
            msg.put(4, 4, item.symbol)
            msg.put(8, 4, x1)
            msg.put(12, 4, raw2, big_endian=True)
            messages.append(msg)
        frames.append(messages)

    image = ModelImage()
    trees = iter(PROBE_TREES + [t for t in range(128) if t not in PROBE_TREES])
    for j in RUN_FEATURES:
        unique = list(dict.fromkeys(targets[j]))
        for part in range(0, len(unique), 31):
            probe_tree(image, next(trees), SPREAD_INDICES[12 + j], unique[part:part + 31], rng)

    def tables(scenario):
        message_type(scenario, T_RUN_UPDATE, RUN_FIELDS[T_RUN_UPDATE], RUN_UPDATES,
                     evaluate=0, marker=2)
        message_type(scenario, T_RUN_EVALUATE, RUN_FIELDS[T_RUN_EVALUATE], RUN_UPDATES,
                     marker=2)
        feature_program(scenario, {SPREAD_INDICES[12 + j]: feature
                                   for j, feature in RUN_FEATURES.items()})

    pf.bring_up(sc, items, image=image, tables=tables)
    for item in items:
        thresholds(sc, item, ALWAYS_HIGH)
    for k, messages in enumerate(frames):
        sc.send([feed.frame(0, messages)])
        for item in items:
            sc.check_state(item.symbol, f"after frame {k}", settle=1000 if item is items[0]
                           else 0)
    close(sc, items, partitions=(0,))
