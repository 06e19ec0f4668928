#!/usr/bin/env python3
# =============================================================================
# gen.py : field extractor script and expected items
# =============================================================================

import random
import sys
from pathlib import Path

import softfloatpy as sf

SEED = 5151
PHASES = 8
MESSAGES_PER_PHASE = 700

TYPES = 16
FIELDS = 16
TYPE_BASE = 0x0400
FIELD_BASE = 0x0800

ITEM_MSG, ITEM_TOKEN, ITEM_HOST = 0, 1, 2
FLD_MSG, FLD_TOKEN, FLD_HOST = 0, 1, 2
KIND_UNSIGNED, KIND_SIGNED, KIND_RAW, KIND_SYMBOL = 0, 1, 2, 3

ARR_TYPE, ARR_FIELD = 2, 3
FAULT_ECC_CORRECTED, FAULT_TABLE_CORRUPT = 0x06, 0x0A

EXTREMES_32 = [0, 1, 0x7FFFFFFF, 0x80000000, 0xFFFFFFFF, 0x80000001, 0x00FFFFFF, 0x01000001]
EXTREMES_64 = [0, 1, 0x7FFFFFFFFFFFFFFF, 0x8000000000000000, 0xFFFFFFFFFFFFFFFF,
               0x8000000000000001, 0x0000000080000000, 0x00FFFFFF80000000]


# ---------------------------------------------------------------------------
# Packing of the package records, most significant field first
# ---------------------------------------------------------------------------

def pack(fields):
    value = 0
    for width, field in fields:
        value = (value << width) | (field & ((1 << width) - 1))
    return value


def tag_fields(tag):
    return [(32, tag["pkt_id"]), (8, tag["msg_idx"]), (4, tag["partition"]),
            (1, tag["gapped"]), (1, tag["model_slot"])]


def frm_item(kind, tag, data, keep, beat, first, last, commit, host_op):
    return pack([(2, kind)] + tag_fields(tag) + [(64, data), (8, keep), (3, beat),
                 (1, first), (1, last), (1, commit), (2, host_op)])


def sym_req(host, host_op, symbol, token_seq, tag, msg_type, snapshot):
    return pack([(1, host), (2, host_op), (32, symbol), (8, token_seq), (32, tag["pkt_id"]),
                 (4, tag["partition"]), (1, tag["gapped"]), (4, msg_type), (1, snapshot)])


def fld_item(kind, tag, msg_type=0, evaluate=0, snapshot=0, host_op=0, commit=0, lost=0,
             suppress=0, present=0, values=None):
    values = values or [0] * FIELDS
    fields = [(2, kind)] + tag_fields(tag) + [(4, msg_type), (1, evaluate), (1, snapshot),
                                              (2, host_op), (1, commit), (1, lost),
                                              (1, suppress), (16, present)]
    fields += [(32, values[f]) for f in reversed(range(FIELDS))]
    return pack(fields)


# ---------------------------------------------------------------------------
# Reference conversion
# ---------------------------------------------------------------------------

def f32(bits):
    return sf.Float32.from_bytes(bits.to_bytes(4, "big"))


def bits32(value):
    return int.from_bytes(value.to_bytes(), "big")


def fixed_to_f32(value, signed, wide, frac):
    if wide:
        conv = sf.i64_to_f32 if signed else sf.ui64_to_f32
        kind = sf.Int64 if signed else sf.UInt64
        integer = conv(kind.from_bytes(value.to_bytes(8, "big")))
    else:
        conv = sf.i32_to_f32 if signed else sf.ui32_to_f32
        kind = sf.Int32 if signed else sf.UInt32
        integer = conv(kind.from_bytes(value.to_bytes(4, "big")))
    return bits32(sf.f32_mul(integer, f32((127 - frac) << 23)))


# ---------------------------------------------------------------------------
# Tables
# ---------------------------------------------------------------------------

class Field:
    def __init__(self, valid, offset, size8, kind, big_endian, frac):
        self.valid, self.offset, self.size8 = valid, offset, size8
        self.kind, self.big_endian, self.frac = kind, big_endian, frac

    @property
    def size(self):
        return 8 if self.size8 else 4

    @property
    def end(self):
        return self.offset + self.size

    @property
    def usable(self):
        return (self.valid and self.offset >= 4
                and not (self.kind in (KIND_RAW, KIND_SYMBOL) and self.size8))

    def word(self):
        return (self.valid | (self.offset << 1) | (self.size8 << 7) | (self.kind << 8)
                | (self.big_endian << 10) | (self.frac << 11))


