# =============================================================================
# state_host_tests.py : instrument state, symbol table and host operations
# =============================================================================

import random

from . import fp
from . import profile as pf
from . import regs
from .edge_tests import (MAX_SUBNORMAL, MIN_NORMAL, MIN_SUBNORMAL, NEG_QNAN, NEG_SNAN,
                         POS_SNAN, message_type, raw_fields, raw_message)
from .engine import KIND_FP32, KIND_SYMBOL
from .error_tests import drain_faults, finish, host_read_result, inject, start
from .frames import MODE_FLOOD, MODE_LINE, Frame, Message, build_frame, packet_payload
from .tests import ALWAYS_HIGH, NEVER, close, same_partition, test, thresholds

# -----------------------------------------------------------------------------
# Shared steps
# -----------------------------------------------------------------------------


def state_counts(sc, label):
    """Counts are complete once no input has arrived for 2,000 cycles."""
    sc.idle(2000)
    sc.write(regs.COMMAND, regs.CMD_STATS_SNAPSHOT)
    for name in ("STATE_READS", "STATE_WRITES", "HOST_OPS", "MSG_UNKNOWN_SYMBOL",
                 "MSG_PARTITION_MISMATCH"):
        sc.read(regs.counter_addr(name), f"{name} {label}")


def alias(symbol, item, partition=None):
    return pf.Instrument(symbol, item.slot, item.partition if partition is None else partition)


# -----------------------------------------------------------------------------
# Update operations on every pair of special values
# -----------------------------------------------------------------------------

T_PRIME = 10
T_MIN = 11
T_MAX = 12
T_EWMA = 13
T_CHAIN = 14
T_CROSSED = 15

PAIR_FIELDS = 14

SPECIAL_VALUES = [
    fp.POS_ZERO, fp.NEG_ZERO, fp.POS_INF, fp.NEG_INF, fp.QNAN, NEG_QNAN, POS_SNAN, NEG_SNAN,
    MIN_SUBNORMAL, 0x80000000 | MAX_SUBNORMAL, MIN_NORMAL, fp.MAX_NORMAL, 0xFF7FFFFF,
    fp.from_float(1.0), fp.from_float(-1.0), 0x7FC12345,
]

# (ALPHA, BETA) of each EWMA word: ones, a plain average, a difference, zero, negative
# zero, subnormal and huge coefficients, infinities and NaNs
EWMA_COEFFICIENTS = [
    (0x3F80, 0x3F80), (0x3E80, 0x3F40), (0xBF80, 0x3F80), (0x0000, 0x3F80),
    (0x3F80, 0x0000), (0x8000, 0x8000), (0x0080, 0x3F00), (0x7F00, 0x3F80),
    (0x7F80, 0x3F80), (0x3F80, 0xFF80), (0x0001, 0x3F80), (0x3F80, 0x0001),
    (0x4000, 0x3F00), (0x3F00, 0x4000), (0x7FC0, 0x3F80), (0x3F80, 0x7F81),
]


def pair_source(word):
    return word % PAIR_FIELDS + 1


def pair_tables(sc):
    fields = raw_fields(PAIR_FIELDS)
    updates = {w: (pf.U["store"], pair_source(w), 0, 0) for w in range(16)}
    message_type(sc, T_PRIME, fields, updates, evaluate=0, marker=PAIR_FIELDS)
    for msg_type, op in ((T_MIN, "min"), (T_MAX, "max")):
        updates = {w: (pf.U[op], pair_source(w), 0, 0) for w in range(16)}
        message_type(sc, msg_type, fields, updates, evaluate=0, marker=PAIR_FIELDS)
    updates = {w: (pf.U["ewma"], pair_source(w)) + EWMA_COEFFICIENTS[w] for w in range(16)}
    message_type(sc, T_EWMA, fields, updates, evaluate=0, marker=PAIR_FIELDS)

    # chain words: an exact sum, a count, running min and max, and three averages
    chain_fields = {0: (1, 4, 4, KIND_SYMBOL, 0, 0), 1: (1, 8, 4, KIND_FP32, 0, 0),
                    2: (1, 12, 4, KIND_FP32, 0, 0)}
    chain = {
        0: (pf.U["ewma"], 1, 0x3F80, 0x3F80),
        1: (pf.U["min"], 1, 0, 0),
        2: (pf.U["max"], 1, 0, 0),
        3: (pf.U["ewma"], 2, 0x3E80, 0x3F40),
        4: (pf.U["store"], 2, 0, 0),
        5: (pf.U["min"], 2, 0, 0),
        6: (pf.U["max"], 2, 0, 0),
        7: (pf.U["ewma"], 1, 0xBF80, 0x3F80),
        8: (pf.U["ewma"], 2, 0x3F00, 0x3F00),
    }
    message_type(sc, T_CHAIN, chain_fields, chain, evaluate=0, marker=2)

    # a second chain type on overlapping words, with other operations and sources
    crossed = {
        0: (pf.U["ewma"], 2, 0x3F80, 0x3F80),
        1: (pf.U["max"], 2, 0, 0),
        2: (pf.U["min"], 1, 0, 0),
        4: (pf.U["ewma"], 1, 0x3F00, 0x3F00),
        7: (pf.U["store"], 1, 0, 0),
        9: (pf.U["ewma"], 1, 0x3F80, 0x3F80),
        15: (pf.U["ewma"], 2, 0x3E80, 0x3F40),
    }
    message_type(sc, T_CROSSED, chain_fields, crossed, evaluate=0, marker=2)


