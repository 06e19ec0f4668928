# =============================================================================
# table_conversion_tests.py : type and field tables, conversion, update program
# =============================================================================

import random

from . import fp
from . import profile as pf
from . import regs
from .edge_tests import (CORNERS_32, CORNERS_64, EDGE_VALUES, feature_program, message_type,
                         rank_image)
from .engine import KIND_FP32, KIND_SIGNED, KIND_SYMBOL, KIND_UNSIGNED
from .error_tests import drain_faults
from .frames import MODE_BURST, MODE_LINE, Message
from .tests import ALWAYS_HIGH, close, same_partition, test, thresholds
from .value_tests import AFTER, SPREAD_INDICES, mask_image, mask_program

# feature k of the list sets bit k of the score when it is missing or a NaN
FIELD_MASK_FEATURES = [(pf.F_COPY, f, 0) for f in range(16)] + [
    (pf.F_COPY, AFTER + w, 0) for w in range(8)]

COEFFICIENTS = [0x3F00, 0x3E80, 0x3F40, 0x3DCD, 0x3F66, 0xBF00, 0x0000, 0x8000, 0x7F80,
                0xFF80, 0x7FC0, 0x7F81, 0x0001, 0x7F7F, 0x4000, 0x3FFF]

FRAC_CORNERS = [0, 1, 2, 23, 24, 31, 32, 33, 40, 52, 53, 62, 63]
UNKNOWN_SYMBOL = 9999
UNKNOWN_TYPE = 200

# byte lane of the first payload byte after the packet header, without a VLAN tag
PAYLOAD_LANE = (42 + 16) % 8

# defined bits of the table words
TYPE_DEFINED = 0xFF7
FIELD_DEFINED = 0x1FFFF
UPDATE_OP_DEFINED = 0xF7
FEATURE_DEFINED = 0x3FFF


def field_end(layout):
    return layout[1] + layout[2]


def usable(layout):
    if layout is None:
        return False
    valid, offset, size, kind, _, _ = layout
    return bool(valid) and offset >= 4 and not (kind in (KIND_FP32, KIND_SYMBOL) and size == 8)


def handover_of(kind_reg, fields):
    """Handover point of a type, or None when the symbol or marker field is not usable
    or the symbol field is not of the symbol kind."""
    _, _, _, symbol, marker = kind_reg
    symbol_layout, marker_layout = fields.get(symbol), fields.get(marker)
    if not usable(symbol_layout) or not usable(marker_layout):
        return None
    if symbol_layout[3] != KIND_SYMBOL:
        return None
    return max(field_end(symbol_layout), field_end(marker_layout))


def corner_value(layout, rng):
    _, _, size, kind, _, _ = layout
    if kind == KIND_FP32:
        return rng.choice(EDGE_VALUES)
    if rng.random() < 0.25:
        return rng.getrandbits(8 * size)
    return rng.choice(CORNERS_64 if size == 8 else CORNERS_32)


def fill_message(msg_type, length, fields, symbol_field, symbol, rng):
    """Random bytes, corner values in the fields that fit, and the symbol last so that
    an overlapping field cannot hide it."""
    msg = Message(msg_type, length, rng.randint(0, 255))
    for offset in range(4, length):
        msg.data[offset] = rng.getrandbits(8)
    order = list(fields.items())
    rng.shuffle(order)
    for f, layout in order:
        if layout is None or f == symbol_field or layout[1] < 4 or field_end(layout) > length:
            continue
        if rng.random() < 0.7:
            msg.put(layout[1], layout[2], corner_value(layout, rng),
                    big_endian=bool(layout[4]))
    layout = fields.get(symbol_field)
    if layout is not None and layout[1] >= 4 and layout[1] + 4 <= length:
        msg.put(layout[1], 4, symbol, big_endian=bool(layout[4]))
    return msg


# -----------------------------------------------------------------------------
# Random layouts redrawn between packets
# -----------------------------------------------------------------------------


def random_layout(rng):
    """A field layout of any kind, size, byte order and scale, with offsets biased to
    the end of a 64-byte message and a few that are not usable."""
    roll = rng.random()
    if roll < 0.08:
        offset = rng.randint(0, 3)
    elif roll < 0.4:
        offset = rng.randint(52, 63)
    else:
        offset = rng.randint(4, 63)
    kind = rng.randint(0, 3)
    size = 8 if rng.random() < (0.15 if kind in (KIND_FP32, KIND_SYMBOL) else 0.5) else 4
    frac = rng.choice(FRAC_CORNERS) if rng.random() < 0.6 else rng.randint(0, 63)
    valid = int(rng.random() < 0.9)
    return (valid, offset, size, kind, rng.randint(0, 1), frac)