class Type:
    def __init__(self, enable, evaluate, snapshot, symbol, marker):
        self.enable, self.evaluate, self.snapshot = enable, evaluate, snapshot
        self.symbol, self.marker = symbol, marker

    def word(self):
        return (self.enable | (self.evaluate << 1) | (self.snapshot << 2) | (self.symbol << 4)
                | (self.marker << 8))


def random_field(rng, counter):
    size8 = rng.random() < 0.4
    kind = rng.choice([KIND_UNSIGNED, KIND_SIGNED, KIND_SIGNED, KIND_RAW, KIND_SYMBOL])
    if kind in (KIND_RAW, KIND_SYMBOL) and rng.random() < 0.85:
        size8 = False
    top = 60 if not size8 else 56
    # Sweep offsets so every one is used, with some past the longest message
    offset = 4 + (counter * 7) % (top - 3)
    if rng.random() < 0.03:
        offset = rng.randint(top + 1, 63)
    elif rng.random() < 0.03:
        offset = rng.randrange(4)
    return Field(int(rng.random() < 0.88), offset, int(size8), kind, rng.getrandbits(1),
                 counter % 64 if rng.random() < 0.5 else rng.randrange(64))


def random_tables(rng, phase):
    types, fields = [], []
    for t in range(TYPES):
        row = [random_field(rng, phase * 256 + t * 16 + f) for f in range(FIELDS)]
        symbol = rng.randrange(FIELDS)
        marker = rng.randrange(FIELDS)
        if rng.random() < 0.85:
            row[symbol].valid = 1
            if rng.random() < 0.8:
                row[symbol].kind = KIND_SYMBOL
                row[symbol].size8 = 0
                row[symbol].offset = min(row[symbol].offset, 60)
        if rng.random() < 0.9:
            row[marker].valid = 1
        enable = int(rng.random() < 0.9)
        types.append(Type(enable, rng.getrandbits(1), rng.getrandbits(1), symbol, marker))
        fields.append(row)
    return types, fields


# ---------------------------------------------------------------------------
# Reference extractor
# ---------------------------------------------------------------------------

def field_value(field, msg):
    raw = msg[field.offset:field.offset + field.size]
    ordered = int.from_bytes(raw, "big" if field.big_endian else "little")
    return ordered


def extract(types, fields, msg, tag, table_bad, token_seq):
    """Returns (skip reason, sym_req, fld_item) for one message."""
    msg_type = msg[2]
    if msg_type >= TYPES or not types[msg_type].enable:
        return "unknown", None, None
    entry = types[msg_type]
    row = fields[msg_type]
    symbol_field, marker_field = row[entry.symbol], row[entry.marker]
    handover = max(symbol_field.end, marker_field.end)
    length = msg[0] | (msg[1] << 8)
    if (not symbol_field.usable or not marker_field.usable or symbol_field.kind != KIND_SYMBOL
            or handover > length):
        return "format", None, None

    symbol = field_value(symbol_field, msg) & 0xFFFFFFFF
    present = 0
    values = [0] * FIELDS
    for f, field in enumerate(row):
        if not field.usable or field.end > handover:
            continue
        present |= 1 << f
        value = field_value(field, msg)
        if field.kind == KIND_RAW:
            values[f] = value
        else:
            values[f] = fixed_to_f32(value, field.kind == KIND_SIGNED, field.size8, field.frac)
    sym = sym_req(0, 0, symbol, token_seq, tag, msg_type, entry.snapshot)
    fld = fld_item(FLD_MSG, tag, msg_type, entry.evaluate, entry.snapshot,
                   suppress=int(table_bad), present=present, values=values)
    return None, sym, fld, handover


# ---------------------------------------------------------------------------
# Stimulus
# ---------------------------------------------------------------------------

