# =============================================================================
# profile.py : standard configuration, model image and traffic
# =============================================================================

import random

from . import fp
from . import regs
from .engine import ModelImage, KIND_FP32, KIND_SIGNED, KIND_SYMBOL, KIND_UNSIGNED
from .frames import Message, build_frame, packet_payload

# -----------------------------------------------------------------------------
# Message types
# -----------------------------------------------------------------------------

T_QUOTE = 1      # 32 bytes, evaluates
T_TRADE = 2      # 24 bytes, evaluates
T_SNAPSHOT = 3   # 40 bytes, snapshot
T_TICK = 4       # 16 bytes, evaluates
T_STATUS = 5     # 16 bytes, update only
T_WIDE = 6       # 64 bytes, symbol last, evaluates
T_NO_SYMBOL = 7  # symbol field not valid
T_LONG = 8       # handover beyond short messages
T_SPECIAL = 9    # 16 bytes, raw FP32 feature for special values

# field: (offset, size, kind, big_endian, frac)
FIELDS = {
    T_QUOTE: {0: (4, 4, KIND_SYMBOL, 0, 0), 1: (8, 8, KIND_SIGNED, 0, 16),
              2: (16, 8, KIND_SIGNED, 0, 16), 3: (24, 4, KIND_UNSIGNED, 0, 0),
              4: (28, 4, KIND_UNSIGNED, 1, 0)},
    T_TRADE: {0: (4, 4, KIND_SYMBOL, 1, 0), 1: (8, 4, KIND_FP32, 0, 0),
              2: (12, 4, KIND_SIGNED, 1, 2), 3: (16, 4, KIND_UNSIGNED, 0, 0),
              4: (20, 4, KIND_UNSIGNED, 0, 0)},
    T_SNAPSHOT: {0: (4, 4, KIND_SYMBOL, 0, 0), 1: (8, 8, KIND_SIGNED, 0, 16),
                 2: (16, 8, KIND_SIGNED, 0, 16), 3: (24, 4, KIND_UNSIGNED, 0, 0),
                 4: (28, 4, KIND_UNSIGNED, 1, 0), 5: (32, 4, KIND_FP32, 0, 0)},
    T_TICK: {0: (4, 4, KIND_SYMBOL, 0, 0), 1: (8, 4, KIND_FP32, 0, 0),
             2: (12, 4, KIND_UNSIGNED, 0, 0), 3: (8, 8, KIND_SIGNED, 0, 40)},
    T_STATUS: {0: (4, 4, KIND_SYMBOL, 0, 0), 1: (8, 4, KIND_UNSIGNED, 0, 3)},
    T_WIDE: {0: (60, 4, KIND_SYMBOL, 0, 0), 1: (4, 8, KIND_UNSIGNED, 1, 32),
             2: (12, 8, KIND_SIGNED, 0, 63), 3: (20, 4, KIND_FP32, 0, 0),
             4: (24, 8, KIND_FP32, 0, 0), 5: (32, 4, KIND_SIGNED, 0, 0),
             6: (36, 8, KIND_SIGNED, 1, 0), 7: (44, 8, KIND_UNSIGNED, 0, 8),
             8: (52, 4, KIND_SYMBOL, 0, 0)},
    T_NO_SYMBOL: {1: (8, 4, KIND_UNSIGNED, 0, 0)},
    T_LONG: {0: (4, 4, KIND_SYMBOL, 0, 0), 1: (36, 4, KIND_UNSIGNED, 0, 0)},
    T_SPECIAL: {0: (4, 4, KIND_SYMBOL, 0, 0), 1: (8, 4, KIND_FP32, 0, 0),
                2: (12, 4, KIND_FP32, 0, 0)},
}