def random_type(rng):
    fields = {f: (random_layout(rng) if rng.random() < 0.85 else None) for f in range(16)}
    symbol = rng.randint(0, 15)
    marker = rng.randint(0, 15) if rng.random() < 0.8 else symbol
    # most types get a usable symbol field and marker, so that messages resolve
    if rng.random() < 0.92:
        fields[symbol] = (1, rng.randint(4, 60), 4, KIND_SYMBOL, rng.randint(0, 1),
                          rng.choice(FRAC_CORNERS))
    if marker != symbol and rng.random() < 0.9:
        size = rng.choice([4, 8])
        kind = rng.choice([KIND_UNSIGNED, KIND_SIGNED]) if size == 8 else rng.randint(0, 3)
        fields[marker] = (1, rng.randint(4, 64 - size), size, kind, rng.randint(0, 1),
                          rng.randint(0, 63))
    snapshot = int(rng.random() < 0.25)
    kind_reg = (int(rng.random() < 0.93), int(rng.random() < 0.35), snapshot, symbol, marker)
    present = [f for f, layout in fields.items() if usable(layout)]
    updates = {}
    for w in range(16):
        op = rng.choice([0, 1, 1, 2, 3, 4, 4, 5, 6, 7])
        source = rng.choice(present) if present and rng.random() < 0.7 else rng.randint(0, 15)
        updates[w] = (op, source, rng.choice(COEFFICIENTS), rng.choice(COEFFICIENTS))
    return kind_reg, fields, updates


def load_type(sc, msg_type, kind_reg, fields, updates, noise=None):
    """Writes the TYPE, FIELD and UPDATE words of a type; noise, when given, returns
    bits to set outside the defined fields of a word of the given mask."""
    def spare(defined):
        return noise(defined) if noise else 0

    sc.write(regs.type_addr(msg_type), regs.encode_type(*kind_reg) | spare(TYPE_DEFINED))
    for f in range(16):
        layout = fields.get(f)
        word = 0
        if layout is not None:
            valid, offset, size, kind, big_endian, frac = layout
            word = regs.encode_field(valid, offset, size == 8, kind, big_endian, frac)
        sc.write(regs.field_addr(msg_type, f), word | spare(FIELD_DEFINED))
    for w in range(16):
        op, source, alpha, beta = updates[w]
        sc.write(regs.update_addr(msg_type, w),
                 regs.encode_update0(op, source) | spare(UPDATE_OP_DEFINED))
        sc.write(regs.update_addr(msg_type, w) + 4, regs.encode_update1(alpha, beta))


def random_features(rng, count=len(FIELD_MASK_FEATURES)):
    """Features of any operation over fields, words before and after, and the codes
    that are always missing."""
    program = []
    for _ in range(count):
        op = rng.choice([0, 1, 1, 2, 3, 4, 5, 5, 6, 7])
        roll = rng.random()
        if roll < 0.5:
            a = rng.randint(0, 15)
        elif roll < 0.9:
            a = rng.randint(16, 47)
        else:
            a = rng.randint(48, 63)
        b = rng.randint(0, 15) if rng.random() < 0.6 else rng.randint(16, 31)
        program.append((op, a, b))
    return program


def table_word_addresses(rng, count):
    """Random TYPE, FIELD, UPDATE and FEATURE word addresses."""
    out = []
    for _ in range(count):
        roll = rng.random()
        if roll < 0.15:
            out.append(regs.type_addr(rng.randint(0, 15)))
        elif roll < 0.6:
            out.append(regs.field_addr(rng.randint(0, 15), rng.randint(0, 15)))
        elif roll < 0.85:
            out.append(regs.update_addr(rng.randint(0, 15), rng.randint(0, 15))
                       + 4 * rng.randint(0, 1))
        else:
            out.append(regs.feature_addr(rng.randint(0, 63)))
    return out


def random_layout_rounds(sc, seed, rounds):
    rng = random.Random(seed)
    items = same_partition(sc, 3)
    feed = pf.Feed()
    layouts = {}

    def noise(defined):
        return rng.getrandbits(32) & ~defined & 0xFFFFFFFF

    def write_features(round_index):
        features = random_features(rng) if round_index % 2 else FIELD_MASK_FEATURES
        program = mask_program(features)
        for j in range(64):
            op, a, b = program.get(j, (pf.F_OFF, 0, 0))
            sc.write(regs.feature_addr(j), regs.encode_feature(op, a, b) | noise(FEATURE_DEFINED))

    pf.bring_up(sc, items, image=mask_image(len(FIELD_MASK_FEATURES)))
    for item in items:
        thresholds(sc, item, ALWAYS_HIGH)

    def redraw(count, round_index):
        sc.set_enable(False)
        for msg_type in rng.sample(range(16), count):
            layouts[msg_type] = random_type(rng)
            load_type(sc, msg_type, *layouts[msg_type], noise=noise)
        write_features(round_index)
        for addr in table_word_addresses(rng, 12):
            sc.read(addr, f"table word {addr:04x} after redraw {round_index}")
        sc.set_enable(True)

    def draw_message(evaluating_left):
        if rng.random() < 0.04:
            return Message(16 + rng.randint(0, 239), rng.randint(16, 64), rng.randint(0, 255)), 0
        msg_type = rng.choice(sorted(layouts))
        kind_reg, fields, _ = layouts[msg_type]
        evaluates = kind_reg[0] and kind_reg[1]
        if evaluates and not evaluating_left:
            quiet = [t for t in layouts if not (layouts[t][0][0] and layouts[t][0][1])]
            if not quiet:
                return Message(UNKNOWN_TYPE, 16, rng.randint(0, 255)), 0
            msg_type = rng.choice(quiet)
            kind_reg, fields, _ = layouts[msg_type]
            evaluates = 0
        handover = handover_of(kind_reg, fields)
        if handover is not None and handover <= 64 and rng.random() < 0.85:
            length = rng.randint(max(16, handover), 64)
        else:
            length = rng.randint(16, 64)
        symbol = rng.choice(items).symbol if rng.random() < 0.95 else UNKNOWN_SYMBOL
        return fill_message(msg_type, length, fields, kind_reg[3], symbol, rng), int(evaluates)

    for round_index in range(rounds):
        sc.comment(f"round {round_index}")
        redraw(16 if round_index == 0 else rng.randint(1, 16), round_index)
        frames = []
        for _ in range(rng.randint(3, 6)):
            messages = []
            evaluating = 0
            for _ in range(rng.randint(1, 7)):
                msg, evaluates = draw_message(evaluating < 3)
                evaluating += evaluates
                messages.append(msg)
            mode = MODE_BURST if rng.random() < 0.3 else MODE_LINE
            vlan = rng.choice([None, None, 100])
            # leading messages that repeat sequence numbers are skipped whatever their
            # layout, and a whole duplicate changes nothing
            repeated = 0
            if rng.random() < 0.2:
                repeated = rng.randint(1, 3)
                messages = [draw_message(False)[0] for _ in range(repeated)] + messages
            if rng.random() < 0.05:
                repeated = len(messages) + rng.randint(0, 2)
            sequence = feed.next[0] - repeated
            frames.append(feed.frame(0, messages, mode=mode, vlan=vlan, sequence=sequence,
                                     advance=repeated < len(messages)))
        sc.send(frames)
        check_round(sc, items, round_index)
    close(sc, items, partitions=(0,))