class Script:
    def __init__(self, out_dir):
        self.script = open(out_dir / "script.txt", "w")
        self.sym = open(out_dir / "sym.vec", "w")
        self.fld = open(out_dir / "fld.vec", "w")
        self.counts = {"unknown": 0, "format": 0}
        self.sym_lines = 0
        self.tokens = 0
        self.fld_lines = 0
        self.pending_fault = None

    def line(self, text):
        self.script.write(text + "\n")

    def fault(self, code, array, index, pkt_id=0):
        self.line(f"F {code:x} {array:x} {index:x} {pkt_id:x}")

    def fault_any_packet(self, code, array, index):
        """A fault that a lookup or a host read may find first."""
        self.line(f"G {code:x} {array:x} {index:x}")

    def fault_at_lookup(self, code, array, index, msg_type):
        """A fault that the next message of msg_type finds, with its packet ID."""
        self.pending_fault = (code, array, index, msg_type)

    def item(self, value, launches):
        self.line(f"T {value:032x} {launches:x}")

    def expect_sym(self, value):
        self.sym.write(f"{value:024x}\n")
        self.sym_lines += 1

    def expect_fld(self, value):
        self.fld.write(f"{value:0147x}\n")
        self.fld_lines += 1

    def ecc(self, type_ce, type_ue, field_ce, field_ue):
        self.line(f"E {type_ce:x} {type_ue:x} {field_ce:x} {field_ue:x}")

    def checkpoint(self):
        self.line(f"C {self.counts['unknown']:x} {self.counts['format']:x}")
        self.counts = {"unknown": 0, "format": 0}

    def write_tables(self, rng, types, fields):
        for t, entry in enumerate(types):
            self.line(f"W {TYPE_BASE + 4 * t:04x} {entry.word() | (rng.getrandbits(20) << 12) | (rng.getrandbits(1) << 3):08x}")
            for f, field in enumerate(fields[t]):
                self.line(f"W {FIELD_BASE + 64 * t + 4 * f:04x} {field.word() | (rng.getrandbits(15) << 17):08x}")
        for t, entry in enumerate(types):
            self.line(f"R {TYPE_BASE + 4 * t:04x} {entry.word():08x} ffffffff")
            for f, field in enumerate(fields[t]):
                self.line(f"R {FIELD_BASE + 64 * t + 4 * f:04x} {field.word():08x} ffffffff")

    def close(self):
        self.checkpoint()
        self.line("Q")
        for handle in (self.script, self.sym, self.fld):
            handle.close()


def random_tag(rng, pkt_id, msg_idx):
    return {"pkt_id": pkt_id, "msg_idx": msg_idx, "partition": rng.randrange(16),
            "gapped": rng.getrandbits(1), "model_slot": rng.getrandbits(1)}


def make_message(rng, types, fields):
    pick = rng.random()
    if pick < 0.04:
        msg_type = rng.randint(16, 255)
    else:
        msg_type = rng.randrange(TYPES)
    length = rng.randint(16, 64)
    if msg_type < TYPES:
        entry = types[msg_type]
        row = fields[msg_type]
        handover = max(row[entry.symbol].end, row[entry.marker].end)
        if handover <= 64 and rng.random() < 0.85:
            length = rng.randint(max(16, handover), 64)
    msg = bytearray(rng.getrandbits(8) for _ in range(64))
    msg[0], msg[1], msg[2] = length & 0xFF, length >> 8, msg_type
    if msg_type < TYPES:
        for field in fields[msg_type]:
            if field.valid and field.end <= 64 and rng.random() < 0.5:
                if field.size8:
                    value = rng.choice(EXTREMES_64)
                else:
                    value = rng.choice(EXTREMES_32)
                order = "big" if field.big_endian else "little"
                msg[field.offset:field.end] = value.to_bytes(field.size, order)
    msg[0], msg[1], msg[2] = length & 0xFF, length >> 8, msg_type
    return bytes(msg), length


