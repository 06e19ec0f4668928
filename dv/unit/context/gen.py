#!/usr/bin/env python3
# =============================================================================
# gen.py : context manager sequences and expected results
# =============================================================================

import random
import sys
from pathlib import Path

SYMBOLS = 16384
INSTRUMENTS = 256
STATE_WORDS = 16
MASK32 = 0xFFFFFFFF
SPACING = 4
ARRAY_IDS = {"symbol": 4, "state": 5, "scb": 6, "map": 15}


# =============================================================================
# Reference model of the context protocol
# =============================================================================

class Version:
    def __init__(self, valid=0, words=None, epoch=0, poison=False):
        self.valid = valid
        self.words = list(words) if words else [0] * STATE_WORDS
        self.epoch = epoch & MASK32
        self.poison = poison

    def copy(self):
        return Version(self.valid, self.words, self.epoch, self.poison)

    def seen(self, eff):
        """A poisoned row reads empty with an epoch that never matches."""
        if self.poison:
            return Version(0, None, ~eff)
        return self


def feature_update(base, kind, msg_idx, msg_type, eff, stale, suppress=False):
    """The testbench's stand-in for the feature unit's update program."""
    if kind == "clear":
        return Version(0, None, eff), True
    if suppress:
        # An unreadable version freezes the message, a snapshot included
        return base.copy(), False
    if kind == "snapshot":
        new = Version(0, None, eff)
    elif stale:
        return base.copy(), False
    else:
        new = base.copy()
    first = (msg_type + msg_idx) % STATE_WORDS
    x = (msg_idx * 0x01000193 + msg_type + 1) & MASK32
    for w in (first, (first + 5) % STATE_WORDS):
        if (new.valid >> w) & 1:
            new.words[w] = (new.words[w] * 3 + x) & MASK32
        else:
            new.words[w] = x
        new.valid |= 1 << w
    return new, True