def mask_bring_up(sc, items):
    """Bring-up with the field-copy feature program, and every item signalling."""
    def tables(scenario):
        feature_program(scenario, mask_program(FIELD_MASK_FEATURES))

    pf.bring_up(sc, items, image=mask_image(len(FIELD_MASK_FEATURES)), tables=tables)
    for item in items:
        thresholds(sc, item, ALWAYS_HIGH)


def check_round(sc, items, round_index):
    """The state of every item after a round, once the last packet has settled."""
    for k, item in enumerate(items):
        sc.check_state(item.symbol, f"symbol {item.symbol} after round {round_index}",
                       settle=0 if k else 1000)


@test
def test_table_random_layouts(sc):
    """Type, field and update tables of all 16 types are redrawn at random while idle
    between batches: every kind, size, byte order and FRAC, offsets up to 63, fields
    that overlap, reach past the message or are not usable, symbol and marker fields
    that fail the layout checks, and update entries of every OP whose source is absent.
    Every table word is written with its undefined bits set, and some are read back.
    The feature program alternates between copies of every field, whose missing bits
    make the score, and random operations over fields, words before and after the
    message and missing codes. Messages of 16 to 64 bytes start in every byte lane of
    tagged and untagged frames, some of them behind leading duplicates that are skipped
    whatever their layout, and the committed words are read after every batch."""
    random_layout_rounds(sc, 500, 24)


# -----------------------------------------------------------------------------
# Single table words rewritten between packets of the same type
# -----------------------------------------------------------------------------

T_BASE = 10
T_OTHER = 11

# symbol a at byte 4, symbol b big-endian at byte 28, marker field 7 gives H = 44
BASE_FIELDS = {
    0: (1, 4, 4, KIND_SYMBOL, 0, 0),
    1: (1, 8, 4, KIND_UNSIGNED, 0, 4),
    2: (1, 12, 4, KIND_SIGNED, 1, 0),
    3: (1, 16, 8, KIND_UNSIGNED, 0, 20),
    4: (1, 24, 4, KIND_FP32, 0, 0),
    5: (1, 28, 4, KIND_SYMBOL, 1, 0),
    6: (1, 32, 8, KIND_SIGNED, 1, 33),
    7: (1, 40, 4, KIND_FP32, 1, 0),
}
BASE_TYPE = (1, 1, 0, 0, 7)
BASE_UPDATES = {w: (pf.U["store"], w, 0, 0) for w in range(8)}
BASE_UPDATES.update({
    8: (pf.U["ewma"], 1, 0x3E80, 0x3F40),
    9: (pf.U["max"], 2, 0, 0),
    10: (pf.U["min"], 6, 0, 0),
    11: (pf.U["store"], 5, 0, 0),
})

# another layout over the same bytes, no evaluation, marker field 3 gives H = 33
OTHER_FIELDS = {
    0: (1, 5, 4, KIND_SYMBOL, 1, 2),
    1: (1, 9, 8, KIND_SIGNED, 0, 63),
    2: (1, 17, 4, KIND_UNSIGNED, 1, 31),
    3: (1, 29, 4, KIND_FP32, 0, 0),
    4: (1, 13, 4, KIND_SIGNED, 0, 1),
}
OTHER_TYPE = (1, 0, 0, 0, 3)
OTHER_UPDATES = {w: (pf.U["store"], w, 0, 0) for w in range(5)}
OTHER_UPDATES[5] = (pf.U["ewma"], 3, 0x3F00, 0x3F00)


