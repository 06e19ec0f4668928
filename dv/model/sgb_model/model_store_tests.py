# =============================================================================
# model_store_tests.py : top-level tests of the model store commands
# =============================================================================

import random

from . import fp
from . import profile as pf
from . import regs
from .engine import LEAVES, NODES, TREES, ModelImage
from .error_tests import check_ecc, check_irq, drain_faults, inject
from .tests import (ALWAYS_HIGH, close, same_partition, swap_at_next_frame, test, thresholds,
                    zero_slots)

EVERY_BIT = 0x3FF
# WRITE, READ and VERIFY answer within 64 cycles, every other command within 4
ARRAY_CYCLES = 64
ANSWER_CYCLES = 4
BANK_WAIT = 512
CTRL_RESERVED = 0xFFFFFEC0


# -----------------------------------------------------------------------------
# Shared steps
# -----------------------------------------------------------------------------


def node_of(level, position):
    return 2**level - 1 + position


def status(sc, label, extra=0):
    """Every MODEL_STATUS bit. extra adds BUSY, which the model does not follow."""
    sc.read(regs.MODEL_STATUS, f"MODEL_STATUS {label}", mask=EVERY_BIT,
            value=sc.engine.model_status() | extra)


def busy(sc):
    return regs.MST_BUSY if sc.engine.verify_running is not None else 0


def write_word(sc, slot, tree, index, leaf, value, ctrl=0, limit=None, expect=None):
    sc.write(regs.MODEL_ADDR, regs.encode_model_addr(slot, tree, index, leaf))
    sc.write(regs.MODEL_DATA0, value)
    if not leaf:
        sc.write(regs.MODEL_DATA1, ctrl)
    return command(sc, regs.MCMD_WRITE, limit, f"WRITE of slot {slot} tree {tree} "
                   f"{'leaf' if leaf else 'node'} {index}", expect)


def read_word(sc, slot, tree, index, leaf, label, limit=None):
    sc.write(regs.MODEL_ADDR, regs.encode_model_addr(slot, tree, index, leaf))
    command(sc, regs.MCMD_READ, limit, f"READ {label}")
    sc.read(regs.MODEL_DATA0, f"MODEL_DATA0 of {label}")
    sc.read(regs.MODEL_DATA1, f"MODEL_DATA1 of {label}")


def command(sc, code, limit, label, expect=None):
    if limit is None:
        return sc.write(regs.MODEL_CMD, code, expect=expect)
    return sc.timed_write(regs.MODEL_CMD, code, limit, label, expect=expect)


def walk_result(sc, label, passed):
    sc.verify_wait(passed)
    status(sc, f"after {label}")
    sc.read(regs.IRQ_STATUS, f"IRQ_STATUS.VERIFY_DONE after {label}", mask=regs.IRQ_VERIFY_DONE)
    sc.write(regs.IRQ_STATUS, regs.IRQ_VERIFY_DONE)


def traffic(sc, feed, items, rng, count=3):
    for _ in range(count):
        sc.send([feed.frame(0, [pf.quote(item, rng) for item in items])])
    sc.wait_records()


# -----------------------------------------------------------------------------
# CRC walk over a full image
# -----------------------------------------------------------------------------


def full_image(seed):
    """Every node and leaf of every tree holds its own value. Thresholds take any bit
    pattern, NaNs and infinities included, so that the walk sees every threshold bit."""
    rng = random.Random(seed)
    image = ModelImage()
    used = set()

    def fresh(make):
        value = make()
        while value in used:
            value = make()
        used.add(value)
        return value

    for tree in range(TREES):
        for index in range(NODES):
            image.threshold[tree][index] = fresh(lambda: rng.getrandbits(32))
            image.ctrl[tree][index] = rng.getrandbits(6) | rng.getrandbits(1) << 8
        for index in range(LEAVES):
            image.leaf[tree][index] = fresh(lambda: fp.from_float(rng.uniform(-0.01, 0.01)))
    image.touch()
    return image