class Model:
    def __init__(self):
        self.symtab = {}
        self.committed = {}
        self.epoch = [0] * 16
        self.reads = 0
        self.writes = 0
        self.unknown = 0
        self.mismatch = 0
        self.stim = []
        self.expect = []
        self.tokens = 0
        self.pkt_id = 0
        self.symbol_of = {}
        self.state_ue = set()
        self.scb_error = {}
        self.scb_drain = {}          # instrument -> code the commit drain finds
        self.map_error = {}          # instrument -> "corrected", "uncorrected" or "damaged"
        self.map_inject = None       # code taken by the next map word written
        self.ecc = {}                # (code, array) -> events
        self.gap_declares = 0

    def map_write(self, inst):
        """An allocation rewrites the map word, taking an armed injection."""
        self.map_error.pop(inst, None)
        if self.map_inject:
            self.map_error[inst] = self.map_inject
            self.map_inject = None

    def map_read(self, inst, pkt=0):
        """Lookup check of the map word. True when the word was lost."""
        code = self.map_error.pop(inst, None)
        if code is None:
            return False
        if code != "damaged":
            self.fault(code, "map", inst, pkt)
        return code != "corrected"

    def scrub_map(self, inst):
        """The scrub finds the map word: corrected, or rewritten damaged."""
        code = self.map_error[inst]
        self.fault(code, "map", inst)
        if code == "corrected":
            del self.map_error[inst]
        else:
            self.map_error[inst] = "damaged"

    def state(self, inst):
        return self.committed.get(inst, Version())

    def resolve(self, symbol):
        if symbol >= SYMBOLS or symbol not in self.symtab:
            return None
        valid, partition, slot = self.symtab[symbol]
        if not valid or slot >= INSTRUMENTS:
            return None
        return slot, partition

    def map_symbol(self, symbol, slot, partition, valid=1):
        self.symtab[symbol] = (valid, partition, slot)
        if valid:
            self.symbol_of[slot] = symbol
        self.stim.append(f"S {symbol:x} {valid} {partition:x} {slot:x}")

    def rsp(self, skip=0, suppress=0, stale=0, same=0, inst=0, eff=0, ctx=None):
        ctx = ctx or Version()
        words = " ".join(f"{w:08x}" for w in ctx.words)
        self.expect.append(f"{skip} {suppress} {stale} {same} {inst:x} {eff:08x} "
                           f"{ctx.valid:04x} {ctx.epoch:08x} {words}")

    def packet(self, partition, messages, commit, gapped=0, delay=SPACING, lost=False,
               inject_at=None):
        """messages: list of (symbol, kind, type, delay) with kind update or snapshot.

        lost: the packet aborts after the framer committed its sequence number.
        inject_at: (index, bit_a, double, bit_b) arms an SCB flip after the
        write-backs of the messages before message index."""
        pkt = self.pkt_id
        self.pkt_id += 1
        entries = []                 # [instrument, version, modified, poisoned]
        current = {}                 # instrument -> its newest entry of the packet
        prev = None
        prev_stale = 0
        eff = (self.epoch[partition] + gapped) & MASK32
        for idx, (symbol, kind, msg_type, msg_delay) in enumerate(messages):
            snap = 1 if kind == "snapshot" else 0
            if inject_at and inject_at[0] == idx:
                self.idle(20)
                self.inject("scb", inject_at[1], inject_at[2], inject_at[3])
            self.stim.append(f"M {pkt:x} {partition:x} {gapped} {snap} {symbol:x} {idx:x} "
                             f"{msg_type:x} {self.tokens:x} {msg_delay:x}")
            found = self.resolve(symbol)
            if found is None:
                self.unknown += 1
                self.rsp(skip=1)
                continue
            inst, entry_partition = found
            if entry_partition != partition:
                self.mismatch += 1
                self.rsp(skip=1)
                continue
            suppress = 0
            same = 0
            if self.map_read(inst, pkt):
                # Lost map word: a new poisoned entry, read as stale
                self.reads += 1
                self.map_write(inst)
                entries.append([inst, Version(poison=True), True, True])
                current[inst] = len(entries) - 1
                base = Version(0, None, ~eff)
                suppress = 1
            elif inst not in current:
                self.reads += 1
                if inst in self.state_ue:
                    # uncorrectable row: fault, rewritten poisoned, evaluation suppressed
                    self.state_ue.discard(inst)
                    self.committed[inst] = Version(poison=True)
                    self.fault("uncorrected", "state", inst, pkt)
                    suppress = 1
                base = self.state(inst).seen(eff)
                entries.append([inst, None, False, False])
                current[inst] = len(entries) - 1
                self.map_write(inst)
            else:
                base = entries[current[inst]][1].seen(eff)
                same = 1 if prev == inst else 0
                if inst in self.scb_error and not same:
                    # SCB word read back: corrected, or uncorrectable and read as stale
                    code = self.scb_error.pop(inst)
                    self.fault(code, "scb", inst, pkt)
                    if code == "uncorrected":
                        base = Version(0, None, ~eff)
                        suppress = 1
            stale = 1 if base.epoch != eff else 0
            if same:
                self.rsp(stale=prev_stale, same=1, inst=inst, eff=eff)
            else:
                self.rsp(suppress=suppress, stale=stale, inst=inst, eff=eff, ctx=base)
            new, mod = feature_update(base, kind, idx, msg_type, eff, stale, suppress)
            entry = entries[current[inst]]
            if mod or not entry[3]:
                entry[1] = new
                entry[3] = False
            entry[2] = entry[2] or mod
            prev = inst
            prev_stale = 1 if (stale and not (snap and not suppress)) else 0
        self.stim.append(f"T {pkt:x} {partition:x} {gapped} {1 if commit else 0} "
                         f"{1 if lost else 0} {delay:x}")
        self.tokens = (self.tokens + 1) & 0xFF
        if commit:
            for inst, version, modified, _ in entries:
                if modified:
                    self.committed[inst] = version
                    self.writes += 1
                    code = self.scb_drain.pop(inst, None)
                    if code:
                        # the drain carries the packet that wrote the entry
                        self.fault(code, "scb", inst, pkt)
                        if code == "uncorrected":
                            self.committed[inst] = Version(poison=True)
            if gapped:
                self.epoch[partition] = (self.epoch[partition] + 1) & MASK32
        elif lost:
            self.epoch[partition] = (self.epoch[partition] + 1) & MASK32
            if not gapped:
                self.stim.append(f"G {partition:x} {pkt:x}")
                self.gap_declares += 1

    def fault(self, code, array, index, pkt=0):
        codes = {"corrected": 6, "uncorrected": 7}
        self.stim.append(f"F {codes[code]:x} {ARRAY_IDS[array]:x} {index:x} {pkt:x}")
        key = (code, array)
        self.ecc[key] = self.ecc.get(key, 0) + 1

    def inject(self, array, bit_a, double=False, bit_b=0):
        self.stim.append(f"I {ARRAY_IDS[array]:x} {bit_a:x} {bit_b:x} {1 if double else 0}")
        if array == "map":
            self.map_inject = "uncorrected" if double else "corrected"

    def spacing(self, cycles):
        self.stim.append(f"V {cycles:x}")

    def scrub(self, on):
        self.stim.append(f"X {1 if on else 0}")

    def idle(self, cycles):
        self.stim.append(f"Z {cycles:x}")

    def rate(self, on):
        self.stim.append(f"P {1 if on else 0}")

    def host_lookup(self, command, symbol, delay):
        """Returns the slot and effective epoch of a host command, or None for a
        symbol that is not mapped."""
        self.stim.append(f"{command} {symbol:x} {self.tokens:x} {delay:x}")
        found = self.resolve(symbol)
        if found is None:
            self.rsp(skip=1)
            return None
        inst, partition = found
        eff = self.epoch[partition]
        self.map_read(inst)
        return inst, eff

    def host_clear(self, symbol, delay=SPACING):
        found = self.host_lookup("C", symbol, delay)
        if found is None:
            return
        inst, eff = found
        base = self.state(inst).seen(eff)
        self.rsp(stale=1 if base.epoch != eff else 0, inst=inst, eff=eff, ctx=base)
        self.committed[inst] = Version(0, None, eff)
        self.writes += 1
        self.map_write(inst)

    def host_read(self, symbol, delay=SPACING):
        found = self.host_lookup("R", symbol, delay)
        if found is None:
            return
        inst, eff = found
        result = 1
        if inst in self.state_ue:
            # uncorrectable row: no result, rewritten poisoned
            self.state_ue.discard(inst)
            self.committed[inst] = Version(poison=True)
            self.fault("uncorrected", "state", inst)
            result = 0
        base = self.state(inst).seen(eff)
        self.reads += 1
        self.rsp(suppress=1 - result, stale=1 if base.epoch != eff else 0, inst=inst, eff=eff,
                 ctx=base)
        # without a result every result register reads 0
        ctx = base if result else Version()
        words = " ".join(f"{w:08x}" for w in ctx.words)
        self.stim.append(f"W {result} {ctx.valid:04x} {ctx.epoch:08x} {words}")