def field_word(layout):
    valid, offset, size, kind, big_endian, frac = layout
    return regs.encode_field(valid, offset, size == 8, kind, big_endian, frac)


def rewrites():
    """Named lists of (address, new value) over the base tables."""
    def with_field(f, **change):
        names = ("valid", "offset", "size", "kind", "big_endian", "frac")
        values = dict(zip(names, BASE_FIELDS[f]))
        values.update(change)
        return [(regs.field_addr(T_BASE, f), field_word(tuple(values[n] for n in names)))]

    def with_type(**change):
        names = ("enable", "evaluate", "snapshot", "symbol", "marker")
        values = dict(zip(names, BASE_TYPE))
        values.update(change)
        return [(regs.type_addr(T_BASE), regs.encode_type(*(values[n] for n in names)))]

    def update(w, op, source):
        return [(regs.update_addr(T_BASE, w), regs.encode_update0(op, source))]

    # the other layout with its symbol field moved onto symbol b
    swap = []
    for f in range(16):
        layout = OTHER_FIELDS.get(f)
        if f == 0:
            layout = (1, 28, 4, KIND_SYMBOL, 1, 2)
        swap.append((regs.field_addr(T_BASE, f), field_word(layout) if layout else 0))
    swap.append((regs.type_addr(T_BASE), regs.encode_type(1, 1, 0, 0, 3)))
    return [
        ("field 1 offset 9", with_field(1, offset=9)),
        ("field 1 signed", with_field(1, kind=KIND_SIGNED)),
        ("field 2 little-endian", with_field(2, big_endian=0)),
        ("field 2 FRAC 63", with_field(2, frac=63)),
        ("field 3 not valid", with_field(3, valid=0)),
        ("field 3 four bytes", with_field(3, size=4)),
        ("field 3 offset 3", with_field(3, offset=3)),
        ("field 4 fixed point", with_field(4, kind=KIND_UNSIGNED, frac=7)),
        ("field 6 unsigned FRAC 0", with_field(6, kind=KIND_UNSIGNED, frac=0)),
        ("field 7 ends at 45", with_field(7, offset=41)),
        ("symbol field at byte 28", with_field(0, offset=28, big_endian=1)),
        ("symbol field FRAC 5", with_field(0, frac=5)),
        ("symbol field is field 5", with_type(symbol=5)),
        ("symbol field of fixed-point kind", with_type(symbol=1)),
        ("marker field 3", with_type(marker=3)),
        ("symbol field is its marker", with_type(marker=0)),
        ("marker field 5 after the symbol swap", with_type(symbol=5, marker=2)),
        ("marker field 8 not valid", with_type(marker=8)),
        ("no evaluation", with_type(evaluate=0)),
        ("snapshot", with_type(snapshot=1)),
        ("type disabled", with_type(enable=0)),
        ("word 1 max of field 6", update(1, pf.U["max"], 6)),
        ("word 8 EWMA of field 2", update(8, pf.U["ewma"], 2)),
        ("word 8 coefficients", [(regs.update_addr(T_BASE, 8) + 4,
                                  regs.encode_update1(0x3FC0, 0xBE00))]),
        ("word 12 store of field 15", update(12, pf.U["store"], 15)),
        ("word 9 OP 6", update(9, 6, 2)),
        ("feature of field 1 reads field 3",
         [(regs.feature_addr(SPREAD_INDICES[1]), regs.encode_feature(pf.F_COPY, 3, 0))]),
        ("layout of the other type", swap),
        ("symbol field at byte 28 with marker field 3",
         with_field(0, offset=28, big_endian=1) + with_type(marker=3)),
    ]


def base_message(a, b, rng, length=48):
    msg = Message(T_BASE, length, rng.randint(0, 255))
    for offset in range(4, length):
        msg.data[offset] = rng.getrandbits(8)
    for f, layout in BASE_FIELDS.items():
        if f not in (0, 5) and rng.random() < 0.6:
            msg.put(layout[1], layout[2], corner_value(layout, rng), big_endian=bool(layout[4]))
    msg.put(4, 4, a.symbol)
    msg.put(28, 4, b.symbol, big_endian=True)
    return msg


def other_message(item, rng):
    msg = Message(T_OTHER, 40, rng.randint(0, 255))
    for offset in range(4, 40):
        msg.data[offset] = rng.getrandbits(8)
    msg.put(5, 4, item.symbol, big_endian=True)
    return msg