@test
def test_store_crc_every_word(sc):
    """Every node and leaf of slot 1 written with its own value, some control words with
    their reserved bits set. The walk must pass with the image's CRC and fail with each
    of the 32 CRC values one bit away, reporting the CRC it computed. One-bit changes of
    the first and last words of the walk, of DEFAULT_RIGHT, FEATURE and threshold bits
    must each change the CRC. MODEL_ADDR names the active slot when VERIFY is written,
    and the inactive slot is walked. The slot then scores with the image."""
    rng = random.Random(440)
    items = same_partition(sc, 3)
    feed = pf.Feed()
    sc.wait_init()
    pf.configure(sc, items)
    for item in items:
        thresholds(sc, item, ALWAYS_HIGH)
    sc.write(regs.IRQ_ENABLE, regs.IRQ_VERIFY_DONE)
    status(sc, "after reset")

    sc.comment("every word of slot 1")
    image = full_image(441)
    sc.load_model(1, image)
    sc.comment("control words again with their reserved bits set")
    for tree, index in ((0, 0), (63, 31), (127, 62), (64, 5)):
        ctrl = image.ctrl[tree][index]
        write_word(sc, 1, tree, index, False, image.threshold[tree][index], ctrl | CTRL_RESERVED)
    status(sc, "after the load")

    good = sc.engine.slots[1].image.crc()
    sc.comment(f"the 32 CRC values one bit away from 0x{good:08x}")
    sc.write(regs.MODEL_ADDR, regs.encode_model_addr(0, 9, 9, False))
    for bit in range(32):
        sc.verify(False, crc=good ^ 1 << bit, wait=False)
        walk_result(sc, f"a walk with CRC bit {bit} flipped", False)
        if bit % 8 == 7:
            sc.read(regs.MODEL_CRC, f"MODEL_CRC with bit {bit} flipped")
            drain_faults(sc, f"walks up to CRC bit {bit}")

    sc.comment("the right CRC, with MODEL_ADDR on the active slot")
    sc.write(regs.MODEL_ADDR, regs.encode_model_addr(0, 127, 63, True))
    sc.verify(True, wait=False)
    walk_result(sc, "the walk with the right CRC", True)

    sc.comment("one-bit changes of single words")
    changes = [
        (0, 0, False, "threshold", 31),
        (127, 63, True, "value", 0),
        (127, 62, False, "ctrl", 8),
        (96, 31, False, "ctrl", 0),
        (63, 30, False, "threshold", 0),
        (4, 14, False, "ctrl", 5),
    ]
    for tree, index, leaf, field, bit in changes:
        kind = "leaf" if leaf else "node"
        current = sc.engine.slots[1].image
        old_crc = current.crc()
        value = current.leaf[tree][index] if leaf else current.threshold[tree][index]
        ctrl = 0 if leaf else current.ctrl[tree][index]
        if field == "ctrl":
            ctrl ^= 1 << bit
        else:
            value ^= 1 << bit
        sc.comment(f"{field} bit {bit} of {kind} {index} of tree {tree}")
        write_word(sc, 1, tree, index, leaf, value, ctrl)
        status(sc, f"after the change of {kind} {index} of tree {tree}")
        sc.write(regs.MODEL_ADDR, regs.encode_model_addr(0, tree, index, leaf))
        sc.verify(False, crc=old_crc, wait=False)
        walk_result(sc, f"the old CRC after {kind} {index} of tree {tree}", False)
        sc.verify(True, wait=False)
        walk_result(sc, f"the new CRC after {kind} {index} of tree {tree}", True)
    drain_faults(sc, "walks after one-bit changes")
    check_irq(sc, "after the walks")

    sc.comment("slot 1 takes over and scores")
    sc.activate()
    status(sc, "with the activation pending")
    sc.set_enable(True)
    traffic(sc, feed, items, rng)
    status(sc, "on slot 1")
    for tree, index, leaf, _, _ in changes:
        kind = "leaf" if leaf else "node"
        read_word(sc, 1, tree, index, leaf, f"active slot 1 tree {tree} {kind} {index}")
        read_word(sc, 0, tree, index, leaf, f"empty slot 0 tree {tree} {kind} {index}")

    sc.comment("the empty slot 0 walks to the CRC of 97,280 zero bytes")
    sc.write(regs.MODEL_ADDR, regs.encode_model_addr(1, 0, 0, False))
    sc.verify(True, wait=False)
    walk_result(sc, "the walk of the empty slot", True)
    sc.write(regs.IRQ_ENABLE, 0)
    close(sc, items, partitions=(0,))


# -----------------------------------------------------------------------------
# Refused commands during a walk and an activation
# -----------------------------------------------------------------------------