# =============================================================================
# Cases
# =============================================================================

def upd(symbol, msg_type=1, delay=SPACING):
    return (symbol, "update", msg_type, delay)


def snap(symbol, msg_type=2, delay=SPACING):
    return (symbol, "snapshot", msg_type, delay)


def build():
    m = Model()

    # The testbench arms a single flip of map word 0 during initialization and
    # expects its fault, which the scrub finds before the first stimulus line
    m.ecc[("corrected", "map")] = 1

    # Symbol table: symbol 100+i maps to slot i in partition i % 4
    for i in range(120):
        m.map_symbol(100 + i, i, i % 4)
    for i in range(120, 200):
        m.map_symbol(1000 + i, i, 5)
    for i in range(91):
        m.map_symbol(3000 + i, 120 + i, 5)
    for i in range(91):
        m.map_symbol(6000 + i, i, 7)
    m.map_symbol(50, 3, 9, valid=0)         # invalid entry
    A, B, C, D = 100, 104, 108, 112          # all partition 0

    # A, B, A and A, B, C, A at minimum spacing
    m.packet(0, [snap(A), upd(B), upd(A)], True)
    m.packet(0, [upd(A), upd(B), upd(C), upd(A)], True)
    m.packet(0, [upd(A, 3), upd(B, 4), upd(A, 5), upd(B, 6), upd(A, 7)], True)

    # One instrument back to back
    m.packet(0, [upd(D, t) for t in range(8)], True)

    # Sustained rate: one message every 4 cycles for any instrument sequence
    # (the first message waits for the previous packet's token, so it starts late)
    def steady(symbols):
        return [upd(sym, k % 16, 40 if k == 0 else SPACING) for k, sym in enumerate(symbols)]

    m.rate(True)
    m.packet(0, steady([A if k % 2 == 0 else B for k in range(24)]), True)
    m.packet(0, steady([D] * 24), True)
    m.packet(0, steady([(A, B, C)[k % 3] for k in range(24)]), True)
    m.packet(0, steady([100 + 4 * k for k in range(24)]), True)
    m.packet(0, steady([(A, B, C, A, D)[k % 5] for k in range(24)]), False)
    m.rate(False)

    # A failing packet with two messages for one instrument, then a reader
    m.packet(0, [upd(A), upd(A, 2)], False)
    m.packet(0, [upd(A, 3)], True)

    # Commit and abort with the last update in flight (token right behind it)
    m.packet(0, [upd(B), upd(C)], True, delay=0)
    m.packet(0, [upd(C), upd(B)], False, delay=0)
    m.packet(0, [upd(B), upd(C)], True, delay=0)

    # Back-to-back packets where the first aborts
    m.packet(0, [upd(A), upd(B)], False, delay=0)
    m.packet(0, [upd(A, 0, 0), upd(B)], True, delay=0)
    m.packet(0, [upd(B, 0, 0), upd(A)], False, delay=0)
    m.packet(0, [upd(B, 0, 0)], True, delay=0)

    # Unknown symbols and partition mismatch
    m.packet(0, [upd(50), upd(A), upd(20000), upd(101), upd(A)], True)

    # Gap: instruments of the partition are stale until a snapshot
    m.packet(1, [upd(101)], True)
    m.packet(1, [upd(101), upd(105), snap(101), upd(101)], True, gapped=1)
    m.packet(1, [upd(105), upd(101)], True)

    # Gapped heartbeat right before a host clear and a packet
    m.packet(1, [], True, gapped=1)
    m.host_clear(105, delay=0)
    m.packet(1, [upd(105, 1, 0), upd(101)], True)
    m.packet(1, [snap(101), snap(105)], True)

    # Host clear under traffic and host reads
    m.packet(0, [upd(A), upd(B)], True, delay=0)
    m.host_clear(A, delay=0)
    m.packet(0, [upd(A, 1, 0), upd(B)], True, delay=0)
    m.host_read(A, delay=0)
    m.packet(0, [upd(A, 1, 0)], False, delay=0)
    m.host_read(A, delay=0)
    m.host_read(20000)

    # SCB fill: 91 instruments in one packet, twice back to back, then a clear
    group = [100 + i for i in range(91)]
    for p in range(4):
        m.packet(0, [snap(s) for s in group if (s - 100) % 4 == 0], True, delay=0)
    m.packet(1, [snap(s) for s in group if (s - 100) % 4 == 1], True)
    big = [3000 + i for i in range(91)]
    m.packet(5, [snap(s) for s in big], True, delay=0)
    m.packet(5, [upd(s, 3, 4) for s in big], True, delay=0)
    m.packet(5, [upd(s, 5, 4) for s in reversed(big)], False, delay=0)
    m.packet(5, [upd(s, 6, 4) for s in big], True, delay=0)
    m.host_clear(1000 + 130, delay=0)
    m.packet(5, [upd(1000 + 130, 1, 0), upd(3000 + 10, 1, 4)], True)

    # Ring full: a feature unit that takes a response every cycle lets lookups
    # run faster than the drain, so allocations wait and read the map and row again
    m.spacing(1)
    big7 = [6000 + i for i in range(91)]
    m.packet(5, [snap(s, 1, 0) for s in big], True, delay=0)
    m.packet(7, [snap(s, 2, 0) for s in big7], True, delay=0)
    m.packet(5, [upd(s, 3, 0) for s in big], True, delay=0)
    m.packet(7, [upd(s, 4, 0) for s in reversed(big7)], True, delay=0)
    m.packet(5, [upd(s, 5, 0) for s in reversed(big)], False, delay=0)
    m.packet(7, [upd(s, 6, 0) for s in big7], True, delay=0)
    m.spacing(SPACING)

    # Lost packets: aborted after the framer committed their sequence number
    m.packet(2, [upd(102), snap(106)], False, lost=True)
    m.packet(2, [upd(102), upd(106)], True)
    m.packet(2, [snap(102), upd(106)], False, gapped=1, lost=True, delay=0)
    m.packet(2, [upd(102), snap(106)], True, delay=0)
    m.packet(3, [], False, lost=True, delay=0)
    m.packet(3, [upd(103)], True, delay=0)

    # Short committing packets back to back: the drain falls behind, and the
    # lookups wait for a free packet slot of the ring
    for i in range(48):
        sym = 100 + 4 * (i % 6)
        m.packet(0, [snap(sym, 2, 0)] if i % 3 else [snap(sym, 2, 0), upd(sym + 4, 1, 0)],
                 True, delay=0)

    # Random packets on fixed seeds
    for seed in (1, 2, 3):
        rng = random.Random(seed)
        pool = [100 + i for i in range(0, 24)]
        for _ in range(60):
            if rng.random() < 0.1:
                sym = rng.choice(pool)
                if rng.random() < 0.5:
                    m.host_clear(sym, delay=rng.choice([0, 4, 9]))
                else:
                    m.host_read(sym, delay=rng.choice([0, 4, 9]))
                continue
            partition = rng.randrange(4)
            count = rng.choice([0, 1, 2, 3, 4, 6, 9, 12])
            msgs = []
            for _ in range(count):
                r = rng.random()
                if r < 0.05:
                    sym = rng.choice([50, 20000, 7])
                else:
                    sym = rng.choice([s for s in pool if (s - 100) % 4 == partition]
                                     + [rng.choice(pool)])
                kind = "snapshot" if rng.random() < 0.15 else "update"
                msgs.append((sym, kind, rng.randrange(16), rng.choice([4, 4, 4, 5, 9, 0])))
            m.packet(partition, msgs, rng.random() < 0.75, gapped=int(rng.random() < 0.15),
                     delay=rng.choice([0, 0, 4, 11]))

    # Errors: scrub off so that every fault has a fixed place
    m.scrub(False)
    m.idle(200)
    X, Y = 116, 117                                      # partition 0 and 1

    # Symbol entry written with one flipped bit, corrected at the read-back
    m.fault("corrected", "symbol", X)
    m.inject("symbol", 3)
    m.map_symbol(X, 16, 0)
    m.packet(0, [upd(X)], True)

    # Symbol entry written with two flipped bits: rewritten invalid, lookups unknown
    m.fault("uncorrected", "symbol", 60)
    m.inject("symbol", 1, True, 9)
    m.stim.append(f"U {60:x}")
    m.symtab[60] = (0, 0, 0)
    m.packet(0, [upd(60), upd(X)], True)

    # Symbol entry written with two flipped bits and found by a message: the
    # message is unknown, and so is the next one after the rewrite
    m.fault("uncorrected", "symbol", 61, m.pkt_id)
    m.inject("symbol", 0, True, 1)
    m.stim.append(f"B {61:x}")
    m.symtab[61] = (0, 0, 0)
    m.packet(0, [upd(61), upd(X)], True)
    m.packet(0, [upd(61)], True)

    # State row written with two flipped bits by a commit drain
    m.idle(100)
    m.inject("state", 2, True, 6)
    m.packet(0, [snap(X)], True)
    m.idle(100)
    m.state_ue.add(16)
    m.packet(0, [upd(X), upd(X, 3)], True)
    m.idle(40)
    m.packet(0, [upd(X, 4)], True)
    m.packet(0, [snap(X, 5), upd(X, 6)], True)
    m.packet(0, [upd(X, 7)], True)

    # State row with one flipped bit, found by the scrubber
    m.idle(100)
    m.inject("state", 30)
    m.packet(0, [upd(X, 8)], True)
    m.idle(100)
    m.fault("corrected", "state", 16)
    m.scrub(True)
    m.idle(6000)
    m.packet(0, [upd(X, 9)], True)

    # SCB words written with flipped bits, read back by A, B, A
    Y, Z = 120, 124
    for code, double in (("corrected", False), ("uncorrected", True)):
        m.idle(100)
        m.inject("scb", 7, double, 20)
        m.scb_error[20] = code
        m.packet(0, [upd(Y, 1), upd(Z, 2), upd(Y, 3, 16)], True)
        m.packet(0, [upd(Y, 4)], True)

    # SCB entry written with flipped bits and found by the commit drain
    for code, double in (("corrected", False), ("uncorrected", True)):
        m.idle(100)
        m.inject("scb", 4, double, 11)
        m.scb_drain[m.resolve(Z)[0]] = code
        m.packet(0, [snap(Z, 5)], True)
        m.idle(100)
        m.packet(0, [upd(Z, 6)], True)

    # The same in the second entry of a packet, which names the packet too
    for code, double in (("corrected", False), ("uncorrected", True)):
        m.idle(100)
        m.scb_drain[m.resolve(Z)[0]] = code
        m.packet(0, [upd(Y, 7), snap(Z, 8)], True, inject_at=(1, 4, double, 11))
        m.idle(100)
        m.packet(0, [upd(Z, 9)], True)

    # Map word with one flipped bit, corrected at the next lookup
    m.idle(100)
    m.inject("map", 3)
    m.packet(0, [upd(X, 1)], True)
    m.packet(0, [upd(X, 2), upd(Y, 3), upd(X, 4)], True)

    # Map word with two flipped bits, found later in the same packet: the packet's
    # earlier update of X is superseded by a stale version at commit
    m.idle(100)
    m.inject("map", 1, True, 9)
    m.packet(0, [upd(X, 5), upd(Y, 6), upd(X, 7), upd(X, 8)], True)
    m.packet(0, [upd(X, 9), upd(Y, 10)], True)
    m.packet(0, [snap(X, 11), upd(X, 12)], True)

    # The same in a packet that aborts leaves the committed state alone
    m.idle(100)
    m.inject("map", 2, True, 5)
    m.packet(0, [upd(X, 13)], True)
    m.packet(0, [snap(X, 14), upd(X, 15)], False)
    m.packet(0, [upd(X, 1)], True)

    # A host read of a lost map word waits for the drain and reads the row
    m.idle(100)
    m.inject("map", 0, True, 4)
    m.host_clear(X)
    m.host_read(X, delay=0)
    m.packet(0, [upd(X, 2)], True)

    # A host read of an uncorrectable row has no result, and one of the poisoned
    # row it leaves reads every word invalid with a valid result
    m.idle(100)
    m.inject("state", 2, True, 6)
    m.packet(0, [snap(X, 3)], True)
    m.idle(100)
    m.state_ue.add(16)
    m.host_read(X)
    m.host_read(X)
    m.packet(0, [snap(X, 4)], True)

    # Map words found by the scrub: corrected, or rewritten damaged, which the
    # next lookup treats as lost
    for double in (False, True):
        m.idle(100)
        m.inject("map", 6, double, 11)
        m.packet(0, [snap(X, 3)], True)
        m.idle(100)
        m.scrub_map(16)
        m.scrub(True)
        m.idle(6000)
        m.scrub(False)
        m.packet(0, [upd(X, 4), upd(X, 5)], True)
        m.packet(0, [snap(X, 6)], True)

    # Final committed state of every instrument used
    for slot in range(211):
        m.host_read(m.symbol_of[slot], delay=0)
    return m


def main():
    out = Path(sys.argv[1] if len(sys.argv) > 1 else ".")
    out.mkdir(parents=True, exist_ok=True)
    m = build()
    (out / "context_stim.txt").write_text("\n".join(m.stim) + "\nE\n")
    (out / "context_expect.txt").write_text("\n".join(m.expect) + "\n")
    ecc = [m.ecc.get((code, array), 0) for array in ("symbol", "state", "scb", "map")
           for code in ("corrected", "uncorrected")]
    (out / "context_counts.txt").write_text(
        f"{m.reads:x} {m.writes:x} {m.unknown:x} {m.mismatch:x} {len(m.expect):x} "
        f"{m.gap_declares:x} " + " ".join(f"{n:x}" for n in ecc) + "\n")
    print(f"{len(m.expect)} responses, {m.reads} reads, {m.writes} writes")


if __name__ == "__main__":
    main()
