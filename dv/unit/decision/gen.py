#!/usr/bin/env python3
# =============================================================================
# gen.py : scores, thresholds and expected records for the decision test
# =============================================================================

import os
import random
import sys

import softfloatpy as sf

SEED = 31
INSTRUMENTS = 256
RECORDS = 32
POS_INF = 0x7F800000
NEG_INF = 0xFF800000

# Command codes read by the testbench
CMD_THRESHOLD = 0
CMD_PHASE = 1
CMD_SCORE = 2
CMD_TOKEN = 3
CMD_RELEASE = 4
CMD_INJECT = 5
CMD_VERIFY = 6
CMD_END = 9

SPECIAL = [0x00000000, 0x80000000, POS_INF, NEG_INF, 0x7FC00000, 0x7F800001,
           0x3F800000, 0xBF800000, 0x00000001]


def f32(bits):
    return sf.Float32.from_bytes(bits.to_bytes(4, 'big'))


def less(a, b):
    return bool(sf.f32_lt_quiet(f32(a), f32(b)))


def is_nan(bits):
    return (bits & 0x7F800000) == 0x7F800000 and (bits & 0x007FFFFF) != 0


class Model:
    def __init__(self):
        self.upper = [POS_INF] * INSTRUMENTS
        self.lower = [NEG_INF] * INSTRUMENTS
        self.broken = set()
        self.occupancy = 0
        self.stalled = False
        self.open = False
        self.count = 0
        self.dropped = False
        self.records = []
        self.counters = {'signals': 0, 'confirms': 0, 'retracts': 0, 'dropped': 0, 'nan': 0,
                         'suppressed': 0, 'suppressed_model': 0}
        # model slots that lost a word to an earlier score and are not verified again
        self.poisoned = [False, False]

    def push(self, beat0, beat1):
        self.records.append((beat0, beat1))
        if self.stalled:
            self.occupancy += 1

    def score(self, instrument, pkt, msg, value, flags, ue, slot, symbol):
        threshold_ue = instrument in self.broken
        if threshold_ue:
            self.broken.discard(instrument)
            self.upper[instrument] = POS_INF
            self.lower[instrument] = NEG_INF
        if ue or threshold_ue:
            self.counters['suppressed'] += 1
            if ue:
                self.poisoned[slot] = True
            return
        if self.poisoned[slot]:
            self.counters['suppressed_model'] += 1
            return
        if is_nan(value):
            self.counters['nan'] += 1
        high = less(self.upper[instrument], value)
        low = not high and less(value, self.lower[instrument])
        if not (high or low):
            return
        room = RECORDS - self.occupancy - (1 if self.open else 0)
        if room < (1 if self.open else 2):
            self.counters['dropped'] += 1
            self.dropped = True
            return
        beat0 = (0x01 | (int(self.dropped) << 8) | (int(low) << 9) | (slot << 10)
                 | (flags << 11) | (msg << 16) | (pkt << 32))
        beat1 = value | (symbol << 32) | (instrument << 48)
        self.counters['signals'] += 1
        self.dropped = False
        self.open = True
        self.count += 1
        self.push(beat0, beat1)

    def token(self, pkt, commit):
        if not self.open:
            return
        kind = 0x02 if commit else 0x03
        self.counters['confirms' if commit else 'retracts'] += 1
        self.push(kind | (int(self.dropped) << 8) | (pkt << 32), self.count)
        self.dropped = False
        self.open = False
        self.count = 0