def refused_set(sc, walked, label):
    """Commands that must be refused, or that change nothing, while the inactive slot
    is walked or waits for its activation."""
    active = 1 - walked
    sc.write(regs.MODEL_ADDR, regs.encode_model_addr(walked, 11, 63, False))
    sc.write(regs.MODEL_DATA0, fp.from_float(3.0))
    sc.write(regs.MODEL_DATA1, 0x105)
    command(sc, regs.MCMD_WRITE, ANSWER_CYCLES, f"WRITE of node 63 of slot {walked} {label}",
            regs.SLVERR)
    status(sc, f"after the WRITE of node 63 {label}", busy(sc))
    command(sc, regs.MCMD_READ, ANSWER_CYCLES, f"READ of node 63 of slot {walked} {label}",
            regs.SLVERR)
    sc.read(regs.MODEL_DATA0, f"MODEL_DATA0 after the refused READ {label}")
    sc.write(regs.MODEL_ADDR, regs.encode_model_addr(active, 11, 5, True))
    command(sc, regs.MCMD_WRITE, ANSWER_CYCLES, f"WRITE of the active slot {label}",
            regs.SLVERR)
    command(sc, regs.MCMD_VERIFY, ANSWER_CYCLES, f"VERIFY {label}", regs.SLVERR)
    status(sc, f"after the refused VERIFY {label}", busy(sc))
    command(sc, 0x86, ANSWER_CYCLES, f"code 0x86 {label}", regs.SLVERR)
    command(sc, 0, ANSWER_CYCLES, f"code 0 {label}", regs.SLVERR)
    command(sc, regs.MCMD_ACTIVATE, ANSWER_CYCLES, f"ACTIVATE {label}")
    status(sc, f"after ACTIVATE {label}", busy(sc))
    command(sc, regs.MCMD_REVERT, ANSWER_CYCLES, f"REVERT {label}")
    status(sc, f"after REVERT {label}", busy(sc))


@test
def test_store_refused_keep_state(sc):
    """WRITE and READ of node 63 of the slot under a verify walk or a pending activation,
    a WRITE of the active slot, VERIFY and unknown codes are refused and change nothing:
    the walk passes, the activation takes place, and VERIFY_DONE and VERIFY_PASS of the
    last walk stay. READ_UE stays through a refused READ and a WRITE that finds the word
    uncorrectable, and the next clean READ clears it."""
    rng = random.Random(442)
    items = same_partition(sc, 2)
    a, b = items
    feed = pf.Feed()
    sc.write(regs.SCRUB_INTERVAL, 0)
    pf.bring_up(sc, items, image=pf.model_image(443))
    for item in items:
        thresholds(sc, item, ALWAYS_HIGH)
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.quote(b, rng)])])
    sc.wait_records()
    status(sc, "on slot 1")

    sc.comment("second image into slot 0, then refused commands during its walk")
    sc.load_model(0, pf.model_image(444, full_trees=3))
    sc.write(regs.IRQ_STATUS, regs.IRQ_VERIFY_DONE)
    sc.verify(wait=False)
    status(sc, "as the walk starts", regs.MST_BUSY)
    sc.read(regs.MODEL_CRC_RESULT, "MODEL_CRC_RESULT of the last walk as the next one runs")
    refused_set(sc, 0, "during the walk")
    walk_result(sc, "the walk with refused commands", True)
    sc.read(regs.MODEL_CRC_RESULT, "MODEL_CRC_RESULT after the refused commands")

    sc.comment("refused commands while the activation of slot 0 is pending")
    sc.activate()
    status(sc, "with the activation pending")
    refused_set(sc, 0, "with the activation pending")
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.quote(b, rng)])])
    sc.wait_records()
    status(sc, "after the swap to slot 0")

    sc.comment("refused commands while the REVERT to slot 1 is pending")
    sc.model_command(regs.MCMD_REVERT)
    status(sc, "with the REVERT pending")
    refused_set(sc, 1, "with the REVERT pending")
    sc.send([feed.frame(0, [pf.quote(b, rng), pf.quote(a, rng)])])
    sc.wait_records()
    status(sc, "after the revert to slot 1")

    sc.comment("READ_UE through refused and uncorrectable accesses of slot 0")
    inject(sc, regs.ARR_NODE, bit_a=3, bit_b=17)
    value = fp.from_float(101.5)
    write_word(sc, 0, 9, 10, False, value, 0x101)
    status(sc, "after the WRITE that stores an uncorrectable word")
    sc.write(regs.MODEL_ADDR, regs.encode_model_addr(0, 9, 10, False))
    sc.model_command(regs.MCMD_READ)
    status(sc, "after the READ of the uncorrectable word")
    sc.write(regs.MODEL_ADDR, regs.encode_model_addr(0, 9, 63, False))
    sc.write(regs.MODEL_CMD, regs.MCMD_READ, expect=regs.SLVERR)
    status(sc, "after a refused READ")
    write_word(sc, 0, 9, 9, False, fp.from_float(99.0), 0x102)
    status(sc, "after the WRITE beside the uncorrectable word")
    read_word(sc, 0, 9, 10, False, "the sibling stored empty")
    status(sc, "after a clean READ")
    read_word(sc, 0, 9, 9, False, "the node written beside the error")
    check_ecc(sc, "uncorrectable node of slot 0")
    drain_faults(sc, "uncorrectable node of slot 0")
    sc.comment("slot 0 verifies with the empty sibling and takes over")
    sc.verify(True, wait=False)
    walk_result(sc, "the walk after the rewrite", True)
    sc.activate()
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.quote(b, rng)])])
    sc.wait_records()
    status(sc, "at the end")
    close(sc, items, partitions=(0,))