def chunks(pairs, size, rng):
    out = []
    for start_index in range(0, len(pairs), size):
        chunk = pairs[start_index:start_index + size]
        while len(chunk) < size:
            chunk.append((rng.choice(SPECIAL_VALUES), rng.choice(SPECIAL_VALUES)))
        out.append(chunk)
    return out


@test
def test_state_update_special_pairs(sc):
    """Every pair of 16 special FP32 values as the word before (s) and the field (x)
    of min, max and EWMA, with 16 coefficient pairs on the EWMA words. The word before
    comes from the message just ahead in the same packet, from a committed packet, or
    is missing after a host clear, which must store x unchanged, NaNs included. Chains
    of 16-byte messages at one beat per cycle then update one or two instruments back
    to back, first of one type and then of two types whose words overlap."""
    rng = random.Random(414)
    items = same_partition(sc, 6)
    feed = pf.Feed()
    pf.bring_up(sc, items, tables=pair_tables)

    pairs = [(s, x) for s in SPECIAL_VALUES for x in SPECIAL_VALUES]
    groups = chunks(pairs, PAIR_FIELDS, rng)

    def read_all(label, used):
        for k, item in enumerate(used):
            sc.check_state(item.symbol, f"{label} instrument {k}", settle=1000 if k == 0 else 0)

    for msg_type, name in ((T_MIN, "min"), (T_MAX, "max"), (T_EWMA, "ewma")):
        sc.comment(f"{name}: the word before from the message ahead in the packet")
        for start_index in range(0, len(groups), len(items)):
            batch = groups[start_index:start_index + len(items)]
            used = items[:len(batch)]
            messages = []
            for item, chunk in zip(used, batch):
                messages.append(raw_message(T_PRIME, 64, item, [s for s, _ in chunk], rng))
                messages.append(raw_message(msg_type, 64, item, [x for _, x in chunk], rng))
            sc.send([feed.frame(0, messages)])
            read_all(f"{name} in one packet", used)

        sc.comment(f"{name}: the word before from the committed state")
        for start_index in range(0, len(groups), len(items)):
            batch = groups[start_index:start_index + len(items)]
            used = items[:len(batch)]
            primes = [raw_message(T_PRIME, 64, item, [s for s, _ in chunk], rng)
                      for item, chunk in zip(used, batch)]
            operations = [raw_message(msg_type, 64, item, [x for _, x in chunk], rng)
                          for item, chunk in zip(used, batch)]
            sc.send([feed.frame(0, primes), feed.frame(0, operations[::-1])])
            read_all(f"{name} across packets", used)

    sc.comment("every word missing after a host clear: each operation stores x as it is")
    for msg_type, name in ((T_MIN, "min"), (T_MAX, "max"), (T_EWMA, "ewma")):
        for k, item in enumerate(items[:3]):
            sc.host_clear(item.symbol, settle=1000 if k == 0 else 0)
        values = [SPECIAL_VALUES[(3 * k) % 16:] + SPECIAL_VALUES[:(3 * k) % 16]
                  for k in range(3)]
        sc.send([feed.frame(0, [raw_message(msg_type, 64, item, row[:PAIR_FIELDS], rng)
                                for item, row in zip(items[:3], values)])])
        read_all(f"{name} after a clear", items[:3])
        state_counts(sc, f"after the {name} messages on cleared instruments")

    sc.comment("chains of 16-byte messages at one beat per cycle")
    a, b = items[0], items[1]
    sc.host_clear(a.symbol)
    sc.host_clear(b.symbol, settle=0)

    def chain(item, integer, msg_type=T_CHAIN):
        x = fp.from_float(float(integer))
        y = rng.choice(SPECIAL_VALUES) if rng.random() < 0.1 else fp.from_float(
            rng.uniform(-50.0, 50.0))
        msg = Message(msg_type, 16, rng.randint(0, 255))
        return msg.put(4, 4, item.symbol).put(8, 4, x).put(12, 4, y)

    patterns = [[a] * 91, [a, b] * 45 + [a], [a, a, b, b] * 22 + [a, a, b],
                [a] * 45 + [b] * 46]
    for pattern in patterns:
        sc.send([feed.frame(0, [chain(item, rng.randint(-64, 64)) for item in pattern],
                            mode=MODE_FLOOD, idle=600)])
        read_all("chain", [a, b])

    sc.comment("the two chain types in turn on overlapping words")
    for pattern in patterns:
        types = [[T_CHAIN, T_CROSSED][k % 2] if k % 7 else T_CROSSED
                 for k in range(len(pattern))]
        sc.send([feed.frame(0, [chain(item, rng.randint(-64, 64), msg_type)
                                for item, msg_type in zip(pattern, types)],
                            mode=MODE_FLOOD, idle=600)])
        read_all("crossed chain", [a, b])
    close(sc, items, partitions=(0,))


