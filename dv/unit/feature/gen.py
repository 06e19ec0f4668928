#!/usr/bin/env python3
# =============================================================================
# gen.py : feature unit vectors from an independent model
# =============================================================================

import random
import sys
from pathlib import Path

import softfloatpy as sf

SEED = 20261220
FIELDS = 16
WORDS = 16
FEATURES = 64
TYPES = 16
INSTRUMENTS = 6

FLD_MSG, FLD_TOKEN, FLD_HOST = 0, 1, 2
HOST_NONE, HOST_CLEAR, HOST_READ = 0, 1, 2
UPD_STORE, UPD_MIN, UPD_MAX, UPD_EWMA = 1, 2, 3, 4
FEAT_COPY, FEAT_DELTA, FEAT_MIN, FEAT_MAX, FEAT_IMBALANCE = 1, 2, 3, 4, 5

UPDATE_BASE = 0x1000
FEATURE_BASE = 0x1800


# -----------------------------------------------------------------------------
# FP32 through SoftFloat
# -----------------------------------------------------------------------------

def f32(bits):
    return sf.Float32.from_bytes(bits.to_bytes(4, "big"))


def bits(value):
    return int.from_bytes(value.to_bytes(), "big")


def bf16_to_f32(half):
    return bits(sf.bf16_to_f32(sf.BFloat16.from_bytes(half.to_bytes(2, "big"))))


def f_add(a, b):
    return bits(sf.f32_add(f32(a), f32(b)))


def f_sub(a, b):
    return bits(sf.f32_sub(f32(a), f32(b)))


def f_mul(a, b):
    return bits(sf.f32_mul(f32(a), f32(b)))


def f_mul_add(a, b, c):
    return bits(sf.f32_mul_add(f32(a), f32(b), f32(c)))


def total_key(value):
    return (~value & 0xFFFFFFFF) if value & 0x80000000 else value | 0x80000000


def lt_total(a, b):
    return total_key(a) < total_key(b)


# -----------------------------------------------------------------------------
# Random operands
# -----------------------------------------------------------------------------

SPECIAL = [0x00000000, 0x80000000, 0x7F800000, 0xFF800000, 0x7FC00000, 0x7F800001,
           0xFFC00001, 0x00000001, 0x807FFFFF, 0x00800000, 0x80800000, 0x7F7FFFFF,
           0xFF7FFFFF, 0x3F800000, 0xBF800000, 0x00400000]


def random_value(rng):
    pick = rng.random()
    if pick < 0.15:
        return rng.choice(SPECIAL)
    if pick < 0.25:
        return rng.getrandbits(32)
    if pick < 0.35:
        # Close pairs and near-cancellation
        return rng.choice([0x3F800000, 0x3F800001, 0xBF800000, 0xBF7FFFFF, 0x00800001,
                           0x80800000, 0x00FFFFFF])
    exponent = rng.randint(100, 150)
    return (rng.getrandbits(1) << 31) | (exponent << 23) | rng.getrandbits(23)


def random_bf16(rng):
    pick = rng.random()
    if pick < 0.1:
        return rng.choice([0x0000, 0x8000, 0x7F80, 0xFF80, 0x7FC0, 0x7F81, 0x0040, 0x0001])
    if pick < 0.2:
        return rng.getrandbits(16)
    exponent = rng.randint(118, 128)
    return (rng.getrandbits(1) << 15) | (exponent << 7) | rng.getrandbits(7)


# -----------------------------------------------------------------------------
# Model
# -----------------------------------------------------------------------------

class Version:
    def __init__(self, valid=None, words=None, epoch=0):
        self.valid = list(valid) if valid else [False] * WORDS
        self.words = list(words) if words else [0] * WORDS
        self.epoch = epoch

    def copy(self):
        return Version(self.valid, self.words, self.epoch)