# type: (evaluate, snapshot, symbol field, marker field)
TYPES = {
    T_QUOTE: (1, 0, 0, 4), T_TRADE: (1, 0, 0, 3), T_SNAPSHOT: (0, 1, 0, 5),
    T_TICK: (1, 0, 0, 2), T_STATUS: (0, 0, 0, 1), T_WIDE: (1, 0, 0, 0),
    T_NO_SYMBOL: (1, 0, 0, 1), T_LONG: (1, 0, 0, 1), T_SPECIAL: (1, 0, 0, 2),
}

LENGTH = {T_QUOTE: 32, T_TRADE: 24, T_SNAPSHOT: 40, T_TICK: 16, T_STATUS: 16, T_WIDE: 64,
          T_NO_SYMBOL: 16, T_LONG: 32, T_SPECIAL: 32}

ALPHA_QUARTER = 0x3E80
BETA_THREE_QUARTERS = 0x3F40
ALPHA_EIGHTH = 0x3E00
BETA_SEVEN_EIGHTHS = 0x3F60
HALF = 0x3F00
ALPHA_TENTH = 0x3DCD
BETA_NINE_TENTHS = 0x3F66

U = dict(none=0, store=1, min=2, max=3, ewma=4)

# type: {word: (op, source, alpha, beta)}
UPDATES = {
    T_QUOTE: {0: ("store", 1), 1: ("store", 2), 2: ("ewma", 1, ALPHA_QUARTER, BETA_THREE_QUARTERS),
              3: ("min", 1), 4: ("max", 2), 13: ("store", 3), 14: ("store", 4),
              15: ("ewma", 3, ALPHA_TENTH, BETA_NINE_TENTHS)},
    T_TRADE: {5: ("store", 1), 6: ("ewma", 1, ALPHA_EIGHTH, BETA_SEVEN_EIGHTHS),
              7: ("ewma", 2, HALF, HALF), 8: ("max", 1), 9: ("min", 1), 4: ("store", 4)},
    T_SNAPSHOT: {0: ("store", 1), 1: ("store", 2), 2: ("ewma", 1, ALPHA_QUARTER,
                                                        BETA_THREE_QUARTERS),
                 12: ("store", 5), 13: ("store", 3), 14: ("store", 4), 5: ("store", 5)},
    T_TICK: {5: ("store", 1), 6: ("ewma", 1, ALPHA_EIGHTH, BETA_SEVEN_EIGHTHS), 8: ("max", 1),
             9: ("min", 1), 7: ("ewma", 2, HALF, HALF)},
    T_STATUS: {10: ("store", 1), 12: ("ewma", 1, ALPHA_TENTH, BETA_NINE_TENTHS),
               11: ("max", 1)},
    T_WIDE: {11: ("store", 3), 10: ("ewma", 1, ALPHA_TENTH, BETA_NINE_TENTHS), 3: ("min", 5)},
    T_SPECIAL: {5: ("store", 1), 8: ("max", 2), 9: ("min", 2)},
}

# feature: (op, a, b); a: 0-15 field, 16-31 word before, 32-47 word after, 48-63 missing
F_OFF, F_COPY, F_DELTA, F_MIN, F_MAX, F_IMB = range(6)
BEFORE = 16
AFTER = 32
FEATURE_PROGRAM = {
    0: (F_DELTA, 1, BEFORE + 5), 1: (F_COPY, 1, 0), 2: (F_COPY, 2, 0),
    3: (F_DELTA, 2, 1), 4: (F_IMB, 3, 4), 5: (F_COPY, AFTER + 2, 0),
    6: (F_DELTA, 1, BEFORE + 2), 7: (F_MIN, 1, BEFORE + 3), 8: (F_MAX, 2, BEFORE + 4),
    9: (F_COPY, AFTER + 6, 0), 10: (F_DELTA, 1, BEFORE + 0), 11: (F_IMB, BEFORE + 13, BEFORE + 14),
    12: (F_COPY, AFTER + 7, 0), 13: (F_COPY, 3, 0), 14: (F_COPY, 0, 0), 15: (F_COPY, 48, 0),
    16: (F_DELTA, AFTER + 1, 1), 17: (F_COPY, AFTER + 12, 0), 18: (F_DELTA, 2, BEFORE + 1),
    19: (F_MAX, 1, 2), 20: (F_MIN, 3, 4), 21: (F_COPY, AFTER + 15, 0),
    22: (F_COPY, BEFORE + 10, 0), 23: (F_COPY, AFTER + 11, 0), 24: (F_COPY, AFTER + 5, 0),
    25: (F_DELTA, AFTER + 5, 16 + 6), 26: (F_COPY, 2, 0), 27: (F_IMB, 1, 2),
    28: (F_COPY, AFTER + 8, 0), 29: (F_COPY, AFTER + 9, 0), 30: (F_DELTA, 1, 2),
    31: (F_OFF, 0, 0),
}