# -----------------------------------------------------------------------------
# One slot reached through symbols of two partitions
# -----------------------------------------------------------------------------


@test
def test_state_alias_epochs(sc):
    """Slot a is reached through its own symbol and a second one of partition 0 and
    through one of partition 1, and gaps keep the two epochs apart. Host operations
    through each symbol, a poisoned row read through each partition, snapshots and
    updates through either, and host operations back to back with packets that name
    the slot. The counts of state accesses and host operations are compared after
    every step."""
    rng = random.Random(415)
    items = pf.instruments(6, sc.instruments)
    a, b, c = items[0], items[3], items[1]
    same = alias(9100, a)
    other = alias(9200, a, partition=1)
    feed = pf.Feed()
    start(sc, items)
    pf.map_symbol(sc, same.symbol, a.slot, 0)
    pf.map_symbol(sc, other.symbol, a.slot, 1)
    thresholds(sc, a, ALWAYS_HIGH)
    thresholds(sc, c, NEVER)

    def gap(partition, item):
        feed.next[partition] += 3
        sc.send([feed.frame(partition, [pf.status(item, rng)])])

    def read_each(label):
        for symbol, name in ((a.symbol, "own"), (same.symbol, "partition 0 alias"),
                             (other.symbol, "partition 1 alias")):
            host_read_result(sc, symbol, f"{label} through the {name}")

    sc.comment("a written in partition 0, then EPOCH[0] = 1 and EPOCH[1] = 2")
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.trade(same, rng)])])
    gap(0, b)
    gap(1, c)
    gap(1, c)
    sc.idle(1000)
    read_each("stale in partition 0")
    state_counts(sc, "after the gaps")

    sc.comment("a clear through partition 1 and a read through partition 0 at once")
    sc.host_command(regs.CMD_HOST_CLEAR, other.symbol)
    host_read_result(sc, a.symbol, "cleared through partition 1")
    sc.comment("a is stale for partition 0 and current for partition 1")
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.status(same, rng), pf.quote(b, rng)])])
    sc.send([feed.frame(1, [pf.quote(other, rng), pf.status(c, rng), pf.trade(other, rng)])])
    sc.idle(1000)
    read_each("updated through partition 1")
    state_counts(sc, "after the clear through partition 1")

    sc.comment("a clear through partition 0 writes a double-bit error into the row")
    sc.set_enable(False)
    inject(sc, regs.ARR_STATE, bit_a=2, bit_b=30)
    sc.host_command(regs.CMD_HOST_CLEAR, same.symbol)
    host_read_result(sc, other.symbol, "uncorrectable row through partition 1")
    sc.comment("the poisoned row reads the complement of each reader's EPOCH")
    read_each("poisoned")
    state_counts(sc, "after the poisoned row")
    drain_faults(sc, "poisoned row")

    sc.comment("the poisoned row is stale for both partitions until a snapshot")
    sc.set_enable(True)
    sc.send([feed.frame(1, [pf.quote(other, rng), pf.trade(other, rng)])])
    sc.send([feed.frame(0, [pf.quote(same, rng), pf.status(a, rng)])])
    sc.idle(1000)
    read_each("still poisoned")
    sc.send([feed.frame(0, [pf.snapshot(a, rng), pf.quote(same, rng)])])
    sc.idle(1000)
    read_each("refreshed in partition 0")
    sc.send([feed.frame(1, [pf.quote(other, rng)])])
    sc.send([feed.frame(0, [pf.trade(a, rng)])])
    sc.idle(1000)
    read_each("after one packet of each partition")
    state_counts(sc, "after the snapshot")

    sc.comment("a gapped snapshot through partition 1 stores EPOCH[1] + 1")
    feed.next[1] += 2
    sc.send([feed.frame(1, [pf.quote(other, rng), pf.snapshot(other, rng),
                            pf.quote(other, rng)])])
    sc.send([feed.frame(0, [pf.quote(a, rng)])])
    sc.idle(1000)
    read_each("after the gapped snapshot")

    sc.comment("equal epochs: both partitions find a current")
    gap(0, b)
    gap(0, b)
    sc.check_sequence((0, 1))
    sc.send([feed.frame(0, [pf.status(same, rng), pf.quote(a, rng)]),
             feed.frame(1, [pf.trade(other, rng)])])
    sc.idle(1000)
    read_each("with equal epochs")
    state_counts(sc, "with equal epochs")

    sc.comment("host operations back to back with packets that name a")
    for k in range(4):
        symbol = [a.symbol, other.symbol, same.symbol, other.symbol][k]
        sc.host_clear(symbol, settle=0)
        partition = k % 2
        name = a if partition == 0 else other
        sc.send([feed.frame(partition, [pf.quote(name, rng), pf.status(name, rng)])])
        sc.idle(1000)
        host_read_result(sc, [other.symbol, a.symbol][k % 2], f"round {k} read")
        sc.host_command(regs.CMD_HOST_READ, 0x4000 | a.symbol)
        sc.read(regs.STATE_VALID, f"round {k} symbol past the table")
    state_counts(sc, "after the rounds")
    finish(sc, [a, same, other, b, c], partitions=(0, 1))