# -----------------------------------------------------------------------------
# Sibling words and command response times in both slots
# -----------------------------------------------------------------------------


def sibling_round(sc, rng, slot, trees, label):
    """Both nodes or leaves of a stored word written back to back, each READ at once,
    every WRITE and READ timed. Returns the words touched."""
    touched = []
    for tree in trees:
        pairs = [(False, node_of(level, 2 * pair), node_of(level, 2 * pair + 1))
                 for level in range(1, 6) for pair in sorted({0, 2**(level - 1) - 1})]
        pairs += [(True, 0, 1), (True, 62, 63), (True, 2 * rng.randrange(1, 31),
                                                 2 * rng.randrange(1, 31) + 1)]
        for leaf, first, second in pairs:
            order = (first, second) if rng.random() < 0.5 else (second, first)
            value = fp.from_float(rng.uniform(-0.1, 0.1) if leaf else rng.uniform(-1.0, 1.0))
            ctrl = rng.choice(sorted(pf.TREE_FEATURES)) | rng.randint(0, 1) << 8
            write_word(sc, slot, tree, order[0], leaf, value, ctrl, ARRAY_CYCLES)
            if rng.random() < 0.5:
                # the sibling takes the same data, so only MODEL_ADDR changes between
                sc.write(regs.MODEL_ADDR, regs.encode_model_addr(slot, tree, order[1], leaf))
                command(sc, regs.MCMD_WRITE, ARRAY_CYCLES,
                        f"{label} WRITE of the sibling of {order[0]}")
            else:
                write_word(sc, slot, tree, order[1], leaf, value ^ 0x00400001, ctrl ^ 0x101,
                           ARRAY_CYCLES)
            command(sc, regs.MCMD_READ, ARRAY_CYCLES, f"{label} READ of the second written")
            sc.read(regs.MODEL_DATA0, f"{label} tree {tree} index {order[1]} MODEL_DATA0")
            sc.read(regs.MODEL_DATA1, f"{label} tree {tree} index {order[1]} MODEL_DATA1")
            read_word(sc, slot, tree, order[0], leaf, f"{label} tree {tree} index {order[0]}",
                      ARRAY_CYCLES)
            touched += [(tree, first, leaf), (tree, second, leaf)]
        write_word(sc, slot, tree, 0, False, fp.from_float(0.5), 0x100 | 3, ARRAY_CYCLES)
        touched.append((tree, 0, False))
    return touched