def feature_program():
    rng = random.Random(0x5EED)
    program = {}
    for j in range(64):
        if j in FEATURE_PROGRAM:
            program[j] = FEATURE_PROGRAM[j]
        else:
            program[j] = (rng.randint(1, 5), rng.randint(0, 47), rng.randint(0, 31))
    return program


# features the trees test and a typical threshold range for each
TREE_FEATURES = {0: (-1.0, 1.0), 1: (95.0, 105.0), 2: (95.0, 105.0), 3: (-0.5, 2.0),
                 4: (-0.5, 0.5), 5: (95.0, 105.0), 6: (-2.0, 2.0), 7: (95.0, 102.0),
                 9: (95.0, 105.0), 10: (-2.0, 2.0), 11: (-0.5, 0.5), 13: (100.0, 900.0),
                 19: (95.0, 105.0), 24: (95.0, 105.0), 25: (-1.0, 1.0), 27: (-0.1, 0.1),
                 30: (-2.0, 2.0)}

# -----------------------------------------------------------------------------
# Instruments
# -----------------------------------------------------------------------------


class Instrument:
    def __init__(self, symbol, slot, partition):
        self.symbol = symbol
        self.slot = slot
        self.partition = partition
        self.price = 100.0
        self.upper = 0.35
        self.lower = -0.35


def instruments(count, capacity, seed=7):
    rng = random.Random(seed)
    out = []
    slots = set()
    for k in range(count):
        slot = (k * 97 + 5) % capacity
        while slot in slots:
            slot = (slot + 1) % capacity
        slots.add(slot)
        item = Instrument(1000 + 37 * k, slot, k % 3)
        item.price = 100.0 + rng.uniform(-3, 3)
        item.upper = 0.3 + rng.uniform(0.0, 0.2)
        item.lower = -0.3 - rng.uniform(0.0, 0.2)
        out.append(item)
    return out


# -----------------------------------------------------------------------------
# Model images
# -----------------------------------------------------------------------------


def model_image(seed, full_trees=2, sparse_trees=40, leaf_scale=0.125):
    """Trees 0..full_trees-1 fully populated, the next sparse_trees with two node
    levels and the leaves their all-zero lower nodes can reach, the rest empty.
    The image is kept small because every non-zero word costs host writes."""
    rng = random.Random(seed)
    image = ModelImage()
    features = sorted(TREE_FEATURES)

    def node(tree, index):
        feature = rng.choice(features)
        low, high = TREE_FEATURES[feature]
        image.threshold[tree][index] = fp.from_float(rng.uniform(low, high))
        image.ctrl[tree][index] = feature | rng.randint(0, 1) << 8

    def leaf_value():
        if rng.random() < 0.5:
            return fp.from_float(rng.uniform(-leaf_scale, leaf_scale))
        return fp.from_float(rng.randint(-128, 128) / 1024.0)

    for tree in range(full_trees):
        for index in range(63):
            node(tree, index)
        for leaf in range(64):
            image.leaf[tree][leaf] = leaf_value()
    # trees spread over the lanes and issue slots
    for k in range(sparse_trees):
        tree = full_trees + (k * 3) % (128 - full_trees)
        for index in range(3):
            node(tree, index)
        for position in range(4):
            image.leaf[tree][16 * position] = leaf_value()
            image.leaf[tree][16 * position + 15] = leaf_value()
    return image