# -----------------------------------------------------------------------------
# Symbol entries rewritten between packets
# -----------------------------------------------------------------------------


@test
def test_state_symbol_rewrite(sc):
    """The entry of a symbol is rewritten between two packets while the slot it named is
    still the active context of the last packet: moved to another slot and back,
    invalidated with its slot bits kept, moved to partition 1 and back. The next
    packet opens with that symbol, and its signal records carry the slot it resolved
    to. The entry is then rewritten 24 times while a packet names its alias, which must
    resolve as before. Symbols that differ from a mapped one only above bit 13 must be
    unknown to messages and host operations, and SYMBOL_INDEX keeps bits 13:0 only."""
    rng = random.Random(416)
    items = pf.instruments(6, sc.instruments)
    a, b, c = items[0], items[3], items[1]
    home = alias(9300, a)
    spare = pf.Instrument(9400, sc.instruments - 1, 0)
    feed = pf.Feed()
    pf.bring_up(sc, items)
    pf.map_symbol(sc, home.symbol, a.slot, 0)
    pf.map_symbol(sc, spare.symbol, spare.slot, 0)
    thresholds(sc, a, ALWAYS_HIGH)
    thresholds(sc, spare, ALWAYS_HIGH)
    thresholds(sc, b, NEVER)
    thresholds(sc, c, NEVER)

    def rewrite(valid, slot, partition, label):
        sc.wait_records()
        sc.comment(label)
        sc.write(regs.SYMBOL_INDEX, a.symbol)
        sc.write(regs.SYMBOL_ENTRY, regs.encode_symbol(valid, slot, partition))
        sc.read(regs.SYMBOL_ENTRY, f"SYMBOL_ENTRY {label}")

    def read_slots(label):
        sc.check_state(home.symbol, f"{label} slot of a")
        sc.check_state(spare.symbol, f"{label} spare slot", settle=0)
        sc.check_state(a.symbol, f"{label} symbol of a", settle=0)

    sc.comment("a is the last context of the packet")
    sc.send([feed.frame(0, [pf.quote(b, rng), pf.quote(a, rng), pf.status(a, rng)])])

    rewrite(True, spare.slot, 0, "a moved to the spare slot")
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.status(a, rng), pf.quote(home, rng)]),
             feed.frame(0, [pf.trade(a, rng), pf.quote(b, rng)])])
    read_slots("after the move")

    sc.comment("the spare slot last, then a moved back")
    sc.send([feed.frame(0, [pf.quote(b, rng), pf.quote(a, rng)])])
    rewrite(True, a.slot, 0, "a moved back")
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.quote(spare, rng), pf.trade(a, rng)])])
    read_slots("after the move back")

    sc.comment("a last again, then invalidated with its slot bits kept")
    sc.send([feed.frame(0, [pf.quote(b, rng), pf.trade(a, rng)])])
    rewrite(False, a.slot, 0, "a invalidated")
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.status(a, rng), pf.quote(home, rng)])])
    state_counts(sc, "after the invalid entry")

    sc.comment("a gap on partition 1, then a valid again in partition 1")
    feed.next[1] += 4
    sc.send([feed.frame(1, [pf.quote(c, rng)])])
    sc.send([feed.frame(0, [pf.quote(b, rng), pf.quote(home, rng)])])
    rewrite(True, a.slot, 1, "a moved to partition 1")
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.quote(b, rng)]),
             feed.frame(1, [pf.quote(a, rng), pf.status(c, rng), pf.quote(a, rng)])])
    read_slots("after partition 1")
    sc.host_clear(a.symbol, settle=0)
    sc.send([feed.frame(1, [pf.quote(a, rng), pf.quote(c, rng)])])
    sc.send([feed.frame(0, [pf.quote(home, rng)])])
    read_slots("after the clear in partition 1")
    rewrite(True, spare.slot, 0, "a moved to the spare slot in partition 0")
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.quote(home, rng), pf.quote(a, rng)])])
    read_slots("back in partition 0")
    state_counts(sc, "after the rewrites")

    sc.comment("the entry of a rewritten again and again while a packet names its alias")
    messages = []
    for k in range(12):
        messages += [pf.quote(home, rng) if k % 3 == 0 else pf.status(home, rng),
                     pf.status(b, rng), pf.status(spare, rng), pf.status(home, rng),
                     pf.status(b, rng), pf.status(b, rng)]
    frame = feed.frame(0, messages)
    batch = sc.send([frame], wait=False)
    sc.wait_beat(frame, 4)
    sc.write(regs.SYMBOL_INDEX, a.symbol)
    for k in range(24):
        slot, partition, valid = [(a.slot, 0, True), (spare.slot, 1, True),
                                  (a.slot, 0, False), (spare.slot, 0, True)][k % 4]
        sc.write(regs.SYMBOL_ENTRY, regs.encode_symbol(valid, slot, partition))
    sc.wait_sent(batch)
    sc.wait_records()
    sc.read(regs.SYMBOL_ENTRY, "SYMBOL_ENTRY of a after the rewrites in the packet")
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.quote(home, rng), pf.status(a, rng)])])
    read_slots("after the rewrites in the packet")

    sc.comment("symbols that match a mapped one in bits 13:0 only")
    rewrite(True, a.slot, 0, "a at its own slot")
    high = [a.symbol | 1 << bit for bit in range(14, 32)]
    ghosts = [pf.Instrument(symbol, a.slot, 0) for symbol in high]
    for start_index in range(0, len(ghosts), 6):
        messages = []
        for ghost in ghosts[start_index:start_index + 6]:
            messages += [pf.quote(ghost, rng), pf.status(b, rng)]
        sc.send([feed.frame(0, messages + [pf.quote(a, rng)])])
    state_counts(sc, "after messages of symbols past the table")
    sc.check_state(a.symbol, "a before the host operations past the table")
    for symbol in high[::5] + [high[-1]]:
        sc.host_command(regs.CMD_HOST_CLEAR, symbol)
        host_read_result(sc, symbol, f"symbol {symbol:#010x}")
    sc.check_state(a.symbol, "a after the host operations past the table")
    state_counts(sc, "after host operations of symbols past the table")

    sc.comment("SYMBOL_INDEX with bits above 13 set")
    sc.write(regs.SYMBOL_INDEX, 0xFFFFC000 | c.symbol)
    sc.read(regs.SYMBOL_INDEX, "SYMBOL_INDEX with high bits written")
    sc.write(regs.SYMBOL_ENTRY, regs.encode_symbol(True, spare.slot, c.partition))
    moved_c = pf.Instrument(c.symbol, spare.slot, c.partition)
    sc.send([feed.frame(c.partition, [pf.quote(moved_c, rng)])])
    close(sc, [a, home, spare, b, moved_c], partitions=(0, 1))