@test
def test_store_sibling_words(sc):
    """Nodes and leaves that share a stored word written back to back at the host's
    fastest pace into slot 1 and then slot 0, at the first and last pair of every level,
    in trees at the lane and issue slot edges. Every WRITE, READ and VERIFY of the
    inactive slot must answer within 64 cycles, and ACTIVATE and REVERT within 4. The
    VERIFY follows the last WRITE at once and must see it. READs of the active slot
    return the words written before the swap."""
    rng = random.Random(445)
    items = same_partition(sc, 3)
    feed = pf.Feed()
    sc.wait_init()
    sc.host_timing(0, 0, 0, 0)
    pf.configure(sc, items)
    for item in items:
        thresholds(sc, item, ALWAYS_HIGH)
    trees = (0, 3, 4, 31, 32, 96, 127)

    for slot in (1, 0):
        sc.comment(f"sibling words of slot {slot}, slot {1 - slot} active")
        touched = sibling_round(sc, rng, slot, trees, f"slot {slot}")
        sc.comment(f"VERIFY of slot {slot} right after its last WRITE")
        image = sc.engine.slots[slot].image.copy()
        image.leaf[127][33] = fp.from_float(-0.03125)
        sc.write(regs.MODEL_CRC, image.crc())
        write_word(sc, slot, 127, 33, True, image.leaf[127][33], limit=ARRAY_CYCLES)
        command(sc, regs.MCMD_VERIFY, ARRAY_CYCLES, f"VERIFY of slot {slot}")
        status(sc, f"as the walk of slot {slot} runs", regs.MST_BUSY)
        walk_result(sc, f"the walk of slot {slot}", True)
        touched.append((127, 33, True))

        sc.comment(f"ACTIVATE of slot {slot}, timed")
        command(sc, regs.MCMD_ACTIVATE, ANSWER_CYCLES, f"ACTIVATE of slot {slot}")
        status(sc, f"with the activation of slot {slot} pending")
        sc.set_enable(True)
        traffic(sc, feed, items, rng, count=2)
        sc.set_enable(False)
        status(sc, f"on slot {slot}")
        sc.comment(f"READ of slot {slot} now active")
        bound = ARRAY_CYCLES + BANK_WAIT + 128 // sc.lanes + 16
        for tree, index, leaf in rng.sample(touched, 12):
            read_word(sc, slot, tree, index, leaf, f"active slot {slot} tree {tree} "
                      f"{'leaf' if leaf else 'node'} {index}", bound)

    sc.comment("REVERT to slot 1, timed, with both slots verified")
    command(sc, regs.MCMD_REVERT, ANSWER_CYCLES, "REVERT to slot 1")
    status(sc, "with the REVERT pending")
    sc.set_enable(True)
    traffic(sc, feed, items, rng, count=2)
    status(sc, "back on slot 1")
    sc.comment("slot 0, now inactive, read and walked again")
    for tree in (0, 127):
        read_word(sc, 0, tree, 62, False, f"slot 0 tree {tree} node 62", ARRAY_CYCLES)
        read_word(sc, 0, tree, 63, True, f"slot 0 tree {tree} leaf 63", ARRAY_CYCLES)
    sc.write(regs.MODEL_CRC, sc.engine.slots[0].image.crc())
    command(sc, regs.MCMD_VERIFY, ARRAY_CYCLES, "VERIFY of slot 0 after the revert")
    walk_result(sc, "the second walk of slot 0", True)
    close(sc, items, partitions=(0,))


# -----------------------------------------------------------------------------
# Reset during a walk and a pending activation
# -----------------------------------------------------------------------------


def held_model_command(sc, code, label):
    """A MODEL_CMD written while initialization runs, which must wait for INIT_DONE."""
    sc.held_command(regs.MODEL_CMD, code)
    sc.held_pending(f"{label} before the STATUS read")
    sc.read(regs.STATUS, f"STATUS.INIT_DONE while {label} waits", mask=regs.STATUS_INIT_DONE,
            value=0)
    sc.read(regs.MODEL_STATUS, f"MODEL_STATUS while {label} waits", mask=EVERY_BIT, value=0)
    sc.held_pending(f"{label} after the STATUS reads")
    sc.held_answer(label)
    sc.wait_init()