def send_message(out, rng, types, fields, msg, length, tag, table_bad, cut=None):
    """A message whose frame ends after its first cut bytes ends with a closing beat
    that holds the bytes that arrived. Its symbol request still goes out when the symbol
    field arrived, and a field item without fields then takes the response."""
    if out.pending_fault is not None and out.pending_fault[3] == msg[2]:
        out.fault(*out.pending_fault[:3], tag["pkt_id"])
        out.pending_fault = None
    result = extract(types, fields, msg, tag, table_bad, out.tokens % 256)
    received = length if cut is None else cut
    beats = (length + 7) // 8 if cut is None else cut // 8 + 1
    launch_beat = None
    if result[0] is not None:
        out.counts[result[0]] += 1
    else:
        _, sym, fld, handover = result
        entry = types[msg[2]]
        if handover <= received:
            out.expect_sym(sym)
            out.expect_fld(fld)
            launch_beat = (handover - 1) // 8
        elif fields[msg[2]][entry.symbol].end <= received:
            out.expect_sym(sym)
            out.expect_fld(fld_item(FLD_MSG, tag, msg[2], suppress=int(table_bad)))
            launch_beat = beats - 1
    for beat in range(beats):
        chunk = msg[8 * beat:8 * beat + 8]
        valid_bytes = max(0, min(8, received - 8 * beat))
        keep = (1 << valid_bytes) - 1
        data = int.from_bytes(chunk, "little")
        if valid_bytes < 8:
            # Bytes past the message end or the frame end are not part of it
            data = (data & ((1 << (8 * valid_bytes)) - 1)) | (rng.getrandbits(64) << (8 * valid_bytes))
            data &= (1 << 64) - 1
        item = frm_item(ITEM_MSG, tag, data, keep, beat, int(beat == 0), int(beat == beats - 1),
                        rng.getrandbits(1), rng.randrange(4))
        out.item(item, int(beat == launch_beat))


def send_token(out, rng, tag, commit, table_bad):
    out.item(frm_item(ITEM_TOKEN, tag, rng.getrandbits(64), 0, 0, 0, 0, commit, 0), 1)
    out.tokens += 1
    out.expect_fld(fld_item(FLD_TOKEN, tag, commit=int(commit and not table_bad),
                            lost=int(commit and table_bad)))


def send_host(out, rng, tag):
    host_op = rng.choice([1, 2])
    data = rng.getrandbits(64)
    out.item(frm_item(ITEM_HOST, tag, data, 0, 0, 0, 0, 0, host_op), 1)
    out.expect_sym(sym_req(1, host_op, data & 0xFFFFFFFF, out.tokens % 256, tag, 0, 0))
    out.expect_fld(fld_item(FLD_HOST, tag, host_op=host_op))


def traffic(out, rng, types, fields, count, pkt_base, table_bad=False, allowed_types=None):
    pkt_id = pkt_base
    sent = 0
    while sent < count:
        pkt_id += 1
        if rng.random() < 0.1:
            send_host(out, rng, random_tag(rng, pkt_id, 0))
            continue
        messages = rng.randint(0, 6)
        for index in range(messages):
            while True:
                msg, length = make_message(rng, types, fields)
                if allowed_types is None or msg[2] in allowed_types:
                    break
            # The frame may end inside the packet's last message, after its header
            cut = None
            if index == messages - 1 and rng.random() < 0.12:
                cut = rng.randrange(4, length)
            send_message(out, rng, types, fields, msg, length, random_tag(rng, pkt_id, index),
                         table_bad, cut)
            sent += 1
        send_token(out, rng, random_tag(rng, pkt_id, messages), rng.getrandbits(1), table_bad)
    return pkt_id


def single_packet(out, rng, types, fields, msg_type, pkt_id, commit, table_bad=False):
    while True:
        msg, length = make_message(rng, types, fields)
        if msg[2] == msg_type:
            break
    send_message(out, rng, types, fields, msg, length, random_tag(rng, pkt_id, 0), table_bad)
    send_token(out, rng, random_tag(rng, pkt_id, 1), commit, table_bad)
    return pkt_id + 1