# -----------------------------------------------------------------------------
# Host configuration
# -----------------------------------------------------------------------------

FILTERS = [(0x0A010203, 5000), (0xEF010101, 6000)]


def configure(scenario, items, filters=FILTERS, thresholds=True):
    write = scenario.write
    for i, (address, port) in enumerate(filters):
        write(regs.filter_addr(i), address)
        write(regs.filter_port(i), port | 1 << 31)
    for msg_type, (evaluate, snapshot, symbol, marker) in TYPES.items():
        write(regs.type_addr(msg_type), regs.encode_type(1, evaluate, snapshot, symbol, marker))
    for msg_type, fields in FIELDS.items():
        for f, (offset, size, kind, big_endian, frac) in fields.items():
            write(regs.field_addr(msg_type, f),
                  regs.encode_field(1, offset, size == 8, kind, big_endian, frac))
    for msg_type, words in UPDATES.items():
        for w, entry in words.items():
            op, source = U[entry[0]], entry[1]
            alpha, beta = (entry[2], entry[3]) if len(entry) > 2 else (0, 0)
            write(regs.update_addr(msg_type, w), regs.encode_update0(op, source))
            if alpha or beta:
                write(regs.update_addr(msg_type, w) + 4, regs.encode_update1(alpha, beta))
    for j, (op, a, b) in feature_program().items():
        if op:
            write(regs.feature_addr(j), regs.encode_feature(op, a, b))
    for item in items:
        map_symbol(scenario, item.symbol, item.slot, item.partition)
        if thresholds:
            set_thresholds(scenario, item.slot, fp.from_float(item.upper),
                           fp.from_float(item.lower))


def map_symbol(scenario, symbol, slot, partition, valid=True):
    scenario.write(regs.SYMBOL_INDEX, symbol)
    scenario.write(regs.SYMBOL_ENTRY, regs.encode_symbol(valid, slot, partition))


def set_thresholds(scenario, slot, upper, lower):
    scenario.write(regs.THR_UPPER, upper)
    scenario.write(regs.THR_LOWER, lower)
    scenario.write(regs.THR_INSTR, slot)


def bring_up(scenario, items, seed=11, slot=1, image=None, enable=True, tables=None):
    """Initialization, configuration, a verified model in slot 1, activation, enable."""
    scenario.wait_init()
    scenario.read(regs.ID, "ID")
    scenario.read(regs.VERSION, "VERSION")
    configure(scenario, items)
    if tables:
        tables(scenario)
    image = model_image(seed) if image is None else image
    scenario.load_model(slot, image)
    scenario.verify(True)
    scenario.activate()
    if enable:
        scenario.set_enable(True)
    return image


# -----------------------------------------------------------------------------
# Messages
# -----------------------------------------------------------------------------


def fixed(value, frac):
    return int(round(value * (1 << frac)))


def quote(item, rng, bid=None, ask=None, length=None):
    item.price += rng.uniform(-0.8, 0.8)
    bid = item.price - rng.uniform(0.01, 0.2) if bid is None else bid
    ask = item.price + rng.uniform(0.01, 0.2) if ask is None else ask
    msg = Message(T_QUOTE, length or LENGTH[T_QUOTE], rng.randint(0, 255))
    msg.put(4, 4, item.symbol)
    msg.put(8, 8, fixed(bid, 16))
    msg.put(16, 8, fixed(ask, 16))
    msg.put(24, 4, rng.randint(1, 1000))
    msg.put(28, 4, rng.randint(1, 1000), big_endian=True)
    return msg