@test
def test_store_reset_mid_command(sc):
    """A reset while a verify walk runs and while an activation is pending. Both slots
    must hold zeros afterwards, slot 0 must be active with no walk or activation left,
    and a VERIFY or WRITE written while initialization runs must wait for INIT_DONE and
    then take effect."""
    rng = random.Random(446)
    items = same_partition(sc, 2)
    a, b = items
    feed = pf.Feed()
    zero_crc = ModelImage().crc()
    pf.bring_up(sc, items, image=pf.model_image(447))
    for item in items:
        thresholds(sc, item, ALWAYS_HIGH)
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.quote(b, rng)])])
    sc.wait_records()

    sc.comment("reset while the walk of slot 0 runs")
    sc.load_model(0, pf.model_image(448, full_trees=3))
    sc.verify(wait=False)
    sc.idle(2000)
    status(sc, "as the walk runs", regs.MST_BUSY)
    sc.reset(20, 0)
    status(sc, "after the reset in the walk")
    sc.read(regs.MODEL_CRC_RESULT, "MODEL_CRC_RESULT after the reset")
    sc.read(regs.MODEL_CRC, "MODEL_CRC after the reset")
    sc.read(regs.MODEL_ADDR, "MODEL_ADDR after the reset")
    sc.write(regs.MODEL_CRC, zero_crc)
    held_model_command(sc, regs.MCMD_VERIFY, "VERIFY of slot 1")
    walk_result(sc, "the walk of slot 1 after the reset", True)
    for slot in (0, 1):
        read_word(sc, slot, 0, 0, False, f"slot {slot} tree 0 node 0 after the reset")
        read_word(sc, slot, 1, 40, True, f"slot {slot} tree 1 leaf 40 after the reset")

    sc.comment("reset with the activation of slot 1 pending")
    pf.configure(sc, items)
    sc.load_model(1, pf.model_image(449))
    sc.verify(True)
    sc.activate()
    status(sc, "with the activation pending")
    sc.reset(20, 0)
    sc.wait_init()
    status(sc, "after the reset with the activation pending")
    pf.configure(sc, items)
    for item in items:
        thresholds(sc, item, ALWAYS_HIGH)
    sc.set_enable(True)
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.quote(b, rng)])])
    sc.wait_records()
    status(sc, "after a frame on the empty slot 0")
    sc.set_enable(False)
    sc.check_counters("after the frame on the empty slot 0")

    sc.comment("WRITE of slot 1 written while initialization runs")
    sc.reset(20, 0)
    value = fp.from_float(-2.5)
    sc.write(regs.MODEL_ADDR, regs.encode_model_addr(1, 5, 20, False))
    sc.write(regs.MODEL_DATA0, value)
    sc.write(regs.MODEL_DATA1, 0x107)
    held_model_command(sc, regs.MCMD_WRITE, "WRITE of slot 1")
    read_word(sc, 1, 5, 20, False, "slot 1 tree 5 node 20 after the held WRITE")
    read_word(sc, 1, 5, 19, False, "slot 1 tree 5 node 19 beside it")
    status(sc, "after the held WRITE")

    sc.comment("bring-up and traffic after the resets")
    pf.configure(sc, items)
    for item in items:
        thresholds(sc, item, ALWAYS_HIGH)
    sc.load_model(1, pf.model_image(450))
    sc.verify(True)
    sc.activate()
    sc.set_enable(True)
    traffic(sc, pf.Feed(start=5000), items, rng, count=2)
    status(sc, "at the end")
    close(sc, items, partitions=(0,))


# -----------------------------------------------------------------------------
# Two swaps in consecutive frames
# -----------------------------------------------------------------------------


def refused_at_once(sc, code, label):
    """A MODEL_CMD that the block refuses while the slot it names has evaluations in
    flight. The model does not follow them, so the write is left out of it, and the
    refusal must come as fast as any other."""
    sc.host.append(f"L W {regs.MODEL_CMD:04x} {code:08x} 0 f {regs.SLVERR} {ANSWER_CYCLES} "
                   f"{label.replace(' ', '_')}")
    sc.budget += 20


@test
def test_store_swap_chain_release(sc):
    """ACTIVATE in one packet and REVERT in the next, each followed by a frame at once,
    so the slot swapped in for one packet is inactive again while that packet's
    evaluations are still on their way. A WRITE or VERIFY of that slot must be refused
    within 4 cycles, and WRITEs of leaves 0 and 63 of tree 0, which every path of the zero
    image ends in, must be refused until they have left. Every one of them must score
    with the slot unchanged, and the slot written then verifies and scores with the new
    leaves. Few messages evaluate, so that the reduced tree array keeps up."""
    rng = random.Random(455)
    items = pf.instruments(3, sc.instruments)
    a, other = items[0], items[1]
    feed = pf.Feed()
    zero_slots(sc, items, feed, rng)

    def packet(evaluating):
        return feed.frame(0, [pf.trade(a if k in evaluating else other, rng) for k in range(15)])

    for round_index in range(4):
        first = sc.engine.active_slot
        second = 1 - first
        sc.comment(f"round {round_index}: slot {first}, swap to slot {second} and back")
        sc.write(regs.MODEL_ADDR, regs.encode_model_addr(second, 0, 63, True))
        sc.write(regs.MODEL_DATA0, fp.from_float(1.0 + round_index))
        opening, middle = packet((8, 14)), packet((0, 6, 14))
        closing = feed.frame(0, [pf.trade(a, rng), pf.trade(a, rng)])
        sc.send([opening], wait=False)
        sc.wait_beat(opening, 4)
        sc.activate()
        sc.spacing = False
        sc.send([middle], wait=False)
        sc.wait_beat(middle, 4)
        sc.model_command(regs.MCMD_REVERT)
        sc.send([closing], wait=False)
        sc.spacing = True
        sc.wait_beat(closing, 0)
        code = regs.MCMD_VERIFY if round_index % 2 else regs.MCMD_WRITE
        refused_at_once(sc, code, f"{'VERIFY' if round_index % 2 else 'WRITE'} of slot "
                        f"{second} in flight")
        sc.write_retried(regs.MODEL_CMD, regs.MCMD_WRITE,
                         f"WRITE of leaf 63 of slot {second} after the swap back")
        sc.write(regs.MODEL_ADDR, regs.encode_model_addr(second, 0, 0, True))
        sc.write(regs.MODEL_DATA0, fp.from_float(-0.5 - round_index))
        sc.model_command(regs.MCMD_WRITE)
        sc.wait_records()
        status(sc, f"after the WRITEs of slot {second} in round {round_index}")
        read_word(sc, second, 0, 63, True, f"leaf 63 of tree 0 in slot {second}")
        sc.verify(True, wait=False)
        walk_result(sc, f"the walk of slot {second} in round {round_index}", True)
        sc.activate()
        sc.send([feed.frame(0, [pf.trade(a, rng), pf.trade(other, rng), pf.trade(a, rng)])])
        sc.wait_records()
        status(sc, f"on slot {second} at the end of round {round_index}")
    close(sc, [a, other], partitions=(0, 1))