def directed_layouts(out, rng, pkt_id):
    """Symbol fields of another KIND, fields over the message header, wide symbols."""
    types, fields = random_tables(rng, PHASES + 1)
    for t in range(TYPES):
        types[t].enable = 0
    layouts = {
        # symbol field of KIND 0: MSG_FORMAT
        3: (Field(1, 8, 0, KIND_UNSIGNED, 0, 0), Field(1, 12, 0, KIND_SIGNED, 0, 0)),
        # marker field at OFFSET 2: MSG_FORMAT
        4: (Field(1, 4, 0, KIND_SYMBOL, 0, 0), Field(1, 2, 0, KIND_UNSIGNED, 0, 0)),
        # symbol field at OFFSET 0: MSG_FORMAT
        5: (Field(1, 0, 0, KIND_SYMBOL, 0, 0), Field(1, 8, 0, KIND_UNSIGNED, 0, 0)),
        # eight-byte symbol field: MSG_FORMAT
        7: (Field(1, 8, 1, KIND_SYMBOL, 0, 0), Field(1, 20, 0, KIND_UNSIGNED, 0, 0)),
        # usable symbol and marker: fields over the header are absent
        6: (Field(1, 8, 0, KIND_SYMBOL, 1, 3), Field(1, 24, 1, KIND_SIGNED, 0, 7)),
        # symbol field of KIND 2 (raw FP32): MSG_FORMAT
        8: (Field(1, 8, 0, KIND_RAW, 0, 0), Field(1, 12, 0, KIND_SIGNED, 0, 0)),
        # marker field not valid: MSG_FORMAT
        9: (Field(1, 8, 0, KIND_SYMBOL, 0, 0), Field(0, 12, 0, KIND_SIGNED, 0, 0)),
        # symbol field not valid: MSG_FORMAT
        10: (Field(0, 8, 0, KIND_SYMBOL, 0, 0), Field(1, 12, 0, KIND_SIGNED, 0, 0)),
    }
    for t, (symbol, marker) in layouts.items():
        types[t] = Type(1, 1, 0, 2, 3)
        fields[t][2] = symbol
        fields[t][3] = marker
        fields[t][0] = Field(1, rng.randrange(4), 0, KIND_UNSIGNED, 0, 0)
        fields[t][1] = Field(1, 3, 1, KIND_SIGNED, 1, 5)
    out.write_tables(rng, types, fields)
    out.checkpoint()
    out.line("P 100 100 100 1")
    for t in sorted(layouts):
        for _ in range(6):
            pkt_id = single_packet(out, rng, types, fields, t, pkt_id, 1)
    if out.counts["format"] < 6 * (len(layouts) - 1):
        sys.exit("directed layouts: too few format skips")
    out.line("D")
    out.checkpoint()
    return pkt_id


def directed_ecc(out, rng, types, fields, pkt_id):
    """Events of one cycle are all counted, and one fault entry is chosen."""
    out.write_tables(rng, types, fields)
    out.line("P 100 100 100 1")
    out.line("S 0 0")
    out.line("D")
    out.line("K")

    # TYPE word 1 and FIELD words 1.3 and 1.9 correctable, flips in the check bits
    for array, address, word in ((ARR_FIELD, FIELD_BASE + 64 + 4 * 3, fields[1][3].word()),
                                 (ARR_FIELD, FIELD_BASE + 64 + 4 * 9, fields[1][9].word()),
                                 (ARR_TYPE, TYPE_BASE + 4, types[1].word())):
        out.line(f"I {array:x} {18 if array == ARR_FIELD else 12:x} 0 0")
        out.line(f"W {address:04x} {word:08x}")
    out.ecc(0, 0, 0, 0)
    out.fault_at_lookup(FAULT_ECC_CORRECTED, ARR_TYPE, 1, 1)
    pkt_id = single_packet(out, rng, types, fields, 1, pkt_id, 1)
    out.line("D")
    out.ecc(1, 0, 2, 0)

    # Written back: the next lookup finds nothing
    pkt_id = single_packet(out, rng, types, fields, 1, pkt_id, 1)
    out.line("D")
    out.ecc(0, 0, 0, 0)

    # An uncorrectable word wins over a lower correctable one in the same lookup
    out.line(f"I {ARR_FIELD:x} {18:x} {20:x} 1")
    out.line(f"W {FIELD_BASE + 64 + 4 * 5:04x} {fields[1][5].word():08x}")
    out.line(f"I {ARR_FIELD:x} {13:x} 0 0")
    out.line(f"W {FIELD_BASE + 64 + 4 * 3:04x} {fields[1][3].word():08x}")
    out.fault_at_lookup(FAULT_TABLE_CORRUPT, ARR_FIELD, 16 + 5, 1)
    pkt_id = single_packet(out, rng, types, fields, 1, pkt_id, 1, table_bad=True)
    out.line("D")
    out.ecc(0, 0, 1, 1)

    # The bad word is counted at every read but reported once, and a committing
    # packet is marked lost
    pkt_id = single_packet(out, rng, types, fields, 1, pkt_id, 1, table_bad=True)
    pkt_id = single_packet(out, rng, types, fields, 1, pkt_id, 0, table_bad=True)
    out.line("D")
    out.ecc(0, 0, 0, 2)
    out.line(f"W {FIELD_BASE + 64 + 4 * 5:04x} {fields[1][5].word():08x}")
    pkt_id = single_packet(out, rng, types, fields, 1, pkt_id, 1)
    out.line("D")
    out.ecc(0, 0, 0, 0)
    return pkt_id


