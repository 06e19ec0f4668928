#!/usr/bin/env python3
# =============================================================================
# gen.py : node images, feature vectors and expected leaves for tb_tree_lane
# =============================================================================

import random
import sys
from pathlib import Path

import softfloatpy as sf

TREES = 128
NODES = 63
FEATURES = 64
LANE_CONFIGS = (16, 4)
EVALUATIONS = 160

POS_ZERO = 0x00000000
NEG_ZERO = 0x80000000
POS_INF = 0x7F800000
NEG_INF = 0xFF800000
QNAN = 0x7FC00000
SPECIALS = [POS_ZERO, NEG_ZERO, POS_INF, NEG_INF, 0x00000001, 0x80000001, 0x007FFFFF,
            0x3F800000, 0xBF800000, 0x7F7FFFFF, 0xFF7FFFFF]
NANS = [QNAN, 0xFFC00000, 0x7F800001, 0xFF800001, 0x7FFFFFFF]


def f32(bits):
    return sf.Float32.from_bytes(bits.to_bytes(4, "big"))


def is_nan(bits):
    return (bits >> 23) & 0xFF == 0xFF and bits & 0x7FFFFF != 0


def is_zero(bits):
    return bits & 0x7FFFFFFF == 0


def total_less(a, b):
    """IEEE 754 totalOrder(a, b) with a != b, for a feature that is not NaN."""
    if is_nan(b):
        return not (b >> 31)
    if is_zero(a) and is_zero(b):
        return a == NEG_ZERO and b == POS_ZERO
    return bool(sf.f32_lt_quiet(f32(a), f32(b)))


def next_up(bits):
    if bits == NEG_ZERO:
        return 0x00000001
    if bits >> 31:
        return bits - 1
    return min(bits + 1, POS_INF)


def next_down(bits):
    if bits == POS_ZERO:
        return 0x80000001
    if bits >> 31:
        return min(bits + 1, NEG_INF)
    return bits - 1


def random_value(rng):
    exponent = rng.randint(100, 154)
    return (rng.getrandbits(1) << 31) | (exponent << 23) | rng.getrandbits(23)


def make_model(rng):
    model = []
    for _ in range(TREES):
        tree = []
        for _ in range(NODES):
            roll = rng.random()
            if roll < 0.08:
                threshold = rng.choice(SPECIALS)
            elif roll < 0.10:
                threshold = rng.choice(NANS)
            else:
                threshold = random_value(rng)
            tree.append((threshold, rng.randrange(FEATURES), rng.getrandbits(1)))
        model.append(tree)
    return model


def make_features(rng, model):
    values = []
    missing = 0
    for f in range(FEATURES):
        roll = rng.random()
        if roll < 0.06:
            missing |= 1 << f
            value = random_value(rng) if rng.random() < 0.5 else 0
        elif roll < 0.12:
            value = rng.choice(NANS)
        elif roll < 0.22:
            value = rng.choice(SPECIALS)
        elif roll < 0.85:
            tree = rng.choice(model)
            threshold = rng.choice([n[0] for n in tree if n[1] == f] or [random_value(rng)])
            if is_nan(threshold):
                threshold = random_value(rng)
            value = rng.choice([threshold, threshold, next_up(threshold),
                                next_down(threshold), threshold ^ 0x80000000])
        else:
            value = random_value(rng)
        values.append(value)
    return values, missing


def traverse(tree, values, missing):
    node = 0
    for _ in range(6):
        threshold, feature, default_right = tree[node]
        value = values[feature]
        if (missing >> feature) & 1 or is_nan(value):
            right = default_right
        else:
            right = not total_less(value, threshold)
        node = 2 * node + (2 if right else 1)
    return node - NODES


def node_word(node):
    threshold, feature, default_right = node
    return (default_right << 38) | (feature << 32) | threshold


def bank_words(model, lanes):
    """Pair words per (lane, level, addr) in the bank addressing of the spec."""
    words = {}
    for t, tree in enumerate(model):
        lane, slot = t % lanes, t // lanes
        for i, node in enumerate(tree):
            level = (i + 1).bit_length() - 1
            position = i - (2 ** level - 1)
            if level == 0:
                addr, half = slot, 0
            else:
                addr, half = slot * 2 ** (level - 1) + (position >> 1), position & 1
            key = (lane, level, addr)
            words[key] = words.get(key, 0) | (node_word(node) << (39 * half))
    return words


def main():
    out = Path(sys.argv[1])
    out.mkdir(parents=True, exist_ok=True)
    rng = random.Random(20261220)
    models = [make_model(rng), make_model(rng)]
    evaluations = []
    for e in range(EVALUATIONS):
        values, missing = make_features(rng, models[0])
        model_slot = rng.getrandbits(1) if e >= 16 else e & 1
        evaluations.append((model_slot, values, missing))

    for lanes in LANE_CONFIGS:
        with open(out / f"nodes_{lanes}.txt", "w") as f:
            for slot, model in enumerate(models):
                for (lane, level, addr), word in sorted(bank_words(model, lanes).items()):
                    f.write(f"{slot} {lane:x} {level} {addr:x} {word:020x}\n")
    with open(out / "evals.txt", "w") as f:
        for model_slot, values, missing in evaluations:
            f.write(f"{model_slot} {missing:016x} " + " ".join(f"{v:08x}" for v in values) + "\n")
    with open(out / "expect.txt", "w") as f:
        for model_slot, values, missing in evaluations:
            leaves = [traverse(tree, values, missing) for tree in models[model_slot]]
            f.write(" ".join(f"{leaf:02x}" for leaf in leaves) + "\n")

    # After a reset every node word is zero: threshold +0, feature 0, default left
    zero_tree = [(POS_ZERO, 0, 0)] * NODES
    with open(out / "expect_zero.txt", "w") as f:
        for model_slot, values, missing in evaluations:
            leaf = traverse(zero_tree, values, missing)
            f.write(" ".join(f"{leaf:02x}" for _ in range(TREES)) + "\n")


if __name__ == "__main__":
    main()