@test
def test_table_rewrite_between_packets(sc):
    """One TYPE, FIELD, UPDATE or FEATURE word of a type is rewritten while idle between
    two packets whose messages are of that type, and written back after the next one.
    The rewrites move, resize, re-sign, re-scale, swap the byte order of or invalidate a
    field, point the symbol field at the other symbol or at a field of another kind,
    move the marker, toggle ENABLE, EVALUATE and SNAPSHOT, change an update entry and a
    feature, and load the layout of the other type. The first message after each
    rewrite is of the type that the last message before it had."""
    rng = random.Random(501)
    items = same_partition(sc, 3)
    a, b, c = items
    feed = pf.Feed()

    def tables(scenario):
        message_type(scenario, T_BASE, BASE_FIELDS, BASE_UPDATES, *BASE_TYPE[1:3],
                     symbol=BASE_TYPE[3], marker=BASE_TYPE[4])
        message_type(scenario, T_OTHER, OTHER_FIELDS, OTHER_UPDATES, *OTHER_TYPE[1:3],
                     symbol=OTHER_TYPE[3], marker=OTHER_TYPE[4])
        feature_program(scenario, mask_program(FIELD_MASK_FEATURES))

    pf.bring_up(sc, items, image=mask_image(len(FIELD_MASK_FEATURES)), tables=tables)
    for item in items:
        thresholds(sc, item, ALWAYS_HIGH)
    changes = rewrites()

    def apply(writes):
        sc.set_enable(False)
        for addr, data in writes:
            sc.write(addr, data)
        sc.set_enable(True)

    def stored(addr):
        engine = sc.engine
        if addr >= regs.FEATURE_BASE:
            return engine.feature_reg[(addr - regs.FEATURE_BASE) // 4]
        if addr >= regs.UPDATE_BASE:
            offset = addr - regs.UPDATE_BASE
            return engine.update_reg[offset // 128][offset % 128 // 8][offset % 8 // 4]
        if addr >= regs.FIELD_BASE:
            offset = addr - regs.FIELD_BASE
            return engine.field_reg[offset // 64][offset % 64 // 4]
        return engine.type_reg[(addr - regs.TYPE_BASE) // 4]

    def original(writes):
        return [(addr, stored(addr)) for addr, _ in writes]

    def check(label):
        for k, item in enumerate(items):
            sc.check_state(item.symbol, f"{label} symbol {item.symbol}",
                           settle=0 if k else 1000)

    for index, (name, writes) in enumerate(changes):
        sc.comment(f"rewrite {index}: {name}")
        # a cut copy of the other type, skipped for its layout, moves the lanes on
        shift = index % 8
        lead = other_message(c, rng)
        lead.data = lead.data[:16 + shift]
        lead.set_length_field(16 + shift)
        sc.send([feed.frame(0, [lead, base_message(a, b, rng), other_message(c, rng),
                                base_message(a, b, rng)])])
        restore = original(writes)
        apply(writes)
        sc.send([feed.frame(0, [base_message(a, b, rng), other_message(c, rng)])])
        sc.send([feed.frame(0, [other_message(c, rng), base_message(a, b, rng, length=64)],
                            mode=MODE_BURST)])
        check(f"after {name}")
        apply(restore)
        sc.send([feed.frame(0, [base_message(a, b, rng)])])
        check(f"after undoing {name}")
    close(sc, items, partitions=(0,))


# -----------------------------------------------------------------------------
# Handover point at every byte of the message
# -----------------------------------------------------------------------------


def handover_layout(handover, symbol_last, rng):
    """Type register and fields for handover point H. Field pairs end at H and at H + 1
    with 4 and 8 bytes, so one of each pair is present and the other absent."""
    fields = {}
    if handover == 8:
        fields[0] = (1, 4, 4, KIND_SYMBOL, 0, 0)
        marker = 0
    elif symbol_last or handover < 12:
        fields[0] = (1, handover - 4, 4, KIND_SYMBOL, rng.randint(0, 1), rng.randint(0, 63))
        fields[1] = (1, 4, 4, rng.randint(0, 3), rng.randint(0, 1), rng.randint(0, 63))
        marker = 1
    else:
        fields[0] = (1, 4, 4, KIND_SYMBOL, rng.randint(0, 1), 0)
        size = 8 if handover % 2 == 0 and handover >= 16 else 4
        kind = rng.randint(0, 1) if size == 8 else rng.randint(0, 3)
        fields[1] = (1, handover - size, size, kind, rng.randint(0, 1), rng.randint(0, 63))
        marker = 1
    probes = {
        2: (handover - 4, 4, KIND_FP32),
        3: (handover - 3, 4, KIND_UNSIGNED),
        4: (handover - 8, 8, KIND_SIGNED),
        5: (handover - 7, 8, KIND_UNSIGNED),
        6: (handover - 5, 4, KIND_SIGNED),
        7: (handover, 4, KIND_FP32),
        8: (4, 4, KIND_FP32),
        9: (56, 8, KIND_UNSIGNED),
        10: (60, 4, KIND_SIGNED),
        11: (handover - 9, 8, KIND_UNSIGNED),
        12: (handover + 1, 8, KIND_SIGNED),
        13: (handover - 4, 4, KIND_SYMBOL),
    }
    for f, (offset, size, kind) in probes.items():
        if 4 <= offset <= 63:
            fields[f] = (1, offset, size, kind, rng.randint(0, 1), rng.choice(FRAC_CORNERS))
    return (1, 1, 1, 0, marker), fields


HANDOVER_UPDATES = {w: (pf.U["store"], w, 0, 0) for w in range(16)}


@test
def test_table_handover_sweep(sc):
    """Handover points at every byte from 8 to 64, set by a marker of 4 or 8 bytes or
    by the symbol field, with fields that end exactly at H (present) and one byte after
    it (absent), 64-byte fields at the end of the message, and messages of length H, 64
    and H - 1 (MSG_FORMAT) starting in every byte lane. Snapshot types store every field
    into its own word, so the committed valid bits show which fields were present.
    Frames cut exactly after byte H - 1 of their last message must evaluate and retract
    it, and frames one byte shorter must not evaluate it."""
    rng = random.Random(502)
    items = same_partition(sc, 12)
    feed = pf.Feed()
    mask_bring_up(sc, items)

    points = [(h, False) for h in range(8, 65)] + [(h, True) for h in range(13, 65, 5)]
    points.append((64, True))
    loads = [points[k:k + 16] for k in range(0, len(points), 16)]

    def message(msg_type, fields, length, item):
        return fill_message(msg_type, length, fields, 0, item.symbol, rng)

    for load_index, load in enumerate(loads):
        sc.comment(f"handover points {[h for h, _ in load]}")
        sc.set_enable(False)
        layouts = {}
        for msg_type, (handover, symbol_last) in enumerate(load):
            kind_reg, fields = handover_layout(handover, symbol_last, rng)
            layouts[msg_type] = (handover, fields)
            load_type(sc, msg_type, kind_reg, fields, HANDOVER_UPDATES)
        sc.set_enable(True)

        work = []
        for msg_type, (handover, fields) in layouts.items():
            lengths = [max(16, handover), 64]
            if handover - 1 >= 16:
                lengths.append(handover - 1)
            for lane in range(8):
                work.append((msg_type, lengths[lane % len(lengths)], lane))
        rng.shuffle(work)
        instrument = 0
        for start in range(0, len(work), 3):
            # an unknown-type filler of 16 to 23 bytes puts each message in its lane
            messages = []
            position = PAYLOAD_LANE
            for msg_type, length, lane in work[start:start + 3]:
                filler = Message(UNKNOWN_TYPE, 16 + (lane - position - 16) % 8,
                                 rng.randint(0, 255))
                item = items[instrument % len(items)]
                instrument += 1
                _, fields = layouts[msg_type]
                messages += [filler, message(msg_type, fields, length, item)]
                position += len(filler.data) + length
            mode = MODE_BURST if start % 9 == 0 else MODE_LINE
            sc.send([feed.frame(0, messages, mode=mode)])
            if instrument % len(items) < 3 or start + 3 >= len(work):
                for k, item in enumerate(items):
                    sc.check_state(item.symbol, f"load {load_index} message {instrument} "
                                   f"symbol {item.symbol}", settle=0 if k else 1000)

        sc.comment("frames cut after byte H - 1 and one byte before it")
        for msg_type, (handover, fields) in layouts.items():
            item = items[msg_type % len(items)]
            shift = (msg_type + load_index) % 8
            lead = Message(UNKNOWN_TYPE, 16 + shift, rng.randint(0, 255))
            last = message(msg_type, fields, max(16, handover), item)
            # a message after the cut one keeps the cut inside the IPv4 total length
            tail = Message(UNKNOWN_TYPE, 16, rng.randint(0, 255))
            whole = feed.frame(0, [lead, last, tail], advance=False)
            begin = len(whole.data) - len(tail.data) - len(last.data)
            for cut in (0, 1):
                sc.send([feed.frame(0, [lead, last, tail], advance=False,
                                    truncate=begin + handover - cut)])
            sc.check_state(item.symbol, f"load {load_index} after cuts of type {msg_type}")
        drain_faults(sc, f"load {load_index}")
    close(sc, items, partitions=(0,))


# -----------------------------------------------------------------------------
# Every FRAC of every fixed-point kind and size
# -----------------------------------------------------------------------------

SWEEP_KINDS = [(KIND_UNSIGNED, 4), (KIND_SIGNED, 4), (KIND_UNSIGNED, 8), (KIND_SIGNED, 8),
               (KIND_SYMBOL, 4)]

# magnitudes at the ends of each range, a rounding tie and a value that needs no rounding
SWEEP_VALUES_32 = [0x00000001, 0xFFFFFFFF, 0x80000000, 0x7FFFFFFF, 0x01000003, 0xFFFFFF7F,
                   0x00FFFFFF, 0x80000001]
SWEEP_VALUES_64 = [1, 2**64 - 1, 2**63, 2**63 - 1, (2**24 + 1) << 39, 2**64 - 2**39,
                   0x0000000001000001, 2**63 + 1]


def sweep_types(rng):
    """Layouts of 15 fields each that give every FRAC from 0 to 63 to every kind and
    size in both byte orders. Fields of one type overlap, so one message presents the
    same bytes at several scales, and the last 4- or 8-byte field ends at byte 64."""
    configs = [(kind, size, frac, (frac + kind) % 2)
               for kind, size in SWEEP_KINDS for frac in range(64)]
    rng.shuffle(configs)
    types = []
    for start in range(0, len(configs), 15):
        fields = {0: (1, 4, 4, KIND_SYMBOL, 0, 0)}
        for f, (kind, size, frac, big_endian) in enumerate(configs[start:start + 15], 1):
            offset = 8 + 4 * ((f - 1) % (14 if size == 4 else 13))
            fields[f] = (1, offset, size, kind, big_endian, frac)
        marker = max(fields, key=lambda f: field_end(fields[f]))
        types.append(((1, 0, 0, 0, marker), fields))
    return types


def sweep_message(msg_type, fields, item, rng, pick):
    msg = Message(msg_type, 64, rng.randint(0, 255))
    for offset in range(4, 64):
        msg.data[offset] = rng.getrandbits(8)
    for f in sorted(fields, reverse=True):
        _, offset, size, _, big_endian, _ = fields[f]
        if f and pick(f):
            values = SWEEP_VALUES_64 if size == 8 else SWEEP_VALUES_32
            msg.put(offset, size, rng.choice(values), big_endian=bool(big_endian))
    msg.put(4, 4, item.symbol)
    return msg


@test
def test_table_frac_sweep(sc):
    """Every FRAC from 0 to 63 for unsigned and signed fields of 4 and 8 bytes and for
    symbol-kind fields, in both byte orders, over the largest and smallest magnitudes,
    rounding ties and values that round up into the next binade. Fields of one type
    overlap, so one value is seen at several scales, and every result is stored and
    read bit for bit."""
    rng = random.Random(503)
    items = same_partition(sc, 8)
    feed = pf.Feed()
    types = sweep_types(rng)
    pf.bring_up(sc, items)
    updates = {w: (pf.U["store"], w, 0, 0) for w in range(16)}

    for load in range(0, len(types), 16):
        sc.set_enable(False)
        batch = types[load:load + 16]
        for msg_type, (kind_reg, fields) in enumerate(batch):
            load_type(sc, msg_type, kind_reg, fields, updates)
        sc.set_enable(True)
        for turn in range(4):
            messages = []
            order = list(enumerate(batch))
            rng.shuffle(order)
            for k, (msg_type, (_, fields)) in enumerate(order):
                item = items[k % len(items)]
                pick = (lambda f: True) if turn % 2 else (lambda f: rng.random() < 0.5)
                messages.append(sweep_message(msg_type, fields, item, rng, pick))
            for start in range(0, len(messages), len(items)):
                lead = Message(UNKNOWN_TYPE, 16 + rng.randint(0, 7), rng.randint(0, 255))
                sc.send([feed.frame(0, [lead] + messages[start:start + len(items)])])
                for k, item in enumerate(items):
                    sc.check_state(item.symbol, f"load {load} turn {turn} symbol {item.symbol}",
                                   settle=0 if k else 1000)
    close(sc, items, partitions=(0,))


# -----------------------------------------------------------------------------
# A new type in every short message of long frames
# -----------------------------------------------------------------------------

SHORT_COEFFICIENTS = [0x3F00, 0x3E80, 0x3F40, 0x3DCD, 0x3F66, 0xBF00, 0x3FC0]


def short_type(rng, evaluate):
    """Layout within the first 16 to 24 bytes: the symbol in one of three places, fields
    of every kind that overlap it and each other, and a program of chained EWMA, minimum
    and maximum words, so that a layout taken from another message changes the words."""
    symbol_offset = rng.choice([4, 8, 12])
    fields = {0: (1, symbol_offset, 4, KIND_SYMBOL, rng.randint(0, 1), rng.randint(0, 63))}
    for f in range(1, 16):
        if rng.random() < 0.2:
            continue
        size = rng.choice([4, 8])
        kind = rng.randint(0, 1) if size == 8 else rng.randint(0, 3)
        offset = rng.randint(4, 24 - size) if rng.random() < 0.3 else rng.randint(4, 16 - size)
        fields[f] = (1, offset, size, kind, rng.randint(0, 1), rng.randint(0, 63))
    marker = rng.choice([f for f in fields])
    updates = {}
    present = sorted(fields)
    for w in range(16):
        op = rng.choice([0, 1, 2, 3, 4, 4, 4])
        updates[w] = (op, rng.choice(present), rng.choice(SHORT_COEFFICIENTS),
                      rng.choice(SHORT_COEFFICIENTS))
    return (1, evaluate, 0, 0, marker), fields, updates


def short_value(layout, rng):
    _, _, size, kind, _, _ = layout
    if kind == KIND_FP32:
        return fp.from_float(rng.uniform(-1000.0, 1000.0))
    if rng.random() < 0.3:
        return rng.choice(CORNERS_64 if size == 8 else CORNERS_32)
    return rng.getrandbits(8 * size)


def short_type_rounds(sc, seed, rounds):
    rng = random.Random(seed)
    items = same_partition(sc, 3)
    feed = pf.Feed()
    mask_bring_up(sc, items)

    # the scrub reads the tables in every free port cycle beside the traffic and the host
    sc.write(regs.SCRUB_INTERVAL, 1)
    layouts = {}
    sc.set_enable(False)
    for msg_type in range(16):
        layouts[msg_type] = short_type(rng, evaluate=int(msg_type in (3, 9)))
        load_type(sc, msg_type, *layouts[msg_type])
    sc.set_enable(True)

    def short_message(msg_type, item):
        kind_reg, fields, _ = layouts[msg_type]
        handover = handover_of(kind_reg, fields)
        length = rng.randint(max(16, handover), 24) if rng.random() < 0.9 else 16
        msg = Message(msg_type, length, rng.randint(0, 255))
        for offset in range(4, length):
            msg.data[offset] = rng.getrandbits(8)
        for f, layout in fields.items():
            if f and field_end(layout) <= length and rng.random() < 0.6:
                msg.put(layout[1], layout[2], short_value(layout, rng),
                        big_endian=bool(layout[4]))
        _, symbol_offset, _, _, big_endian, _ = fields[0]
        msg.put(symbol_offset, 4, item.symbol, big_endian=bool(big_endian))
        return msg

    def frame_messages(count):
        """Up to count messages within the largest payload."""
        messages = []
        previous = None
        evaluating = 0
        space = 1472 - 16
        for _ in range(count):
            if space < 24:
                break
            choices = [t for t in range(16) if t != previous]
            if evaluating >= 3:
                choices = [t for t in choices if not layouts[t][0][1]]
            msg_type = rng.choice(choices)
            evaluating += layouts[msg_type][0][1]
            previous = msg_type
            item = items[0] if rng.random() < 0.5 else rng.choice(items)
            messages.append(short_message(msg_type, item))
            space -= len(messages[-1].data)
        return messages

    def table_traffic(round_index):
        """Reads of table words, and writes that are refused while enabled, each with
        no idle cycle before the next."""
        for k, addr in enumerate(table_word_addresses(rng, 160)):
            if k % 16 == 15:
                sc.write(addr, rng.getrandbits(32), expect=regs.SLVERR)
            sc.read(addr, f"table word {addr:04x} in round {round_index}")

    for round_index in range(rounds):
        sc.comment(f"round {round_index}")
        frames = [feed.frame(0, frame_messages(rng.randint(40, 91)))]
        frames.append(feed.frame(0, frame_messages(rng.randint(2, 91)), mode=MODE_BURST, vlan=7))
        frames.append(feed.frame(0, frame_messages(rng.randint(60, 91))))
        batch = sc.send(frames, wait=False)
        sc.wait_beat(frames[0], 2)
        table_traffic(round_index)
        sc.wait_sent(batch)
        check_round(sc, items, round_index)
        if round_index % 3 == 2:
            sc.set_enable(False)
            for msg_type in rng.sample(range(16), 4):
                layouts[msg_type] = short_type(rng, evaluate=int(msg_type in (3, 9)))
                load_type(sc, msg_type, *layouts[msg_type])
            sc.set_enable(True)
    close(sc, items, partitions=(0,))


@test
def test_table_reads_under_traffic(sc):
    """Frames of up to 91 messages of 16 to 24 bytes at line rate and at one beat per
    cycle, where each message has another of the 16 types than the one
    before. The layouts differ in symbol place, byte order, kinds, scales and marker,
    and the update programs chain EWMA, minimum and maximum words over all messages, so
    the committed words depend on every message being read with its own layout.
    Meanwhile the host reads TYPE, FIELD, UPDATE and FEATURE words back to back, with
    writes to them that must be refused, and the scrub reads every free cycle. Every
    read returns the table value."""
    short_type_rounds(sc, 504, 10)


# -----------------------------------------------------------------------------
# Every message evaluating at the tree issue rate
# -----------------------------------------------------------------------------


def dense_rounds(sc, seed):
    rng = random.Random(seed)
    items = same_partition(sc, 3)
    feed = pf.Feed()
    layouts = {}
    program = {j: (pf.F_COPY, j, 0) for j in range(16)}
    program.update(zip(range(16, 64), random_features(rng, 48)))

    def tables(scenario):
        feature_program(scenario, program)

    pf.bring_up(sc, items, image=rank_image(list(range(16)), seed), tables=tables)
    for item in items:
        thresholds(sc, item, ALWAYS_HIGH)

    def redraw(count):
        sc.set_enable(False)
        for msg_type in rng.sample(range(16), count):
            kind_reg, fields, updates = random_type(rng)
            kind_reg = (1, 1) + kind_reg[2:]
            layouts[msg_type] = (kind_reg, fields, updates)
            load_type(sc, msg_type, kind_reg, fields, updates)
        sc.set_enable(True)

    def dense_message():
        msg_type = rng.choice(sorted(layouts))
        kind_reg, fields, _ = layouts[msg_type]
        handover = handover_of(kind_reg, fields)
        low = 32 if handover is None or handover > 64 else max(32, handover)
        length = rng.randint(low, 64)
        symbol = rng.choice(items).symbol
        return fill_message(msg_type, length, fields, kind_reg[3], symbol, rng)

    redraw(16)
    for round_index in range(8):
        sc.comment(f"round {round_index}")
        if round_index:
            redraw(rng.randint(2, 8))
        frames = []
        for _ in range(3):
            messages = []
            space = 1472 - 16
            while space >= 64 and len(messages) < 40:
                messages.append(dense_message())
                space -= len(messages[-1].data)
            frames.append(feed.frame(0, messages))
        sc.send(frames)
        check_round(sc, items, round_index)
    close(sc, items, partitions=(0,))


@test
def test_table_dense_evaluation(sc):
    """Random layouts of evaluating types, with messages of 32 to 64 bytes back to back
    at line rate, so that field values pass to the feature unit as fast as the tree
    array takes them. Features 0 to 15 copy fields 0 to 15 into rank trees, so the
    score follows every field value among 63 thresholds, and the other features draw
    random operations. Run with 16 lanes."""
    dense_rounds(sc, 505)