def directed_races(out, rng, types, fields, pkt_id):
    """A host read of a row just before or after the first lookup of its type. A 16-byte
    message of an unknown type leads, and the read is delayed by 0 to 7 cycles, so that a
    lookup and a host read each find the corrected word in the cycle of the other's
    write-back."""
    out.write_tables(rng, types, fields)
    out.line("P 100 100 100 0")
    out.line("S 0 0")
    out.line("D")
    out.line("K")
    for k in range(48):
        f = (5 * k) % FIELDS
        out.line(f"I {ARR_FIELD:x} {k % 23:x} 0 0")
        out.line(f"W {FIELD_BASE + 64 + 4 * f:04x} {fields[1][f].word():08x}")
        out.fault_any_packet(FAULT_ECC_CORRECTED, ARR_FIELD, 16 + f)
        lead = bytearray(rng.getrandbits(8) for _ in range(16))
        lead[0], lead[1], lead[2] = 16, 0, 16 + k
        pkt_id += 1
        send_message(out, rng, types, fields, bytes(lead), 16, random_tag(rng, pkt_id, 0), False)
        for _ in range(3):
            pkt_id = single_packet(out, rng, types, fields, 1, pkt_id, 1)
        out.line(f"Y {k % 8:d}")
        out.line(f"R {FIELD_BASE + 64 + 4 * f:04x} {fields[1][f].word():08x} ffffffff")
        out.line("D")
        out.ecc(0, 0, 1, 0)
    out.line("V")
    return pkt_id


def directed_writers(out, rng, types, fields, pkt_id):
    """Armed flips taken by writers other than the host: a message's write-back, a scrub
    write-back and an initialization write, each found by a later read."""
    out.write_tables(rng, types, fields)
    out.line("P 100 100 100 1")
    out.line("S 0 0")
    out.line("D")
    out.line("K")

    def field_addr(t, f):
        return FIELD_BASE + 64 * t + 4 * f

    def type_addr(t):
        return TYPE_BASE + 4 * t

    def corrupt_read(array, address, index):
        out.fault(FAULT_TABLE_CORRUPT, array, index)
        out.line(f"R {address:04x} 00000000 00000000")
        out.line("D")

    # A message finds FIELD words 9.2 and 9.7 correctable and writes both back.
    # The double flip lands in the lower word only.
    for f in (7, 2):
        out.line(f"I {ARR_FIELD:x} {f + 3:x} 0 0")
        out.line(f"W {field_addr(9, f):04x} {fields[9][f].word():08x}")
    out.line(f"I {ARR_FIELD:x} 1 d 1")
    out.fault_at_lookup(FAULT_ECC_CORRECTED, ARR_FIELD, 9 * 16 + 2, 9)
    pkt_id = single_packet(out, rng, types, fields, 9, pkt_id, 1)
    out.line("J 200")
    out.line("D")
    out.ecc(0, 0, 2, 0)
    out.line(f"R {field_addr(9, 7):04x} {fields[9][7].word():08x} ffffffff")
    corrupt_read(ARR_FIELD, field_addr(9, 2), 9 * 16 + 2)
    out.ecc(0, 0, 0, 1)
    out.line(f"W {field_addr(9, 2):04x} {fields[9][2].word():08x}")

    # A message's write-back of its TYPE word
    out.line(f"I {ARR_TYPE:x} 3 0 0")
    out.line(f"W {type_addr(9):04x} {types[9].word():08x}")
    out.line(f"I {ARR_TYPE:x} 0 c 1")
    out.fault_at_lookup(FAULT_ECC_CORRECTED, ARR_TYPE, 9, 9)
    pkt_id = single_packet(out, rng, types, fields, 9, pkt_id, 1)
    out.line("J 200")
    out.line("D")
    out.ecc(1, 0, 0, 0)
    corrupt_read(ARR_TYPE, type_addr(9), 9)
    out.ecc(0, 1, 0, 0)
    out.line(f"W {type_addr(9):04x} {types[9].word():08x}")

    # Scrub write-backs of a FIELD and a TYPE word. The scrub stops once the flip
    # has landed, so that only the host read finds it.
    for array, address, index, word in ((ARR_FIELD, field_addr(5, 4), 5 * 16 + 4,
                                         fields[5][4].word()),
                                        (ARR_TYPE, type_addr(6), 6, types[6].word())):
        out.line(f"I {array:x} 4 0 0")
        out.line(f"W {address:04x} {word:08x}")
        out.line(f"I {array:x} 2 b 1")
        out.fault(FAULT_ECC_CORRECTED, array, index)
        out.line("S 1 2")
        out.line("J 4000")
        out.line("S 0 0")
        out.line("D")
        out.ecc(*((0, 0, 1, 0) if array == ARR_FIELD else (1, 0, 0, 0)))
        corrupt_read(array, address, index)
        out.ecc(*((0, 0, 0, 1) if array == ARR_FIELD else (0, 1, 0, 0)))
        out.line(f"W {address:04x} {word:08x}")

    # Initialization: a flip armed 3 cycles after reset lands in FIELD word 3.0,
    # which a message of the still unknown type 3 finds and writes back
    out.checkpoint()
    out.line(f"B 3 {ARR_FIELD:x} 9 0 0 1")
    out.tokens = 0
    empty_types = [Type(0, 0, 0, 0, 0)] * TYPES
    empty_fields = [[Field(0, 4, 0, 0, 0, 0)] * FIELDS] * TYPES
    out.fault_at_lookup(FAULT_ECC_CORRECTED, ARR_FIELD, 3 * 16, 3)
    pkt_id = single_packet(out, rng, empty_types, empty_fields, 3, pkt_id, 1)
    out.line("D")
    out.ecc(0, 0, 1, 0)
    pkt_id = single_packet(out, rng, empty_types, empty_fields, 3, pkt_id, 1)
    out.line("D")
    out.ecc(0, 0, 0, 0)
    out.checkpoint()

    # The TYPE array gets no initialization write, so the flip waits for the
    # first host write
    out.line(f"B 0 {ARR_TYPE:x} 3 0 0 0")
    out.tokens = 0
    out.line(f"W {type_addr(4):04x} {types[4].word():08x}")
    out.fault(FAULT_ECC_CORRECTED, ARR_TYPE, 4)
    out.line(f"R {type_addr(4):04x} {types[4].word():08x} ffffffff")
    out.line("D")
    out.ecc(1, 0, 0, 0)
    out.write_tables(rng, types, fields)
    return pkt_id