def update(program, version, fields, present, snapshot, stale, epoch_eff, unreadable=False):
    # An unreadable version (suppressed evaluation) freezes a snapshot too
    frozen = (stale and not snapshot) or unreadable
    before_missing = [(not version.valid[w]) or frozen or snapshot for w in range(WORDS)]
    after = version.copy()
    modified = snapshot and not frozen
    if snapshot and not frozen:
        after.valid = [False] * WORDS
        after.words = [0] * WORDS
        after.epoch = epoch_eff
    if not frozen:
        for w in range(WORDS):
            op, src, alpha, beta = program[w]
            if op not in (UPD_STORE, UPD_MIN, UPD_MAX, UPD_EWMA) or not present[src]:
                continue
            x = fields[src]
            s = version.words[w]
            modified = True
            after.valid[w] = True
            if before_missing[w] or op == UPD_STORE:
                after.words[w] = x
            elif op == UPD_MIN:
                after.words[w] = x if lt_total(x, s) else s
            elif op == UPD_MAX:
                after.words[w] = x if lt_total(s, x) else s
            else:
                product = f_mul(bf16_to_f32(alpha), x)
                after.words[w] = f_mul_add(bf16_to_f32(beta), s, product)
    after_missing = [(not after.valid[w]) or frozen for w in range(WORDS)]
    return after, modified, before_missing, after_missing


def features(program, fields, present, version, before_missing, after, after_missing):
    values = [0] * FEATURES
    missing = [True] * FEATURES
    for j, (op, a, b) in enumerate(program):
        def operand_a():
            if a < 16:
                return fields[a], not present[a]
            if a < 32:
                return version.words[a - 16], before_missing[a - 16]
            if a < 48:
                return after.words[a - 32], after_missing[a - 32]
            return 0, True

        def operand_b():
            if b < 16:
                return fields[b], not present[b]
            return version.words[b - 16], before_missing[b - 16]

        av, am = operand_a()
        bv, bm = operand_b()
        value, miss = 0, True
        if op == FEAT_COPY:
            value, miss = av, am
        elif op in (FEAT_DELTA, FEAT_MIN, FEAT_MAX, FEAT_IMBALANCE) and a < 32:
            miss = am or bm
            if op == FEAT_DELTA:
                value = f_sub(av, bv)
            elif op == FEAT_MIN:
                value = av if lt_total(av, bv) else bv
            elif op == FEAT_MAX:
                value = av if lt_total(bv, av) else bv
            else:
                d = f_sub(av, bv)
                t = f_add(av, bv)
                e = (t >> 23) & 0xFF
                if e in (0, 255):
                    miss = True
                else:
                    scale = ((254 - e) << 23) if e <= 253 else 0x00400000
                    value = f_mul(d, scale)
        values[j] = 0 if miss else value
        missing[j] = miss
    return values, missing


# -----------------------------------------------------------------------------
# Programs
# -----------------------------------------------------------------------------

def random_programs(rng):
    update_program = []
    for _ in range(TYPES):
        entries = []
        for _ in range(WORDS):
            op = rng.choice([0, 1, 2, 3, 4, 4, 4, 2, 3, 5, 7])
            entries.append((op, rng.randrange(FIELDS), random_bf16(rng), random_bf16(rng)))
        update_program.append(entries)
    feature_program = []
    for _ in range(FEATURES):
        op = rng.choice([0, 1, 1, 2, 2, 3, 4, 5, 5, 5, 6])
        a = rng.choice([rng.randrange(16), rng.randrange(16, 32), rng.randrange(16, 32),
                        rng.randrange(32, 48), rng.randrange(48, 64)])
        b = rng.choice([rng.randrange(16), rng.randrange(16, 32)])
        feature_program.append((op, a, b))
    return update_program, feature_program


