#!/usr/bin/env python3
# =============================================================================
# gen.py : model images and their CRC-32 for the model store testbench
# =============================================================================

import random
import struct
import sys
import zlib
from pathlib import Path

TREES = 128
NODES = 63
LEAVES = 64
HOST_WRITES = 48
SEED = 1215


def slot_crc(nodes, leaves):
    data = bytearray()
    for tree in range(TREES):
        for node in range(NODES):
            threshold, ctrl = nodes[tree][node]
            data += struct.pack("<II", threshold, ctrl)
        for leaf in range(LEAVES):
            data += struct.pack("<I", leaves[tree][leaf])
    return zlib.crc32(bytes(data)) & 0xFFFFFFFF


def model_addr(slot, leaf, tree, index):
    return (slot << 14) | (leaf << 13) | (tree << 6) | index


def main():
    out = Path(sys.argv[1])
    out.mkdir(parents=True, exist_ok=True)
    rng = random.Random(SEED)

    # Image preloaded into the banks of slot 1
    nodes = [[(rng.getrandbits(32), (rng.getrandbits(1) << 8) | rng.getrandbits(6))
              for _ in range(NODES)] for _ in range(TREES)]
    leaves = [[rng.getrandbits(32) for _ in range(LEAVES)] for _ in range(TREES)]
    with open(out / "nodes.mem", "w") as handle:
        for tree in range(TREES):
            for threshold, ctrl in nodes[tree]:
                handle.write(f"{ctrl:08x}{threshold:08x}\n")
    with open(out / "leaves.mem", "w") as handle:
        for tree in range(TREES):
            for value in leaves[tree]:
                handle.write(f"{value:08x}\n")

    zero_crc = slot_crc([[(0, 0)] * NODES] * TREES, [[0] * LEAVES] * TREES)
    image_crc = slot_crc(nodes, leaves)

    # Host writes over the image, some control words with reserved bits set
    writes = []
    for number in range(HOST_WRITES):
        tree = rng.randrange(TREES)
        if number % 3 == 2:
            index = rng.randrange(LEAVES)
            value = rng.getrandbits(32)
            leaves[tree][index] = value
            writes.append((model_addr(1, 1, tree, index), value, 0))
        else:
            index = rng.choice([0, 1, 2, 30, 31, 62, rng.randrange(NODES)])
            threshold = rng.getrandbits(32)
            feature = rng.getrandbits(6)
            right = rng.getrandbits(1)
            reserved = rng.getrandbits(32) & ~0x13F if number % 4 == 0 else 0
            nodes[tree][index] = (threshold, (right << 8) | feature)
            writes.append((model_addr(1, 0, tree, index), threshold,
                           reserved | (right << 8) | feature))
    with open(out / "writes.mem", "w") as handle:
        for addr, data0, data1 in writes:
            handle.write(f"{addr:08x}{data0:08x}{data1:08x}\n")

    written_crc = slot_crc(nodes, leaves)
    with open(out / "crc.mem", "w") as handle:
        for value in (zero_crc, image_crc, written_crc):
            handle.write(f"{value:08x}\n")


if __name__ == "__main__":
    main()