def trade(item, rng, price=None, quantity=None, length=None):
    item.price += rng.uniform(-0.5, 0.5)
    msg = Message(T_TRADE, length or LENGTH[T_TRADE], rng.randint(0, 255))
    msg.put(4, 4, item.symbol, big_endian=True)
    msg.put(8, 4, fp.from_float(item.price if price is None else price))
    msg.put(12, 4, fixed(rng.uniform(-500, 500) if quantity is None else quantity, 2),
            big_endian=True)
    msg.put(16, 4, rng.randint(0, 3))
    msg.put(20, 4, rng.randint(0, 2**32 - 1))
    return msg


def snapshot(item, rng):
    msg = Message(T_SNAPSHOT, LENGTH[T_SNAPSHOT], rng.randint(0, 255))
    msg.put(4, 4, item.symbol)
    msg.put(8, 8, fixed(item.price - 0.05, 16))
    msg.put(16, 8, fixed(item.price + 0.05, 16))
    msg.put(24, 4, rng.randint(1, 1000))
    msg.put(28, 4, rng.randint(1, 1000), big_endian=True)
    msg.put(32, 4, fp.from_float(item.price))
    return msg


def tick(item, rng, price_bits=None, length=None):
    item.price += rng.uniform(-0.5, 0.5)
    msg = Message(T_TICK, length or LENGTH[T_TICK], rng.randint(0, 255))
    msg.put(4, 4, item.symbol)
    msg.put(8, 4, fp.from_float(item.price) if price_bits is None else price_bits)
    msg.put(12, 4, rng.randint(0, 5000))
    return msg


def status(item, rng, length=None):
    msg = Message(T_STATUS, length or LENGTH[T_STATUS], rng.randint(0, 255))
    msg.put(4, 4, item.symbol)
    msg.put(8, 4, rng.randint(0, 2**32 - 1))
    return msg


def wide(item, rng):
    msg = Message(T_WIDE, LENGTH[T_WIDE], rng.randint(0, 255))
    msg.put(60, 4, item.symbol)
    msg.put(4, 8, rng.randint(0, 2**64 - 1), big_endian=True)
    msg.put(12, 8, rng.randint(-2**63, 2**63 - 1))
    msg.put(20, 4, fp.from_float(rng.uniform(-10, 10)))
    msg.put(24, 8, rng.randint(0, 2**64 - 1))
    msg.put(32, 4, rng.randint(-2**31, 2**31 - 1))
    msg.put(36, 8, rng.randint(-2**63, 2**63 - 1), big_endian=True)
    msg.put(44, 8, rng.randint(0, 2**64 - 1))
    msg.put(52, 4, rng.randint(0, 2**32 - 1))
    return msg


def special(item, rng, a_bits, b_bits):
    msg = Message(T_SPECIAL, LENGTH[T_SPECIAL], rng.randint(0, 255))
    msg.put(4, 4, item.symbol)
    msg.put(8, 4, a_bits)
    msg.put(12, 4, b_bits)
    return msg


def evaluating(item, rng, kind=None):
    kind = kind or rng.choice([T_QUOTE, T_QUOTE, T_TRADE, T_TICK, T_WIDE])
    return {T_QUOTE: quote, T_TRADE: trade, T_TICK: tick, T_WIDE: wide}[kind](item, rng)


# -----------------------------------------------------------------------------
# Packets
# -----------------------------------------------------------------------------


class Feed:
    """Per-partition sequence numbers of the sending side."""

    def __init__(self, start=1):
        self.next = [start + 1000 * p for p in range(16)]

    def frame(self, partition, messages, advance=True, sequence=None, count=None, reset=False,
              trailer=b"", **frame_args):
        seq = self.next[partition] if sequence is None else sequence
        payload = packet_payload(partition, seq, messages, count=count, reset=reset,
                                 trailer=trailer)
        if advance:
            self.next[partition] = seq + len(messages)
        return build_frame(payload, **frame_args)