def directed_scrub_meets(out, rng, types, fields):
    """A host write of a flipped word swept from three cycles before to three cycles after
    the scrub read that corrects it, for two TYPE and two FIELD words. The host inverts the
    bits of change in the word, and the word is put back after each trial. The testbench
    finds the scrub read inside the tables and checks the host value, the corrected count
    and the fault of each trial."""
    out.line("P 100 100 100 1")
    out.line("S 0 0")
    out.line("D")
    out.line("K")
    words = [(ARR_TYPE, 5, 0x6A5, 16), (ARR_TYPE, 12, 0x952, 16),
             (ARR_FIELD, 3 * 16 + 7, 0x15A5A, 23), (ARR_FIELD, 14 * 16, 0x0A5A5, 23)]
    for array, index, change, width in words:
        for k, offset in enumerate(range(-3, 4)):
            out.line(f"M {array:x} {index:x} {(3 * k + index) % width:x} {change:x} {offset:d}")
    out.line("N")
    out.write_tables(rng, types, fields)


def main():
    out_dir = Path(sys.argv[1]) if len(sys.argv) > 1 else Path(".")
    out_dir.mkdir(parents=True, exist_ok=True)
    rng = random.Random(SEED)
    out = Script(out_dir)
    pkt_id = 0

    # Empty tables after reset: every message is of an unknown type
    out.line("P 100 100 100 1")
    for t in range(TYPES):
        out.line(f"R {TYPE_BASE + 4 * t:04x} 00000000 ffffffff")
    pkt_id = traffic(out, rng, [Type(0, 0, 0, 0, 0)] * TYPES,
                     [[Field(0, 4, 0, 0, 0, 0)] * FIELDS] * TYPES, 40, pkt_id)
    out.line("D")

    # Unused offsets and unaligned addresses
    out.line("R 0440 00000000 ffffffff")
    out.line("X 0440 00000001")
    out.line("X 0402 00000001")

    # Random tables, with and without backpressure
    for phase in range(PHASES):
        types, fields = random_tables(rng, phase)
        out.write_tables(rng, types, fields)
        if phase % 4 == 0:
            out.line("P 100 100 100 1")
        elif phase % 4 == 1:
            out.line("P 70 60 90 0")
        elif phase % 4 == 2:
            out.line("P 30 90 100 0")
        else:
            out.line("P 95 20 60 0")
        out.line(f"S {int(phase % 2 == 1)} {phase + 2:x}")
        pkt_id = traffic(out, rng, types, fields, MESSAGES_PER_PHASE, pkt_id)
        out.line("D")
        out.line("S 0 0")

    # Correctable field word: the lookup corrects it and writes it back once
    types, fields = random_tables(rng, PHASES)
    for t in range(TYPES):
        types[t].enable = 1
        row = fields[t]
        row[types[t].symbol].valid = 1
        row[types[t].marker].valid = 1
    out.write_tables(rng, types, fields)
    out.line("P 80 80 90 0")
    out.line(f"I {ARR_FIELD:x} 5 0 0")
    out.line(f"W {FIELD_BASE + 64 * 1 + 4 * 2:04x} {fields[1][2].word():08x}")
    out.fault_at_lookup(FAULT_ECC_CORRECTED, ARR_FIELD, 1 * 16 + 2, 1)
    pkt_id = traffic(out, rng, types, fields, 60, pkt_id, allowed_types={1})
    out.line("D")
    out.line(f"R {FIELD_BASE + 64 * 1 + 4 * 2:04x} {fields[1][2].word():08x} ffffffff")

    # Uncorrectable type word: no evaluation and no commit until it is rewritten
    out.line(f"I {ARR_TYPE:x} 1 9 1")
    out.line(f"W {TYPE_BASE + 4 * 2:04x} {types[2].word():08x}")
    out.fault(FAULT_TABLE_CORRUPT, ARR_TYPE, 2)
    out.line(f"R {TYPE_BASE + 4 * 2:04x} 00000000 00000000")
    pkt_id = traffic(out, rng, types, fields, 80, pkt_id, table_bad=True,
                     allowed_types=set(range(TYPES)) - {2})
    out.line("D")
    out.line(f"W {TYPE_BASE + 4 * 2:04x} {types[2].word():08x}")
    pkt_id = traffic(out, rng, types, fields, 80, pkt_id)
    out.line("D")

    # Scrub finds and corrects a single-bit error without any lookup
    out.line(f"I {ARR_FIELD:x} 16 0 0")
    out.line(f"W {FIELD_BASE + 64 * 7 + 4 * 9:04x} {fields[7][9].word():08x}")
    out.fault(FAULT_ECC_CORRECTED, ARR_FIELD, 7 * 16 + 9)
    out.line("S 1 2")
    out.line("Y 1400")
    out.line("S 0 0")
    out.line(f"R {FIELD_BASE + 64 * 7 + 4 * 9:04x} {fields[7][9].word():08x} ffffffff")
    out.line("D")

    # Layouts that the specification makes unusable or a format error
    pkt_id = directed_layouts(out, rng, pkt_id)

    # Several ECC events in one lookup
    pkt_id = directed_ecc(out, rng, types, fields, pkt_id)

    # A corrected word is written back once, whichever read finds it first
    pkt_id = directed_races(out, rng, types, fields, pkt_id)

    # Flips taken by initialization and write-backs
    pkt_id = directed_writers(out, rng, types, fields, pkt_id)

    # Host writes around the scrub read of a flipped word
    directed_scrub_meets(out, rng, types, fields)

    # Reset in mid-traffic: outputs of the cut traffic are not checked, the
    # tables come back empty and a register access right after reset works
    out.checkpoint()
    out.line("P 90 90 100 0")
    pkt_id = traffic(out, rng, types, fields, 200, pkt_id)
    out.line(f"Z 300 {out.sym_lines:x} {out.fld_lines:x}")
    out.counts = {"unknown": 0, "format": 0}
    out.tokens = 0
    empty_types = [Type(0, 0, 0, 0, 0)] * TYPES
    empty_fields = [[Field(0, 4, 0, 0, 0, 0)] * FIELDS] * TYPES
    pkt_id = traffic(out, rng, empty_types, empty_fields, 30, pkt_id)
    out.line("D")
    out.write_tables(rng, types, fields)
    pkt_id = traffic(out, rng, types, fields, 200, pkt_id)
    out.line("D")

    out.close()


if __name__ == "__main__":
    main()