def main():
    out = sys.argv[1] if len(sys.argv) > 1 else '.'
    os.makedirs(out, exist_ok=True)
    rng = random.Random(SEED)
    model = Model()
    commands = []

    def threshold(instrument, upper, lower, inject=0):
        commands.append('%d %d %d %d %d' % (CMD_THRESHOLD, instrument, upper, lower, inject))
        model.upper[instrument] = upper
        model.lower[instrument] = lower
        if inject:
            model.broken.add(instrument)

    # Thresholds: ordinary pairs, zeros, infinities and NaN bounds
    for instrument in range(1, 64):
        upper = rng.choice([0x3F800000, 0x40000000, 0x00000000, 0x80000000, 0x7FC00000,
                            rng.getrandbits(31) & 0x407FFFFF])
        lower = rng.choice([0xBF800000, 0xC0000000, 0x00000000, 0x80000000, 0x7FC00000,
                            0x80000000 | (rng.getrandbits(31) & 0x407FFFFF)])
        threshold(instrument, upper, lower)

    packet = 0

    def random_score():
        pick = rng.random()
        if pick < 0.3:
            return rng.choice(SPECIAL)
        return (rng.getrandbits(1) << 31) | (rng.randint(120, 130) << 23) | rng.getrandbits(23)

    def packet_items(stalled_phase, signals_wanted):
        nonlocal packet
        for msg in range(signals_wanted):
            instrument = rng.randrange(0, 80)
            value = random_score()
            flags = rng.getrandbits(5)
            ue = 1 if rng.random() < 0.05 else 0
            slot = rng.getrandbits(1)
            symbol = rng.getrandbits(14)
            gap = rng.randint(2, 6) if stalled_phase else rng.randint(4, 9)
            commands.append('%d %d %d %d %d %d %d %d %d %d' % (
                CMD_SCORE, instrument, packet, msg, value, flags, ue, slot, symbol, gap))
            model.score(instrument, packet, msg, value, flags, ue, slot, symbol)
        commit = rng.getrandbits(1)
        commands.append('%d %d %d %d' % (CMD_TOKEN, packet, commit, rng.randint(1, 4)))
        model.token(packet, commit)
        packet += 1
        for slot in (0, 1):
            if model.poisoned[slot] and rng.random() < 0.4:
                commands.append('%d %d' % (CMD_VERIFY, slot))
                model.poisoned[slot] = False

    # Phase A: sink mostly ready, nothing dropped
    commands.append('%d 0' % CMD_PHASE)
    model.stalled = False
    for _ in range(150):
        packet_items(False, rng.randint(0, 5))

    # Phase B: sink stalled, the FIFO fills and the reservation rule decides
    commands.append('%d 1' % CMD_RELEASE)
    commands.append('%d 1' % CMD_PHASE)
    model.stalled = True
    model.occupancy = 0
    for _ in range(40):
        packet_items(True, rng.randint(0, 4))
    commands.append('%d 1' % CMD_RELEASE)
    model.stalled = False
    model.occupancy = 0

    for slot in (0, 1):
        if model.poisoned[slot]:
            commands.append('%d %d' % (CMD_VERIFY, slot))
            model.poisoned[slot] = False

    # Phase C: an uncorrectable threshold pair suppresses one evaluation
    threshold(5, 0x00000000, 0x80000000, inject=2)
    commands.append('%d 0' % CMD_PHASE)
    for value in (0x3F800000, 0x3F800000, 0xBF800000):
        commands.append('%d %d %d %d %d %d %d %d %d %d' % (
            CMD_SCORE, 5, packet, 0, value, 0, 0, 0, 5, 6))
        model.score(5, packet, 0, value, 0, 0, 0, 5)
        commands.append('%d %d %d %d' % (CMD_TOKEN, packet, 1, 2))
        model.token(packet, 1)
        packet += 1
    commands.append('%d 1' % CMD_RELEASE)

    # Phase D: flipped bits in a stored record, one correctable in the data and
    # two in the check bits, which leave the record as sent
    threshold(100, 0x00000000, 0x80000000)
    commands.append('%d 0' % CMD_PHASE)
    out_faults = []
    for double, bit_a, bit_b in ((0, 21, 0), (1, 66, 69)):
        commands.append('%d %d %d %d' % (CMD_INJECT, double, bit_a, bit_b))
        entry = len(model.records) % RECORDS
        commands.append('%d %d %d %d %d %d %d %d %d %d' % (
            CMD_SCORE, 100, packet, 0, 0x3F800000, 0, 0, 0, 100, 6))
        model.score(100, packet, 0, 0x3F800000, 0, 0, 0, 100)
        out_faults.append((double, entry, packet))
        commands.append('%d %d %d %d' % (CMD_TOKEN, packet, 1, 2))
        model.token(packet, 1)
        packet += 1
        commands.append('%d 1' % CMD_RELEASE)
    commands.append('%d 0' % CMD_END)

    with open(os.path.join(out, 'commands.txt'), 'w') as handle:
        handle.write('\n'.join(commands) + '\n')
    with open(os.path.join(out, 'records.txt'), 'w') as handle:
        for beat0, beat1 in model.records:
            handle.write('%016x %016x\n' % (beat0, beat1))
    with open(os.path.join(out, 'out_faults.txt'), 'w') as handle:
        for double, entry, pkt in out_faults:
            handle.write('%d %d %d\n' % (double, entry, pkt))
    with open(os.path.join(out, 'counters.txt'), 'w') as handle:
        counters = model.counters
        handle.write('%d %d %d %d %d %d %d\n' % (
            counters['signals'], counters['confirms'], counters['retracts'], counters['dropped'],
            counters['nan'], counters['suppressed'], counters['suppressed_model']))


if __name__ == '__main__':
    main()