# -----------------------------------------------------------------------------
# Response times of commands that change the store
# -----------------------------------------------------------------------------


@test
def test_store_command_timing(sc):
    """Response times of the model commands where they change state, with their
    effects: a WRITE that cancels a walk or a pending activation, a VERIFY right after a
    walk has ended, a READ and a WRITE that find an uncorrectable word, a WRITE beside a
    correctable sibling, which is stored corrected and counted once, a WRITE of the root,
    which replaces its word without a read, READs right after VERIFY that correct words
    the walk reaches later, so that the walk passes and counts nothing more, and READs
    of both slots while the packet before a swap is in flight."""
    rng = random.Random(456)
    items = pf.instruments(6, sc.instruments)
    a, b, other = items[0], items[3], items[1]
    feed = pf.Feed()
    sc.write(regs.SCRUB_INTERVAL, 0)
    image = pf.model_image(457, full_trees=3)
    pf.bring_up(sc, items, image=image)
    for item in items:
        thresholds(sc, item, ALWAYS_HIGH)
    traffic(sc, feed, [a, b], rng, count=1)
    sc.load_model(0, pf.model_image(458, full_trees=3))

    sc.comment("a WRITE that cancels the walk")
    sc.write(regs.MODEL_CRC, sc.engine.slots[0].image.crc())
    command(sc, regs.MCMD_VERIFY, ARRAY_CYCLES, "VERIFY of slot 0")
    write_word(sc, 0, 100, 17, True, fp.from_float(0.0078125), limit=ARRAY_CYCLES)
    walk_result(sc, "the cancelled walk", False)
    sc.read(regs.MODEL_CRC_RESULT, "MODEL_CRC_RESULT of the cancelled walk")

    sc.comment("a VERIFY right after a walk has ended")
    sc.write(regs.MODEL_CRC, sc.engine.slots[0].image.crc())
    command(sc, regs.MCMD_VERIFY, ARRAY_CYCLES, "first VERIFY of two")
    sc.engine.finish_verify()
    sc.poll(regs.MODEL_STATUS, regs.MST_VERIFY_DONE | regs.MST_BUSY, regs.MST_VERIFY_DONE,
            200000, "MODEL_STATUS.VERIFY_DONE of the first walk")
    command(sc, regs.MCMD_VERIFY, ARRAY_CYCLES, "second VERIFY at once")
    status(sc, "as the second walk runs", regs.MST_BUSY)
    walk_result(sc, "the second walk", True)

    sc.comment("a WRITE that cancels the pending activation")
    command(sc, regs.MCMD_ACTIVATE, ANSWER_CYCLES, "ACTIVATE of slot 0")
    status(sc, "with the activation pending")
    write_word(sc, 0, 100, 17, True, fp.from_float(-0.0078125), limit=ARRAY_CYCLES)
    status(sc, "after the WRITE that cancels the activation")
    traffic(sc, feed, [a, b], rng, count=1)
    status(sc, "after the frame with no swap")

    sc.comment("READ and WRITE that find an uncorrectable word")
    inject(sc, regs.ARR_LEAF, bit_a=4, bit_b=13)
    write_word(sc, 0, 50, 21, True, fp.from_float(0.25), limit=ARRAY_CYCLES)
    sc.write(regs.MODEL_ADDR, regs.encode_model_addr(0, 50, 20, True))
    command(sc, regs.MCMD_READ, ARRAY_CYCLES, "READ of the uncorrectable leaf word")
    status(sc, "after the READ of the uncorrectable word")
    write_word(sc, 0, 50, 20, True, fp.from_float(0.5), limit=ARRAY_CYCLES)
    status(sc, "after the WRITE into the uncorrectable word")
    read_word(sc, 0, 50, 21, True, "leaf 21 of tree 50 stored empty", ARRAY_CYCLES)
    check_ecc(sc, "uncorrectable leaf word")
    drain_faults(sc, "uncorrectable leaf word")

    sc.comment("WRITE beside a correctable node and leaf")
    cases = [(6, 10, 9, False, fp.from_float(100.25), 0x101),
             (6, 61, 62, False, fp.from_float(-0.375), 0x004),
             (9, 41, 40, True, fp.from_float(0.0625), 0),
             (127, 62, 63, True, fp.from_float(-0.015625), 0)]
    for tree, first, second, leaf, value, ctrl in cases:
        kind = "leaf" if leaf else "node"
        inject(sc, regs.ARR_LEAF if leaf else regs.ARR_NODE, double=False, bit_a=6)
        write_word(sc, 0, tree, first, leaf, value, ctrl, ARRAY_CYCLES)
        sc.read(regs.ECC_INJECT, f"ECC_INJECT.ARM after the WRITE of {kind} {first}", mask=1)
        write_word(sc, 0, tree, second, leaf, value ^ 0x80000000, ctrl ^ 0x100, ARRAY_CYCLES)
        check_ecc(sc, f"after the WRITE beside {kind} {first} of tree {tree}")
        read_word(sc, 0, tree, first, leaf, f"{kind} {first} of tree {tree} stored corrected",
                  ARRAY_CYCLES)
        read_word(sc, 0, tree, second, leaf, f"{kind} {second} of tree {tree} as written")
    drain_faults(sc, "WRITEs beside correctable words")

    sc.comment("root of tree 4 written twice, the first time with a single-bit error")
    inject(sc, regs.ARR_NODE, double=False, bit_a=20)
    write_word(sc, 0, 4, 0, False, fp.from_float(98.5), 0x102)
    write_word(sc, 0, 4, 0, False, fp.from_float(99.5), 0x009, ARRAY_CYCLES)
    read_word(sc, 0, 4, 0, False, "root of tree 4 after the second WRITE")
    check_ecc(sc, "after the root writes")

    sc.comment("READs right after VERIFY correct words of trees 120 and 121 before the walk")
    inject(sc, regs.ARR_LEAF, double=False, bit_a=9)
    write_word(sc, 0, 120, 33, True, fp.from_float(0.03125))
    inject(sc, regs.ARR_NODE, double=False, bit_a=11)
    write_word(sc, 0, 121, 40, False, fp.from_float(101.0), 0x113)
    sc.verify(wait=False)
    read_word(sc, 0, 120, 32, True, "leaf 32 of tree 120 during the walk", ARRAY_CYCLES)
    read_word(sc, 0, 121, 39, False, "node 39 of tree 121 during the walk", ARRAY_CYCLES)
    status(sc, "after the READs during the walk", regs.MST_BUSY)
    walk_result(sc, "the walk after the corrected READs", True)
    check_ecc(sc, "after the walk")
    drain_faults(sc, "corrected words")

    sc.comment("READs of both slots while the packet before the swap is in flight")
    bound = ARRAY_CYCLES + BANK_WAIT + 128 // sc.lanes + 16
    # the trades of the other partition do not evaluate, so the reduced trees keep up
    packet = feed.frame(0, [pf.trade(a if k in (0, 6, 14) else other, rng) for k in range(15)])
    after = feed.frame(0, [pf.trade(a, rng), pf.trade(b, rng)])
    swap_at_next_frame(sc, packet, after)
    for slot, tree, index, leaf in ((1, 0, 62, False), (0, 1, 31, False), (1, 2, 0, True),
                                    (0, 0, 63, True)):
        kind = "leaf" if leaf else "node"
        read_word(sc, slot, tree, index, leaf, f"slot {slot} tree {tree} {kind} {index} "
                  f"at the swap", bound)
    sc.wait_records()
    status(sc, "after the swap to slot 0")
    close(sc, [a, b, other], partitions=(0, 1))
