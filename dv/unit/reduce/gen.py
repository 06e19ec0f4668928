#!/usr/bin/env python3
# =============================================================================
# gen.py : leaf images, evaluations and SoftFloat scores for the reduction test
# =============================================================================

import os
import random
import sys

import softfloatpy as sf

TREES = 128
LEAVES = 64
SLOTS = 2
SEED = 20261220

# Leaf positions 0..12 hold the same special values in every tree
SPECIAL = [
    0x00000000,  # +0
    0x80000000,  # -0
    0x7F800000,  # +inf
    0xFF800000,  # -inf
    0x7FC00000,  # quiet NaN
    0x7F800001,  # signalling NaN
    0x7F7FFFFF,  # largest normal
    0xFF7FFFFF,  # most negative normal
    0x00000001,  # smallest subnormal
    0x80000001,  # smallest negative subnormal
    0x00800000,  # smallest normal
    0x3F800000,  # 1.0
    0xBF800000,  # -1.0
]
PLAIN = range(len(SPECIAL), LEAVES)

# Leaf pairs rewritten with an injected error: (slot, tree, pair, double)
CE_SITE = (0, 5, 3)
UE_SITE = (1, 77, 20)


def f32(bits):
    return sf.Float32.from_bytes(bits.to_bytes(4, 'big'))


def bits_of(value):
    return int.from_bytes(value.to_bytes(), 'big')


def random_value(rng):
    pick = rng.random()
    if pick < 0.4:
        exponent = rng.randint(110, 145)
    elif pick < 0.6:
        exponent = rng.randint(0, 30)
    elif pick < 0.8:
        exponent = rng.randint(215, 254)
    else:
        return rng.getrandbits(32)
    return (rng.getrandbits(1) << 31) | (exponent << 23) | rng.getrandbits(23)


def reduce(values):
    sf.set_exception_flags(0)
    level = [f32(v) for v in values]
    while len(level) > 1:
        level = [sf.f32_add(level[2 * i], level[2 * i + 1]) for i in range(len(level) // 2)]
    return bits_of(level[0]), sf.get_exception_flags()


def pick_indices(rng, mode):
    plain = [rng.choice(PLAIN) for _ in range(TREES)]
    if mode == 0:
        return [rng.randrange(LEAVES) for _ in range(TREES)]
    if mode == 1:
        return plain
    if mode == 2:
        return [6] * TREES
    if mode == 3:
        return [rng.choice((0, 1)) for _ in range(TREES)]
    if mode == 4:
        return [1] * TREES
    if mode == 5:
        return [rng.choice((8, 9, 10)) for _ in range(TREES)]
    if mode == 6:
        plain[rng.randrange(TREES)] = 2
        plain[rng.randrange(TREES)] = 3
        return plain
    if mode == 7:
        plain[rng.randrange(TREES)] = 5
        return plain
    if mode == 8:
        return [rng.choice((11, 12)) for _ in range(TREES)]
    if mode == 9:
        return [rng.choice((6, 7, 11)) for _ in range(TREES)]
    plain[rng.randrange(TREES)] = rng.choice((2, 3, 4))
    return plain


def main():
    out = sys.argv[1] if len(sys.argv) > 1 else '.'
    os.makedirs(out, exist_ok=True)
    rng = random.Random(SEED)

    leaves = [[[0] * LEAVES for _ in range(TREES)] for _ in range(SLOTS)]
    for slot in range(SLOTS):
        for tree in range(TREES):
            for j in range(LEAVES):
                leaves[slot][tree][j] = SPECIAL[j] if j < len(SPECIAL) else random_value(rng)

    with open(os.path.join(out, 'leaves.txt'), 'w') as handle:
        for slot in range(SLOTS):
            for tree in range(TREES):
                for j in range(LEAVES):
                    handle.write('%08x\n' % leaves[slot][tree][j])

    items = []
    expected = []
    packet = 0
    injected = False

    def add_eval(slot, indices, ue_tree):
        values = [leaves[slot][t][indices[t]] for t in range(TREES)]
        score, flags = reduce(values)
        leaf_ue = injected and slot == UE_SITE[0] and indices[UE_SITE[1]] // 2 == UE_SITE[2]
        ue = 1 if (ue_tree >= 0 or leaf_ue) else 0
        items.append('0 %d %d %s' % (slot, ue_tree, ' '.join(str(i) for i in indices)))
        expected.append('0 %08x %02x %d %d' % (score, flags, ue, 0 if leaf_ue else 1))

    def add_token():
        nonlocal packet
        commit = rng.randrange(2)
        items.append('1 %d %d' % (packet, commit))
        expected.append('1 %08x %d 0 0' % (packet, commit))
        packet += 1

    for number in range(400):
        mode = number % 11 if number < 110 else rng.randrange(11)
        ue_tree = rng.randrange(TREES) if rng.random() < 0.05 else -1
        add_eval(rng.randrange(SLOTS), pick_indices(rng, mode), ue_tree)
        for _ in range(rng.choice((0, 0, 1, 1, 2, 3))):
            add_token()

    # Injected errors, then evaluations that read both sites
    items.append('2 0 0')
    expected_before = len(expected)
    injected = True
    for number in range(40):
        indices = pick_indices(rng, 1)
        slot = number % 2
        if number % 4 < 2:
            indices[CE_SITE[1]] = 2 * CE_SITE[2] + (number % 2)
            indices[UE_SITE[1]] = 2 * UE_SITE[2] + ((number >> 1) % 2)
        add_eval(slot, indices, -1)
        if number % 3 == 0:
            add_token()
    assert len(expected) > expected_before

    with open(os.path.join(out, 'evals.txt'), 'w') as handle:
        handle.write('\n'.join(items) + '\n3 0 0\n')
    with open(os.path.join(out, 'expected.txt'), 'w') as handle:
        handle.write('\n'.join(expected) + '\n')
    with open(os.path.join(out, 'sites.txt'), 'w') as handle:
        handle.write('%d %d %d\n%d %d %d\n' % (CE_SITE + UE_SITE))


if __name__ == '__main__':
    main()