def program_writes(update_program, feature_program):
    writes = []
    for t in range(TYPES):
        for w in range(WORDS):
            op, src, alpha, beta = update_program[t][w]
            base = UPDATE_BASE + 128 * t + 8 * w
            writes.append((base, (src << 4) | op | 0xFFFF_FF08))
            writes.append((base + 4, (beta << 16) | alpha))
    for j, (op, a, b) in enumerate(feature_program):
        writes.append((FEATURE_BASE + 4 * j, op | (a << 3) | (b << 9) | 0xFFFF_C000))
    return writes


# -----------------------------------------------------------------------------
# Item sequence
# -----------------------------------------------------------------------------

def main():
    out = Path(sys.argv[1])
    out.mkdir(parents=True, exist_ok=True)
    rng = random.Random(SEED)
    update_program, feature_program = random_programs(rng)

    state = {i: Version(epoch=rng.randrange(2)) for i in range(INSTRUMENTS)}
    previous = None
    items, wbs, evals, tokens = [], [], [], []
    counts = {"evaluations": 0, "suppressed": 0}
    pkt_id = 100
    msg_idx = 0
    partition_epoch = 1

    def add_message(instrument, kind=FLD_MSG, host_op=HOST_NONE, burst=False, gap=None,
                    skip=False):
        nonlocal previous, msg_idx
        msg_type = rng.randrange(TYPES)
        evaluate = rng.random() < 0.8
        snapshot = rng.random() < 0.12 and kind == FLD_MSG
        present = [rng.random() < 0.8 for _ in range(FIELDS)]
        fields = [random_value(rng) for _ in range(FIELDS)]
        suppress = rng.random() < 0.05
        epoch_eff = partition_epoch
        same = (previous == instrument) and not skip
        version = state[instrument]
        stale = version.epoch != epoch_eff
        if same:
            ctx = Version([rng.random() < 0.5 for _ in range(WORDS)],
                          [rng.getrandbits(32) for _ in range(WORDS)], rng.getrandbits(32))
        else:
            ctx = version
        gapped = rng.random() < 0.3
        tag = (pkt_id, msg_idx & 0xFF, instrument % 16, int(gapped), rng.randrange(2))
        items.append(dict(kind=kind, type=msg_type, evaluate=int(evaluate),
                          snapshot=int(snapshot), host_op=host_op, commit=0, tag=tag,
                          present=present, fields=fields, skip=int(skip),
                          suppress=int(suppress), stale=int(stale), same=int(same),
                          ctx_id=rng.randrange(128), instrument=instrument,
                          symbol=0x1000 + instrument, epoch_eff=epoch_eff, ctx=ctx,
                          burst=int(burst),
                          gap=gap if gap is not None else rng.choice([0, 0, 1, 2, 5, 9])))
        msg_idx += 1
        if skip:
            return
        previous = instrument
        if kind == FLD_HOST:
            if host_op == HOST_CLEAR:
                after = Version(epoch=epoch_eff)
                wbs.append((items[-1]["ctx_id"], instrument, 1, after))
                state[instrument] = after
            return
        after, modified, before_missing, after_missing = update(
            update_program[msg_type], version, fields, present, snapshot, stale, epoch_eff,
            unreadable=suppress)
        wbs.append((items[-1]["ctx_id"], instrument, int(modified), after))
        state[instrument] = after
        if evaluate:
            if suppress:
                counts["suppressed"] += 1
            else:
                counts["evaluations"] += 1
                values, missing = features(feature_program, fields, present, version,
                                           before_missing, after, after_missing)
                evals.append(dict(is_token=0, tag=tag, instrument=instrument,
                                  symbol=0x1000 + instrument, values=values,
                                  missing=missing))

    def add_token():
        nonlocal pkt_id, msg_idx
        commit = int(rng.random() < 0.7)
        gapped = rng.random() < 0.3
        # An abort that the extractor already marked lost passes on marked
        lost = int(not commit and rng.random() < 0.3)
        tag = (pkt_id, msg_idx & 0xFF, rng.randrange(16), int(gapped), rng.randrange(2))
        items.append(dict(kind=FLD_TOKEN, type=0, evaluate=0, snapshot=0, host_op=0,
                          commit=commit | (lost << 1), tag=tag, present=[False] * FIELDS,
                          fields=[0] * FIELDS, skip=0, suppress=0, stale=0, same=0, ctx_id=0,
                          instrument=0, symbol=0, epoch_eff=0, ctx=Version(), burst=0,
                          gap=rng.choice([0, 1, 3])))
        token = (pkt_id, tag[2], tag[3], commit, lost)
        tokens.append(token)
        evals.append(dict(is_token=1, token=token, tag=tag))
        pkt_id += 1
        msg_idx = 0

    # Back-to-back bursts on one instrument, then alternating, then random
    for _ in range(3):
        instrument = rng.randrange(INSTRUMENTS)
        for _ in range(12):
            add_message(instrument, burst=True, gap=0)
        add_token()
    for _ in range(2):
        for k in range(12):
            add_message(k % 2, burst=True, gap=0)
        add_token()
    for _ in range(60):
        for _ in range(rng.randint(1, 9)):
            pick = rng.random()
            if pick < 0.08:
                add_message(rng.randrange(INSTRUMENTS), skip=True)
            else:
                add_message(rng.choice([0, 0, 1, 2, 3, 4, 5]))
        add_token()
        if rng.random() < 0.2:
            partition_epoch += 1
        if rng.random() < 0.2:
            add_message(rng.randrange(INSTRUMENTS), kind=FLD_HOST,
                        host_op=rng.choice([HOST_CLEAR, HOST_READ]))

    # ---------------------------------------------------------------------------
    # Files
    # ---------------------------------------------------------------------------

    def mask(flags):
        return sum(1 << i for i, f in enumerate(flags) if f)

    with open(out / "program.txt", "w") as f:
        for addr, data in program_writes(update_program, feature_program):
            f.write(f"{addr:04x} {data:08x}\n")

    with open(out / "items.txt", "w") as f:
        for it in items:
            ctx = it["ctx"]
            tag = it["tag"]
            f.write(" ".join(f"{v:x}" for v in [
                it["kind"], it["type"], it["evaluate"], it["snapshot"], it["host_op"],
                it["commit"], *tag, mask(it["present"]), *it["fields"], it["skip"],
                it["suppress"], it["stale"], it["same"], it["ctx_id"], it["instrument"],
                it["symbol"], it["epoch_eff"], mask(ctx.valid), *ctx.words, ctx.epoch,
                it["burst"], it["gap"]]) + "\n")

    with open(out / "wb.txt", "w") as f:
        for ctx_id, instrument, modified, v in wbs:
            f.write(" ".join(f"{x:x}" for x in [ctx_id, instrument, modified, mask(v.valid),
                                                *v.words, v.epoch]) + "\n")

    with open(out / "eval.txt", "w") as f:
        for ev in evals:
            tag = (ev["tag"][0], ev["tag"][1], ev["tag"][4])
            if ev["is_token"]:
                f.write(" ".join(f"{x:x}" for x in [1, *ev["token"], *tag, 0, 0, 0]
                                 + [0] * FEATURES) + "\n")
            else:
                f.write(" ".join(f"{x:x}" for x in [0, 0, 0, 0, 0, 0, *tag, ev["instrument"],
                                                    ev["symbol"], mask(ev["missing"])]
                                 + ev["values"]) + "\n")

    with open(out / "token.txt", "w") as f:
        for token in tokens:
            f.write(" ".join(f"{x:x}" for x in token) + "\n")

    with open(out / "counts.txt", "w") as f:
        f.write(f"{len(items):x} {len(wbs):x} {len(evals):x} {len(tokens):x} "
                f"{counts['evaluations']:x} {counts['suppressed']:x}\n")


if __name__ == "__main__":
    main()