# -----------------------------------------------------------------------------
# Host reads swept across committing packets that restore their instrument
# -----------------------------------------------------------------------------

T_SET_LOW = 10
T_SET_HIGH = 11
SET_FIELDS = 6


def set_tables(sc):
    fields = raw_fields(SET_FIELDS)
    message_type(sc, T_SET_LOW, fields,
                 {w: (pf.U["store"], w + 1, 0, 0) for w in range(SET_FIELDS)},
                 evaluate=0, marker=SET_FIELDS)
    message_type(sc, T_SET_HIGH, fields,
                 {8 + w: (pf.U["store"], w + 1, 0, 0) for w in range(SET_FIELDS)},
                 evaluate=0, marker=SET_FIELDS)


@test
def test_state_read_in_packet(sc):
    """A committing packet writes other values into the low and high words of a, then
    the values that a held before, among updates of 20 other instruments, so a's
    committed state is the same on both sides of the packet. HOST_READ of a, through
    its own symbol or an alias, is written at every fourth beat of the packet and up to
    160 cycles after its last beat, while the packet's versions drain, and must always
    return the committed words. Every other round fails on tuser. STATS_SNAPSHOT
    written while the read may be pending must be taken. Then HOST_CLEAR and HOST_READ
    fall at the start, middle and end of packets that change no state: whole and
    partial duplicates, a padded heartbeat, PARTITION 0x13, a filter drop, unknown
    symbols, partition mismatches and a tuser error."""
    rng = random.Random(417)
    items = same_partition(sc, 21)
    a, others = items[0], items[1:]
    second = alias(9500, a)
    feed = pf.Feed()
    pf.bring_up(sc, items, tables=set_tables)
    pf.map_symbol(sc, second.symbol, a.slot, 0)

    def values():
        return [fp.from_float(rng.uniform(-1000.0, 1000.0)) for _ in range(SET_FIELDS)]

    def setter(msg_type, item, words):
        return raw_message(msg_type, 32, item, words, rng)

    low, high = values(), values()
    sc.send([feed.frame(0, [setter(T_SET_LOW, a, low), setter(T_SET_HIGH, a, high)]
                        + [setter(T_SET_LOW, item, values()) for item in others])])
    sc.check_state(a.symbol, "a before the rounds")

    def read_pending(symbol, label):
        sc.write(regs.COMMAND_ARG, symbol)
        sc.write(regs.COMMAND, regs.CMD_HOST_READ)
        sc.write(regs.COMMAND, regs.CMD_STATS_SNAPSHOT, expect=regs.OKAY)
        sc.write(regs.COMMAND, 0x7F, expect=regs.SLVERR)
        sc.poll(regs.COMMAND_STATUS, 1, 0, 100000, f"{label} BUSY")
        sc.read(regs.STATE_VALID, f"{label} STATE_VALID")
        sc.read(regs.STATE_EPOCH, f"{label} STATE_EPOCH")
        for w in list(range(SET_FIELDS)) + list(range(8, 8 + SET_FIELDS)):
            sc.read(regs.STATE_WORD + 4 * w, f"{label} STATE_WORD[{w}]")

    points = [("beat", beat) for beat in range(0, 112, 4)] + [("after", delay) for delay in
                                                              (0, 10, 20, 40, 80, 160)]
    for round_, (where, at) in enumerate(points):
        failing = round_ % 2 == 1
        symbol = second if round_ % 3 == 2 else a
        middle = others[:]
        rng.shuffle(middle)
        messages = ([setter(T_SET_LOW, symbol, values()), setter(T_SET_HIGH, a, values())]
                    + [setter(T_SET_LOW, item, values()) for item in middle[:10]]
                    + [setter(T_SET_HIGH, second, values()), setter(T_SET_LOW, a, values())]
                    + [setter(T_SET_LOW, item, values()) for item in middle[10:]]
                    + [setter(T_SET_LOW, symbol, low), setter(T_SET_HIGH, second, high)])
        frame = feed.frame(0, messages, tuser=failing, advance=not failing)
        label = f"round {round_} read {where} {at}{' failing' if failing else ''}"
        sc.comment(label)
        batch = sc.send([frame], wait=False)
        if where == "beat":
            sc.wait_beat(frame, at)
        else:
            sc.wait_sent(batch)
            sc.idle(at)
        read_pending([a, second][round_ % 2].symbol, label)
        sc.wait_sent(batch)
    state_counts(sc, "after the rounds")

    sc.comment("host operations during packets that change no state")
    stranger = pf.Instrument(7777, 0, 0)
    mismatch = pf.Instrument(9600, others[0].slot, 0)
    pf.map_symbol(sc, mismatch.symbol, others[0].slot, 1)
    quiet = [
        ("whole duplicate", lambda m: feed.frame(0, m, sequence=feed.next[0] - len(m) - 5,
                                                 advance=False)),
        ("partial duplicate", None),
        ("heartbeat with padding", lambda m: padded(feed.frame(0, []), 900)),
        ("partition 0x13", lambda m: build_frame(packet_payload(0x13, 0, m))),
        ("dropped by the filter", lambda m: feed.frame(0, m, dport=5001, advance=False)),
        ("unknown symbols", None),
        ("partition mismatches", None),
        ("tuser", lambda m: feed.frame(0, m, tuser=True, advance=False)),
    ]
    for k, (name, make) in enumerate(quiet):
        filler = [setter(T_SET_LOW, a, values()) for _ in range(30)]
        if name == "partial duplicate":
            kept = [setter(T_SET_LOW, item, values()) for item in others[:15]]
            frame = feed.frame(0, filler + kept, sequence=feed.next[0] - len(filler))
        elif name == "unknown symbols":
            frame = feed.frame(0, [setter(T_SET_LOW, stranger, values()) for _ in range(40)])
        elif name == "partition mismatches":
            frame = feed.frame(0, [setter(T_SET_LOW, mismatch, values()) for _ in range(40)])
        else:
            frame = make(filler)
        beats = len(frame.data) // 8
        for at in (1, beats // 3, beats - 2):
            code = regs.CMD_HOST_CLEAR if (k + at) % 2 else regs.CMD_HOST_READ
            label = f"{name} {'clear' if code == regs.CMD_HOST_CLEAR else 'read'} at beat {at}"
            sc.comment(label)
            batch = sc.send([frame], wait=False) if at == 1 else sc.send(
                [copy_frame(frame)], wait=False)
            sc.wait_beat(sc.frames[-1], at)
            sc.host_command(code, [a, second][at % 2].symbol)
            sc.wait_sent(batch)
            host_read_result(sc, a.symbol, f"a after {label}")
        sc.send([feed.frame(0, [setter(T_SET_HIGH, a, values())])])
    state_counts(sc, "after the quiet packets")
    close(sc, [a, second] + others[:3], partitions=(0,))


def padded(frame, extra):
    return Frame(frame.data + bytes(extra), frame.payload_offset)


def copy_frame(frame):
    """The same frame bytes sent again, for a packet that changes no state."""
    return Frame(frame.data, frame.payload_offset, tuser=frame.tuser, mode=frame.mode)


# -----------------------------------------------------------------------------
# Host clear behind a drain, then packets that name the cleared instrument
# -----------------------------------------------------------------------------


@test
def test_state_clear_then_abort(sc):
    """HOST_CLEAR of a is written while a packet of 91 other instruments drains, and
    a packet that names a follows as soon as BUSY falls, with a second one behind it
    at once. The first fails (tuser, trailing bytes, a short count, a whole
    duplicate) or commits, and the second commits or fails. A failing packet must
    restore a to its cleared version, including while that version may still wait
    behind the drain, and the evaluations of a show which words it finds. Every other
    round sends its frames at one beat per cycle."""
    rng = random.Random(418)
    items = [pf.Instrument(2000 + k, (37 * k + 11) % sc.instruments, 0) for k in range(96)]
    a, b, others = items[0], items[1], items[5:96]
    feed = pf.Feed()
    pf.bring_up(sc, items)
    thresholds(sc, a, ALWAYS_HIGH)
    thresholds(sc, b, NEVER)
    for item in others:
        thresholds(sc, item, NEVER)

    def fill(item):
        sc.send([feed.frame(0, [pf.quote(item, rng), pf.trade(item, rng), pf.tick(item, rng),
                                pf.status(item, rng), pf.wide(item, rng)])])

    def first_packet(kind, mode):
        messages = [pf.status(a, rng), pf.quote(a, rng), pf.status(b, rng), pf.trade(a, rng)]
        if kind == "tuser":
            return feed.frame(0, messages, tuser=True, advance=False, mode=mode)
        if kind == "trailer":
            return feed.frame(0, messages, trailer=bytes(8), advance=False, mode=mode)
        if kind == "count":
            return feed.frame(0, messages, count=5, advance=False, mode=mode)
        if kind == "duplicate":
            return feed.frame(0, messages, sequence=feed.next[0] - 4, advance=False,
                              mode=mode)
        return feed.frame(0, messages, mode=mode)

    def second_packet(failing, mode):
        messages = [pf.tick(a, rng), pf.status(b, rng), pf.quote(a, rng)]
        return feed.frame(0, messages, tuser=failing, advance=not failing, mode=mode)

    fill(a)
    fill(b)
    kinds = ["tuser", "trailer", "count", "duplicate", "commit"]
    for round_ in range(10):
        kind = kinds[round_ % len(kinds)]
        failing_second = round_ >= len(kinds)
        label = f"round {round_}: {kind} then {'a failing' if failing_second else 'a good'} packet"
        sc.comment(label)
        if round_ % 2:
            fill(a)
        # every other round runs at one beat per cycle
        mode = MODE_FLOOD if round_ % 2 == 0 else MODE_LINE
        drain = feed.frame(0, [pf.status(item, rng) for item in rng.sample(others, 91)],
                           mode=mode)
        batch = sc.send([drain], wait=False)
        if round_ % 3 == 0:
            sc.wait_beat(drain, 60 + 40 * (round_ // 3))
        else:
            sc.wait_sent(batch)
            sc.idle(8 * round_)
        sc.host_clear(a.symbol, settle=0)
        sc.wait_sent(batch)
        sc.send([first_packet(kind, mode), second_packet(failing_second, mode)])
        sc.check_state(a.symbol, f"{label}, a")
    state_counts(sc, "after the rounds")
    close(sc, [a, b] + others[:4], partitions=(0,))


# -----------------------------------------------------------------------------
# Host clears that wrap the speculative context buffer
# -----------------------------------------------------------------------------


@test
def test_state_clear_ring_wrap(sc):
    """Symbol 0 and slot 0 are cleared after a gapped heartbeat, before any lookup has
    named them, and then updated. 200 instruments are given state by full packets,
    then cleared one after the other with no traffic, so that the versions of the
    clears alone wrap the 128 entries of the speculative context buffer several times.
    HOST_READ of an instrument cleared 130 clears before, of one not cleared yet and
    of the one just cleared falls among them, and packets then name cleared and
    untouched instruments again, the first clear's instrument first."""
    rng = random.Random(400)
    count = min(200, sc.instruments - 8)
    items = [pf.Instrument(3000 + k, (37 * k + 3) % sc.instruments, 0) for k in range(count)]
    feed = pf.Feed()
    pf.bring_up(sc, items[:8])
    for item in items[8:]:
        pf.map_symbol(sc, item.symbol, item.slot, 0)
    for k in range(0, count, 8):
        thresholds(sc, items[k], ALWAYS_HIGH)

    sc.comment("symbol 0 and slot 0 cleared after a gapped heartbeat, before any lookup")
    zero = pf.Instrument(0, 0, 0)
    pf.map_symbol(sc, zero.symbol, zero.slot, 0)
    thresholds(sc, zero, ALWAYS_HIGH)
    sc.send([feed.frame(0, [])])
    feed.next[0] += 3
    sc.send([feed.frame(0, [])])
    sc.host_clear(zero.symbol)
    host_read_result(sc, zero.symbol, "slot 0 after its clear")
    sc.send([feed.frame(0, [pf.status(zero, rng), pf.quote(zero, rng)])])
    host_read_result(sc, zero.symbol, "slot 0 after its first packet")

    sc.comment("state for every instrument")
    for start_index in range(0, count, 91):
        group = items[start_index:start_index + 91]
        sc.send([feed.frame(0, [pf.status(item, rng) for item in group]),
                 feed.frame(0, [pf.status(item, rng) for item in group[::-1]])])
    sc.idle(1000)

    sc.comment("clears of every instrument in turn, with reads among them")
    for k, item in enumerate(items):
        sc.host_command(regs.CMD_HOST_CLEAR, item.symbol)
        if k % 10 == 9:
            for other in (items[k - 130] if k >= 130 else items[k // 2], item,
                          items[(k + 1) % count]):
                host_read_result(sc, other.symbol, f"clear {k} symbol {other.symbol}")
    state_counts(sc, "after the clears")

    sc.comment("packets name the cleared instruments again")
    sc.send([feed.frame(0, [pf.quote(items[0], rng)]
                        + [pf.status(item, rng) for item in items[1:90]]),
             feed.frame(0, [message for item in items[::8][:8]
                            for message in [pf.quote(item, rng)]
                            + [pf.status(items[1], rng) for _ in range(8)]])])
    sc.host_command(regs.CMD_HOST_CLEAR, items[8].symbol)
    sc.send([feed.frame(0, [pf.quote(items[8], rng), pf.quote(items[0], rng)])])
    for item in items[:3] + items[8:9] + items[-3:]:
        host_read_result(sc, item.symbol, f"symbol {item.symbol} after the packets")
    state_counts(sc, "after the packets")
    close(sc, [zero] + items[::23], partitions=(0,))
