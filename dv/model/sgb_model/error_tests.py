# =============================================================================
# error_tests.py : top-level tests of the error actions
# =============================================================================

import random

from . import fp
from . import profile as pf
from . import regs
from .errors import ARRAYS
from .tests import ALWAYS_HIGH, same_partition, test, thresholds

IRQ_ERRORS = regs.IRQ_FAULT | regs.IRQ_OVERFLOW | regs.IRQ_GAP | regs.IRQ_RETIRED
FULL = 0xFFFFFFFF
CODE_ARRAY = 0x0000FFFF

# -----------------------------------------------------------------------------
# Shared steps
# -----------------------------------------------------------------------------


def start(sc, items, enable=True, image=None):
    """Scrub stopped, so that only the accesses of the test find the injected words."""
    sc.write(regs.SCRUB_INTERVAL, 0)
    sc.write(regs.IRQ_ENABLE, IRQ_ERRORS)
    pf.bring_up(sc, items, image=image, enable=enable)


def inject(sc, array, double=True, bit_a=0, bit_b=1):
    sc.write(regs.ECC_INJECT, regs.encode_inject(array, bit_a, bit_b, double))


def check_disarmed(sc, label):
    sc.read(regs.ECC_INJECT, f"ECC_INJECT.ARM after {label}", mask=1)


def check_ecc(sc, label):
    """A counter that an order-free event may have raised is checked by its rise from
    then on."""
    engine = sc.engine
    for array in range(ARRAYS):
        for double, addr, values, name in (
                (False, regs.ecc_corrected_addr(array), engine.ecc_corrected, "ECC_CORRECTED"),
                (True, regs.ecc_uncorrectable_addr(array), engine.ecc_uncorrectable,
                 "ECC_UNCORRECTABLE")):
            optional = engine.ecc_optional[(array, double)]
            if not optional and addr not in sc.rise_base:
                sc.read(addr, f"{label} {name}[{array}]")
                continue
            value, optional_before = sc.rise_base.get(addr, (0, 0))
            low = (values[array] - value) & FULL
            sc.read_rise(addr, f"{label} {name}[{array}] rise", low,
                         low + optional - optional_before)
            sc.rise_base[addr] = (values[array], optional)


def check_irq(sc, label):
    sc.read(regs.IRQ_STATUS, f"{label} IRQ_STATUS", mask=IRQ_ERRORS)
    sc.irq_pin(f"{label} irq_o")


def drain_faults(sc, label, masks=None):
    """Reads every queued entry through FAULT_LO and FAULT_HI. The entries are matched
    in any order, because faults of different units may arrive in either order. masks
    maps a fault code, or a code and array, to the masks of the two halves, for fields
    that the specification leaves to the implementation."""
    masks = masks or {}
    entries = list(sc.engine.fault_queue)
    # Of each group of order-free entries at least one is queued, so the testbench
    # reads FAULT_COUNT and takes as many entries as it finds
    groups = {entry.group for entry in entries if entry.group is not None}
    least = sum(1 for entry in entries if entry.group is None) + len(groups)
    if not groups:
        sc.read(regs.FAULT_COUNT, f"{label} FAULT_COUNT")
    lines = []
    for k, entry in enumerate(entries):
        value = entry.value
        code, array = value & 0xFF, (value >> 8) & 0xFF
        lo_mask, hi_mask = masks.get((code, array), masks.get(code, (FULL, FULL)))
        optional = " (optional)" if entry.group is not None else ""
        sc.comment(f"{label} fault {k}: code {code:#04x} array {array} "
                   f"index {(value >> 16) & 0xFFFF} packet {value >> 32}{optional}")
        lines.append(f"f {value & FULL:08x} {value >> 32:08x} {lo_mask:08x} {hi_mask:08x}"
                     f" {int(entry.group is not None)}")
        sc.engine.read(regs.FAULT_HI)
    if lines:
        at_least = f" {least}" if groups else ""
        sc.host.append(f"F {len(lines)} {label.replace(' ', '_')}{at_least}")
        sc.host.extend(lines)
        sc.budget += 40 * len(lines)
    sc.read(regs.FAULT_COUNT, f"{label} FAULT_COUNT after reading")
    sc.read(regs.FAULT_LO, f"{label} FAULT_LO when empty")


def finish(sc, items, partitions=(0,), masks=None):
    sc.wait_records()
    sc.set_enable(False)
    sc.check_counters()
    sc.check_sequence(partitions)
    check_ecc(sc, "end")
    drain_faults(sc, "end", masks)
    sc.read(regs.FAULT_FLAGS, "FAULT_FLAGS at the end")
    check_irq(sc, "end")
    for item in items:
        sc.check_state(item.symbol, f"state of symbol {item.symbol}", settle=0)
    sc.finish()


# -----------------------------------------------------------------------------
# Tables
# -----------------------------------------------------------------------------


@test
def test_err_filter(sc):
    rng = random.Random(301)
    items = same_partition(sc, 2)
    a = items[0]
    feed = pf.Feed()
    start(sc, items)
    thresholds(sc, a, ALWAYS_HIGH)
    sc.send([feed.frame(0, [pf.quote(a, rng)])])
    sc.comment("double-bit error in filter entry 0: its frames miss, entry 1 still matches")
    inject(sc, regs.ARR_FILTER)
    sc.write(regs.filter_port(0), pf.FILTERS[0][1] | 1 << 31)
    check_disarmed(sc, "the filter write")
    sc.send([feed.frame(0, [pf.quote(a, rng)], advance=False) for _ in range(2)])
    sc.send([feed.frame(0, [pf.quote(a, rng)], dst="239.1.1.1", dport=6000)])
    sc.wait_records()
    check_ecc(sc, "corrupt filter entry")
    check_irq(sc, "corrupt filter entry")
    drain_faults(sc, "corrupt filter entry")
    sc.comment("the host rewrite restores the entry")
    sc.write(regs.filter_port(0), pf.FILTERS[0][1] | 1 << 31)
    sc.send([feed.frame(0, [pf.quote(a, rng)])])
    finish(sc, items)


@test
def test_err_program_tables(sc):
    rng = random.Random(302)
    items = same_partition(sc, 3)
    a, b, c = items
    feed = pf.Feed()
    start(sc, items)
    thresholds(sc, a, ALWAYS_HIGH)
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.quote(b, rng), pf.snapshot(c, rng)])])
    program = pf.feature_program()
    words = [
        ("TYPE word of the tick type, found by a host read", regs.ARR_TYPE,
         regs.type_addr(pf.T_TICK), regs.encode_type(1, *pf.TYPES[pf.T_TICK]), True),
        ("unused FIELD word of the quote type, found by a quote", regs.ARR_FIELD,
         regs.field_addr(pf.T_QUOTE, 9), 0, False),
        ("unused UPDATE word of the quote type, found by a quote", regs.ARR_UPDATE,
         regs.update_addr(pf.T_QUOTE, 7), 0, False),
        ("FEATURE word 40, found by a quote of a gapped packet", regs.ARR_FEATURE,
         regs.feature_addr(40), regs.encode_feature(*program[40]), False),
    ]
    for label, array, addr, value, host_read in words:
        sc.set_enable(False)
        sc.comment(f"double-bit error in the {label}")
        inject(sc, array, bit_a=0, bit_b=2)
        sc.write(addr, value)
        check_disarmed(sc, f"the write of array {array}")
        if host_read:
            sc.read(addr, "corrupt word as read", mask=0)
        sc.set_enable(True)
        if array == regs.ARR_FEATURE:
            feed.next[0] += 3
        sc.comment("the packet aborts, declares a gap and suppresses its evaluation")
        sc.send([feed.frame(0, [pf.quote(a, rng), pf.status(b, rng)])])
        sc.idle(500)
        sc.check_sequence([0])
        sc.check_counters(f"array {array}")
        check_ecc(sc, f"array {array}")
        check_irq(sc, f"array {array}")
        drain_faults(sc, f"array {array}")
        sc.write(regs.IRQ_STATUS, regs.IRQ_GAP)
        sc.set_enable(False)
        sc.comment("the host rewrites the word")
        sc.write(addr, value)
        sc.set_enable(True)
    sc.comment("every instrument of the partition is stale until a snapshot or host clear")
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.quote(b, rng)])])
    sc.send([feed.frame(0, [pf.snapshot(a, rng), pf.quote(a, rng)])])
    sc.wait_records()
    sc.host_clear(b.symbol)
    sc.send([feed.frame(0, [pf.quote(b, rng), pf.quote(a, rng)])])
    finish(sc, items)


@test
def test_err_symbol(sc):
    rng = random.Random(303)
    items = same_partition(sc, 2)
    a, b = items
    feed = pf.Feed()
    start(sc, items)
    thresholds(sc, a, ALWAYS_HIGH)
    thresholds(sc, b, ALWAYS_HIGH)
    sc.comment("double-bit error in the symbol entry of a")
    inject(sc, regs.ARR_SYMBOL)
    pf.map_symbol(sc, a.symbol, a.slot, a.partition)
    check_disarmed(sc, "the symbol write")
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.quote(b, rng)])])
    sc.send([feed.frame(0, [pf.quote(a, rng)])])
    sc.wait_records()
    sc.write(regs.SYMBOL_INDEX, a.symbol)
    sc.read(regs.SYMBOL_ENTRY, "symbol entry rewritten invalid", mask=1 << 31)
    check_ecc(sc, "symbol")
    check_irq(sc, "symbol")
    drain_faults(sc, "symbol")
    sc.comment("correctable symbol entry of b")
    inject(sc, regs.ARR_SYMBOL, double=False, bit_a=3)
    pf.map_symbol(sc, b.symbol, b.slot, b.partition)
    pf.map_symbol(sc, a.symbol, a.slot, a.partition)
    sc.send([feed.frame(0, [pf.quote(b, rng), pf.quote(a, rng)])])
    sc.send([feed.frame(0, [pf.quote(b, rng)])])
    finish(sc, items)


# -----------------------------------------------------------------------------
# Ingress buffer, state and evaluation path
# -----------------------------------------------------------------------------


@test
def test_err_ingress_buf(sc):
    rng = random.Random(304)
    items = same_partition(sc, 2)
    a, b = items
    feed = pf.Feed()
    start(sc, items)
    thresholds(sc, a, ALWAYS_HIGH)
    sc.send([feed.frame(0, [pf.quote(a, rng)])])
    sc.wait_records()
    # bits 48 and 49 fall in bytes that no check reads, whether the buffer keeps the
    # frame's beats or the payload's
    sc.comment("double-bit error in the next ingress buffer beat: the packet aborts")
    inject(sc, regs.ARR_INGRESS_BUF, bit_a=48, bit_b=49)
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.quote(b, rng), pf.quote(a, rng)],
                        advance=False)])
    sc.wait_records()
    check_disarmed(sc, "the packet")
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.quote(b, rng)])])
    sc.comment("single-bit error: corrected, the packet commits")
    inject(sc, regs.ARR_INGRESS_BUF, double=False, bit_a=48)
    sc.send([feed.frame(0, [pf.quote(b, rng), pf.quote(a, rng)])])
    # the beat position depends on the buffer pointer, which is not specified
    finish(sc, items, masks={regs.F_ECC_UNCORRECTED: (CODE_ARRAY, FULL),
                             regs.F_ECC_CORRECTED: (CODE_ARRAY, FULL)})


@test
def test_err_state_row(sc):
    rng = random.Random(305)
    items = same_partition(sc, 2)
    a, b = items
    feed = pf.Feed()
    start(sc, items)
    thresholds(sc, a, ALWAYS_HIGH)
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.quote(b, rng)])])
    # the flip takes the next STATE write, so the packet's commit must be done first
    sc.set_enable(False)
    sc.comment("double-bit error written into the state row of a by a host clear")
    inject(sc, regs.ARR_STATE)
    sc.host_clear(a.symbol)
    check_disarmed(sc, "the host clear")
    sc.set_enable(True)
    sc.comment("the lookup rewrites the row stale, the message updates nothing")
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.quote(b, rng), pf.quote(a, rng)])])
    sc.send([feed.frame(0, [pf.quote(a, rng)])])
    sc.check_state(a.symbol, "stale row of a")
    check_ecc(sc, "state row")
    check_irq(sc, "state row")
    drain_faults(sc, "state row")
    sc.comment("a snapshot refreshes the instrument")
    sc.send([feed.frame(0, [pf.snapshot(a, rng), pf.quote(a, rng)])])
    finish(sc, items)


def host_read_result(sc, symbol, label):
    """HOST_READ whose result may be invalid, which then reads 0 in every result register."""
    sc.host_command(regs.CMD_HOST_READ, symbol)
    sc.read(regs.STATE_VALID, f"{label} STATE_VALID")
    sc.read(regs.STATE_EPOCH, f"{label} STATE_EPOCH")
    for w in range(16):
        sc.read(regs.STATE_WORD + 4 * w, f"{label} STATE_WORD[{w}]")


@test
def test_err_state_host_read(sc):
    rng = random.Random(318)
    items = same_partition(sc, 2)
    a, b = items
    feed = pf.Feed()
    start(sc, items)
    thresholds(sc, a, ALWAYS_HIGH)
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.quote(b, rng)])])
    sc.set_enable(False)
    sc.comment("double-bit error in the state row of a, found by a host read")
    inject(sc, regs.ARR_STATE)
    sc.host_clear(a.symbol)
    check_disarmed(sc, "the host clear")
    host_read_result(sc, a.symbol, "uncorrectable row")
    check_ecc(sc, "host read")
    check_irq(sc, "host read")
    drain_faults(sc, "host read")
    sc.comment("the row was rewritten poisoned: valid result, every word invalid")
    host_read_result(sc, a.symbol, "poisoned row")
    sc.comment("a gap moves EPOCH, and the poisoned row follows it")
    sc.set_enable(True)
    feed.next[0] += 3
    sc.send([feed.frame(0, [pf.quote(b, rng)])])
    sc.wait_records()
    sc.set_enable(False)
    sc.check_sequence([0])
    host_read_result(sc, a.symbol, "poisoned row after a gap")
    sc.write(regs.IRQ_STATUS, regs.IRQ_GAP)

    sc.comment("a message of a gapped packet poisons the row, then another gap")
    sc.host_clear(a.symbol)
    inject(sc, regs.ARR_STATE, bit_a=3, bit_b=17)
    sc.host_clear(a.symbol)
    check_disarmed(sc, "the second host clear")
    sc.set_enable(True)
    feed.next[0] += 2
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.quote(b, rng), pf.quote(a, rng)])])
    feed.next[0] += 5
    sc.send([feed.frame(0, [pf.status(b, rng)])])
    sc.wait_records()
    sc.set_enable(False)
    sc.check_sequence([0])
    host_read_result(sc, a.symbol, "row poisoned by a message")
    check_ecc(sc, "message")
    drain_faults(sc, "message")
    sc.write(regs.IRQ_STATUS, regs.IRQ_GAP)
    sc.comment("a snapshot refreshes the instrument")
    sc.set_enable(True)
    sc.send([feed.frame(0, [pf.snapshot(a, rng), pf.quote(a, rng)])])
    sc.wait_records()
    sc.set_enable(False)
    host_read_result(sc, a.symbol, "refreshed row")
    sc.comment("a host clear that finds the row uncorrectable replaces it")
    inject(sc, regs.ARR_STATE, bit_a=6, bit_b=9)
    sc.host_clear(b.symbol)
    check_disarmed(sc, "the clear of b")
    sc.host_clear(b.symbol)
    host_read_result(sc, b.symbol, "row of b after the second clear")
    check_ecc(sc, "clear")
    drain_faults(sc, "clear")
    sc.set_enable(True)
    sc.send([feed.frame(0, [pf.quote(b, rng), pf.quote(a, rng)])])
    finish(sc, items)


@test
def test_err_scb(sc):
    rng = random.Random(306)
    items = same_partition(sc, 3)
    a, b, c = items
    feed = pf.Feed()
    start(sc, items)
    thresholds(sc, a, ALWAYS_HIGH)
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.quote(b, rng)])])
    sc.wait_records()
    sc.idle(1000)
    sc.comment("double-bit error in the buffer entry that a retires into")
    inject(sc, regs.ARR_SCB)
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.quote(b, rng)])])
    sc.wait_records()
    check_disarmed(sc, "the packet")
    sc.check_state(a.symbol, "row of a after the drain")
    sc.send([feed.frame(0, [pf.quote(a, rng)])])
    sc.send([feed.frame(0, [pf.snapshot(a, rng), pf.quote(a, rng)])])
    sc.wait_records()
    sc.idle(1000)
    sc.comment("single-bit error in the entry that c retires into")
    inject(sc, regs.ARR_SCB, double=False, bit_a=4)
    sc.send([feed.frame(0, [pf.quote(c, rng), pf.quote(a, rng)])])
    finish(sc, items)


@test
def test_err_eval_queue(sc):
    rng = random.Random(307)
    items = same_partition(sc, 2)
    a, b = items
    feed = pf.Feed()
    start(sc, items)
    thresholds(sc, a, ALWAYS_HIGH)
    sc.send([feed.frame(0, [pf.quote(a, rng)])])
    sc.wait_records()
    # The flip takes the next request written, so each arming waits for IDLE, and so
    # does the read of ARM, because a suppressed evaluation leaves no record to wait for
    sc.set_enable(False)
    sc.comment("double-bit error in the next evaluation queue entry")
    inject(sc, regs.ARR_EVAL_QUEUE)
    sc.set_enable(True)
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.status(b, rng)])])
    sc.set_enable(False)
    check_disarmed(sc, "the evaluation")
    sc.set_enable(True)
    sc.send([feed.frame(0, [pf.quote(a, rng)])])
    sc.set_enable(False)
    sc.comment("single-bit error: the evaluation goes on")
    inject(sc, regs.ARR_EVAL_QUEUE, double=False, bit_a=2)
    sc.set_enable(True)
    sc.send([feed.frame(0, [pf.quote(a, rng)])])
    # the entry position depends on the queue pointers, which are not specified
    finish(sc, items, masks={regs.F_ECC_UNCORRECTED: (CODE_ARRAY, FULL),
                             regs.F_ECC_CORRECTED: (CODE_ARRAY, FULL)})


def bad_slot(sc, slot, image, word, leaf):
    """Loads image with a single-bit error in word, which the verify walk corrects and
    writes back with an armed double-bit error, so the slot verifies with one
    uncorrectable word."""
    array = regs.ARR_LEAF if leaf else regs.ARR_NODE
    sc.load_model(slot, image, inject={word: regs.encode_inject(array, 5, 0, False)})
    inject(sc, array, bit_a=9, bit_b=30)
    sc.verify(True)


def leftmost_tree(image, tree):
    """Tree whose path always ends at leaf 0: feature 15 is always missing."""
    node = 0
    for _ in range(6):
        image.threshold[tree][node] = fp.from_float(1.0)
        image.ctrl[tree][node] = 15
        node = 2 * node + 1
    image.leaf[tree][0] = fp.from_float(0.0625)
    image.leaf[tree][1] = fp.from_float(-0.5)
    image.touch()
    return image


@test
def test_err_node(sc):
    rng = random.Random(308)
    items = same_partition(sc, 2)
    a, b = items
    feed = pf.Feed()
    sc.write(regs.SCRUB_INTERVAL, 0)
    sc.write(regs.IRQ_ENABLE, IRQ_ERRORS)
    sc.wait_init()
    pf.configure(sc, items)
    thresholds(sc, a, ALWAYS_HIGH)
    sc.comment("root of tree 5 in slot 1 uncorrectable after the verify walk")
    bad_slot(sc, 1, pf.model_image(31), (5, 0, False), False)
    sc.activate()
    sc.set_enable(True)
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.status(b, rng)])])
    sc.wait_records()
    sc.send([feed.frame(0, [pf.quote(a, rng)])])
    sc.wait_records()
    sc.read(regs.MODEL_STATUS, "MODEL_STATUS after the node error",
            mask=regs.MST_RETIRED | regs.MST_VERIFIED1 | regs.MST_ACTIVE_SLOT)
    check_ecc(sc, "node")
    check_irq(sc, "node")
    drain_faults(sc, "node")
    sc.write(regs.IRQ_STATUS, regs.IRQ_RETIRED)

    sc.comment("leaf 0 of tree 9 in slot 0 uncorrectable, and an activation pending")
    sc.set_enable(False)
    bad_slot(sc, 0, leftmost_tree(pf.model_image(32), 9), (9, 1, True), True)
    sc.activate()
    sc.set_enable(True)
    sc.send([feed.frame(0, [pf.status(b, rng)])])
    sc.wait_records()
    sc.set_enable(False)
    sc.load_model(1, pf.model_image(33))
    sc.verify(True)
    sc.set_enable(True)
    frame = feed.frame(0, [pf.status(b, rng), pf.quote(a, rng)])
    batch = sc.send([frame], wait=False)
    sc.wait_beat(frame, 1)
    sc.activate()
    sc.wait_sent(batch)
    sc.wait_records()
    sc.idle(300)
    sc.read(regs.MODEL_STATUS, "MODEL_STATUS after the leaf error with a pending swap",
            mask=regs.MST_RETIRED | regs.MST_VERIFIED0 | regs.MST_ACTIVE_SLOT
            | regs.MST_ACTIVATE_PENDING)
    sc.send([feed.frame(0, [pf.quote(a, rng)])])
    sc.wait_records()
    sc.read(regs.MODEL_STATUS, "MODEL_STATUS after the swap",
            mask=regs.MST_RETIRED | regs.MST_VERIFIED1 | regs.MST_ACTIVE_SLOT
            | regs.MST_ACTIVATE_PENDING)
    finish(sc, items)


def model_read(sc, slot, tree, index, leaf, label, compare=True):
    """MODEL_CMD READ of one node or leaf, then its data and READ_UE."""
    sc.write(regs.MODEL_ADDR, regs.encode_model_addr(slot, tree, index, leaf))
    response = sc.model_command(regs.MCMD_READ)
    if response != regs.OKAY:
        return
    sc.read(regs.MODEL_STATUS, f"{label} READ_UE", mask=regs.MST_READ_UE)
    if compare and not sc.engine.read_ue:
        sc.read(regs.MODEL_DATA0, f"{label} MODEL_DATA0")
        if not leaf:
            sc.read(regs.MODEL_DATA1, f"{label} MODEL_DATA1")


@test
def test_model_read(sc):
    rng = random.Random(319)
    items = same_partition(sc, 2)
    a, b = items
    feed = pf.Feed()
    start(sc, items)
    thresholds(sc, a, ALWAYS_HIGH)
    sc.comment("READ of the active slot, idle and under traffic, and of the empty slot")
    for tree, index, leaf in [(0, 0, False), (0, 62, False), (1, 37, False), (0, 5, True),
                              (1, 63, True), (2, 0, True)]:
        model_read(sc, 1, tree, index, leaf, f"slot 1 tree {tree} index {index} leaf {leaf}")
    batch = sc.send([feed.frame(0, [pf.quote(a, rng), pf.quote(b, rng), pf.quote(a, rng)])
                     for _ in range(4)], wait=False)
    for tree, index, leaf in [(0, 30, False), (1, 12, True), (0, 61, True)]:
        model_read(sc, 1, tree, index, leaf, f"slot 1 under traffic tree {tree} index {index}")
    sc.wait_sent(batch)
    model_read(sc, 0, 0, 0, False, "empty slot 0 node 0")
    model_read(sc, 0, 127, 63, True, "empty slot 0 leaf 63")
    sc.comment("node index 63 is refused for READ and WRITE, and the active slot for WRITE")
    sc.write(regs.MODEL_ADDR, regs.encode_model_addr(0, 3, 63, False))
    sc.model_command(regs.MCMD_READ)
    sc.model_command(regs.MCMD_WRITE)
    sc.write(regs.MODEL_ADDR, regs.encode_model_addr(1, 3, 4, False))
    sc.model_command(regs.MCMD_WRITE)
    sc.wait_records()

    sc.comment("a READ that finds an uncorrectable word in the active slot retires it")
    sc.set_enable(False)
    bad_slot(sc, 0, pf.model_image(35), (4, 2, False), False)
    sc.activate()
    sc.comment("the swap takes place at a dropped frame, so no evaluation reads the word")
    sc.send([feed.frame(0, [pf.quote(a, rng)], advance=False)])
    sc.idle(100)
    model_read(sc, 0, 4, 2, False, "uncorrectable node of the active slot")
    sc.read(regs.MODEL_STATUS, "MODEL_STATUS after the retiring READ",
            mask=regs.MST_VERIFIED0 | regs.MST_RETIRED | regs.MST_ACTIVE_SLOT | regs.MST_READ_UE)
    sc.set_enable(True)
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.quote(b, rng)])])
    sc.wait_records()
    sc.set_enable(False)
    check_ecc(sc, "active slot")
    check_irq(sc, "active slot")
    drain_faults(sc, "active slot")
    sc.write(regs.IRQ_STATUS, regs.IRQ_RETIRED)
    sc.comment("a verified slot restores service")
    sc.verify(True)
    sc.activate()
    sc.set_enable(True)
    sc.send([feed.frame(0, [pf.quote(a, rng)])])

    sc.comment("uncorrectable and correctable words written into the inactive slot")
    inject(sc, regs.ARR_NODE, bit_a=2, bit_b=40)
    sc.write(regs.MODEL_ADDR, regs.encode_model_addr(0, 7, 9, False))
    sc.write(regs.MODEL_DATA0, fp.from_float(1.5))
    sc.write(regs.MODEL_DATA1, 0x10A)
    sc.model_command(regs.MCMD_WRITE)
    inject(sc, regs.ARR_LEAF, double=False, bit_a=12)
    sc.write(regs.MODEL_ADDR, regs.encode_model_addr(0, 7, 40, True))
    sc.write(regs.MODEL_DATA0, fp.from_float(-0.25))
    sc.model_command(regs.MCMD_WRITE)
    check_disarmed(sc, "the leaf write")
    model_read(sc, 0, 7, 9, False, "uncorrectable node")
    model_read(sc, 0, 7, 10, False, "its sibling in the same word")
    model_read(sc, 0, 7, 11, False, "the next word")
    model_read(sc, 0, 7, 40, True, "correctable leaf")
    model_read(sc, 0, 7, 40, True, "the leaf after its write-back")
    sc.read(regs.MODEL_STATUS, "MODEL_STATUS after the reads",
            mask=regs.MST_VERIFIED0 | regs.MST_RETIRED | regs.MST_READ_UE)
    check_ecc(sc, "inactive slot")
    check_irq(sc, "inactive slot")
    drain_faults(sc, "inactive slot")

    finish(sc, items)


@test
def test_err_model_write(sc):
    """MODEL_CMD WRITE of one node or leaf into a pair word that holds an uncorrectable
    error: the sibling is stored empty, the error is counted and queued, and the word then
    reads clean."""
    rng = random.Random(320)
    items = same_partition(sc, 2)
    a, b = items
    feed = pf.Feed()
    start(sc, items)
    thresholds(sc, a, ALWAYS_HIGH)
    sc.comment("the first frame swaps to slot 1, so slot 0 is inactive")
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.quote(b, rng)])])
    sc.set_enable(False)
    # the error sits in the second node or leaf of its word, so that no write of the
    # model load reads the word after the flip
    cases = [
        ((6, 10, False), 9, fp.from_float(-0.75), 0x105, "node 9 beside uncorrectable node 10"),
        ((9, 41, True), 40, fp.from_float(0.375), 0, "leaf 40 beside uncorrectable leaf 41"),
    ]
    for k, ((tree, bad, leaf), index, value, ctrl, label) in enumerate(cases):
        sc.comment(f"{label} of tree {tree} in slot 0, verified with the error")
        image = pf.model_image(36) if k == 0 else sc.engine.slots[0].image.copy()
        # the word that takes the error holds a value, so that its loss shows
        if leaf:
            image.leaf[tree][bad] = fp.from_float(-1.25)
        else:
            image.threshold[tree][bad] = fp.from_float(3.5)
            image.ctrl[tree][bad] = 0x10C
            image.touch()
        bad_slot(sc, 0, image, (tree, bad, leaf), leaf)
        sc.read(regs.MODEL_STATUS, f"MODEL_STATUS before the write of {label}",
                mask=regs.MST_VERIFIED0 | regs.MST_ACTIVE_SLOT)
        check_ecc(sc, f"before the write of {label}")
        drain_faults(sc, f"before the write of {label}")
        sc.comment(f"WRITE of {label}")
        sc.write(regs.MODEL_ADDR, regs.encode_model_addr(0, tree, index, leaf))
        sc.write(regs.MODEL_DATA0, value)
        if not leaf:
            sc.write(regs.MODEL_DATA1, ctrl)
        sc.model_command(regs.MCMD_WRITE)
        sc.read(regs.MODEL_STATUS, f"MODEL_STATUS after the write of {label}",
                mask=regs.MST_VERIFIED0 | regs.MST_ACTIVE_SLOT)
        sc.idle(50)
        check_ecc(sc, f"after the write of {label}")
        check_irq(sc, f"after the write of {label}")
        drain_faults(sc, f"after the write of {label}")
        model_read(sc, 0, tree, bad, leaf, f"sibling stored empty beside {label}")
        model_read(sc, 0, tree, index, leaf, f"{label} as written")
        check_ecc(sc, f"after the reads of {label}")
    sc.comment("slot 0 verifies with the empty siblings and scores with them")
    sc.verify(True)
    sc.activate()
    sc.set_enable(True)
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.quote(b, rng), pf.quote(a, rng)])])
    sc.send([feed.frame(0, [pf.quote(a, rng)])])
    finish(sc, items)


@test
def test_err_pending_slot_error(sc):
    """Slot 0 verifies with one uncorrectable leaf word and its activation is made
    pending. A READ of the word then clears VERIFIED0, so the swap is refused at the next
    frame start and that frame scores with slot 1. A verify walk over the word fails, an
    ACTIVATE of the slot is refused, and a READ of the word right after the next VERIFY
    ends that walk before it reaches the word, so the word is counted once. A rewrite of
    the word then lets the slot verify and take over."""
    rng = random.Random(229)
    items = same_partition(sc, 2)
    a, b = items
    feed = pf.Feed()
    start(sc, items)
    thresholds(sc, a, ALWAYS_HIGH)
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.quote(b, rng)])])
    sc.wait_records()
    status_bits = (regs.MST_ACTIVE_SLOT | regs.MST_VERIFIED0 | regs.MST_VERIFIED1
                   | regs.MST_ACTIVATE_PENDING | regs.MST_ACTIVATE_REFUSED | regs.MST_READ_UE)
    sc.comment("slot 0 verified with leaf 8 of tree 3 uncorrectable, then ACTIVATE")
    image = leftmost_tree(pf.model_image(37), 3)
    image.leaf[3][8] = fp.from_float(0.75)
    bad_slot(sc, 0, image, (3, 8, True), True)
    sc.activate()
    sc.comment("a READ of the word while the activation waits for a frame start")
    model_read(sc, 0, 3, 8, True, "uncorrectable leaf of the pending slot")
    sc.read(regs.MODEL_STATUS, "MODEL_STATUS after the READ", mask=status_bits)
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.quote(b, rng), pf.quote(a, rng)])])
    sc.wait_records()
    sc.read(regs.MODEL_STATUS, "MODEL_STATUS after the refused swap", mask=status_bits)
    check_ecc(sc, "pending slot")
    drain_faults(sc, "pending slot")

    sc.comment("a verify walk over the word fails, and ACTIVATE is refused")
    sc.verify(False)
    sc.activate()
    check_ecc(sc, "walk")
    drain_faults(sc, "walk")

    sc.comment("a READ of the word ends the next walk, which has not reached tree 3")
    sc.verify(False, wait=False)
    model_read(sc, 0, 3, 8, True, "uncorrectable leaf during the walk")
    sc.verify_wait(False)
    sc.read(regs.MODEL_STATUS, "MODEL_STATUS after the READ during the walk", mask=status_bits)
    sc.activate()
    check_ecc(sc, "READ during the walk")
    drain_faults(sc, "READ during the walk")

    sc.comment("the rewritten word verifies and the slot takes over at the next frame")
    sc.write(regs.MODEL_ADDR, regs.encode_model_addr(0, 3, 8, True))
    sc.write(regs.MODEL_DATA0, fp.from_float(0.75))
    sc.model_command(regs.MCMD_WRITE)
    sc.verify(True)
    sc.activate()
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.quote(b, rng)])])
    sc.wait_records()
    sc.read(regs.MODEL_STATUS, "MODEL_STATUS after the swap", mask=status_bits)
    finish(sc, items)


def split_tree(image, tree, low, high):
    """Tree whose root sends symbol low left and symbol high right (feature 14 copies
    the symbol field). Feature 15 is always missing, so the left side ends at leaf 0
    and the right side at leaf 63, and the two paths share only nodes 0 to 2."""
    image.threshold[tree][0] = fp.from_float((low + high) / 2)
    image.ctrl[tree][0] = 14
    left, right = 1, 2
    for _ in range(5):
        image.threshold[tree][left] = fp.from_float(1.0)
        image.ctrl[tree][left] = 15
        image.threshold[tree][right] = fp.from_float(1.0)
        image.ctrl[tree][right] = 15 | 1 << 8
        left, right = 2 * left + 1, 2 * right + 2
    image.leaf[tree][0] = fp.from_float(0.5)
    image.leaf[tree][63] = fp.from_float(-0.25)
    image.touch()
    return image


@test
def test_err_slot_word_after_swap(sc):
    """Slot 0 is active with one uncorrectable word on the path of instrument a only, in
    the last issue slot of tree 127. ACTIVATE of slot 1 is written in the middle of a
    packet that ends with three ticks of b and one of a, and the next frame follows at
    once. The tree array issues one evaluation every 128 / LANES cycles, so a's
    evaluation reaches the word well after that frame has made slot 0 inactive. It is
    suppressed and enters ECC_UNCORRECTED, and slot 0 loses VERIFIED but is not retired.
    The word is a leaf word, and then, after a rewrite of the leaf, a node word."""
    rng = random.Random(232)
    items = same_partition(sc, 2)
    a, b = items
    feed = pf.Feed()
    tree = 127
    start(sc, items)
    thresholds(sc, a, ALWAYS_HIGH)
    thresholds(sc, b, ALWAYS_HIGH)
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.quote(b, rng)])])
    sc.wait_records()
    status_bits = (regs.MST_ACTIVE_SLOT | regs.MST_VERIFIED0 | regs.MST_VERIFIED1
                   | regs.MST_RETIRED | regs.MST_ACTIVATE_PENDING | regs.MST_ACTIVATE_REFUSED)
    image = split_tree(pf.model_image(38), tree, a.symbol, b.symbol)

    def swap_under_evaluation(word, leaf, label):
        sc.comment(f"{label} of tree {tree} uncorrectable in slot 0, which b alone uses")
        sc.set_enable(False)
        bad_slot(sc, 0, image, (tree, word, leaf), leaf)
        sc.activate()
        sc.set_enable(True)
        sc.send([feed.frame(0, [pf.tick(b, rng)])])
        sc.wait_records()
        sc.read(regs.MODEL_STATUS, f"MODEL_STATUS with slot 0 active, {label}",
                mask=status_bits)
        check_ecc(sc, f"slot 0 active, {label}")
        drain_faults(sc, f"slot 0 active, {label}")

        sc.comment("ACTIVATE of slot 1 in mid-packet, the next frame at once")
        sc.idle(2000)
        messages = [pf.status(b, rng) for _ in range(12)]
        messages += [pf.tick(b, rng) for _ in range(3)] + [pf.tick(a, rng)]
        packet = feed.frame(0, messages)
        packet.reads_after_swap = {15}
        sc.write_in_packet(packet, 6, regs.MODEL_CMD, regs.MCMD_ACTIVATE)
        sc.spacing = False
        batch = sc.send([packet, feed.frame(0, [pf.status(b, rng)])], wait=False)
        sc.spacing = True
        sc.wait_beat(packet, 11)
        sc.issue_in_packet(packet, 6)
        sc.wait_sent(batch)
        sc.wait_records()
        sc.idle(500)
        sc.read(regs.MODEL_STATUS, f"MODEL_STATUS after the swap, {label}", mask=status_bits)
        check_ecc(sc, f"after the swap, {label}")
        check_irq(sc, f"after the swap, {label}")
        drain_faults(sc, f"after the swap, {label}")

        sc.comment("REVERT to slot 0 is refused, and a scores with slot 1")
        sc.model_command(regs.MCMD_REVERT)
        sc.read(regs.MODEL_STATUS, f"MODEL_STATUS after REVERT, {label}", mask=status_bits)
        sc.send([feed.frame(0, [pf.tick(a, rng), pf.tick(b, rng)])])
        sc.wait_records()

    swap_under_evaluation(0, True, "leaf 0")

    sc.comment("leaf 0 rewritten, which reads its uncorrectable word first")
    sc.write(regs.MODEL_ADDR, regs.encode_model_addr(0, tree, 0, True))
    sc.write(regs.MODEL_DATA0, image.leaf[tree][0])
    sc.model_command(regs.MCMD_WRITE)
    check_ecc(sc, "leaf rewrite")
    drain_faults(sc, "leaf rewrite")
    swap_under_evaluation(31, False, "node 31")
    finish(sc, items)


@test
def test_err_threshold(sc):
    rng = random.Random(309)
    items = same_partition(sc, 2)
    a, b = items
    feed = pf.Feed()
    start(sc, items)
    thresholds(sc, b, ALWAYS_HIGH)
    sc.comment("double-bit error in the threshold pair of a")
    inject(sc, regs.ARR_THRESHOLD)
    thresholds(sc, a, ALWAYS_HIGH)
    check_disarmed(sc, "the threshold write")
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.quote(b, rng)])])
    sc.wait_records()
    sc.comment("the pair was rewritten as +inf and -inf")
    sc.write(regs.THR_INSTR, a.slot | 1 << 31)
    sc.read(regs.THR_READ_UPPER, "THR_READ_UPPER of a")
    sc.read(regs.THR_READ_LOWER, "THR_READ_LOWER of a")
    sc.send([feed.frame(0, [pf.quote(a, rng)])])
    check_ecc(sc, "threshold")
    check_irq(sc, "threshold")
    drain_faults(sc, "threshold")
    thresholds(sc, a, ALWAYS_HIGH)
    sc.send([feed.frame(0, [pf.quote(a, rng)])])
    finish(sc, items)


@test
def test_err_corrected_writeback(sc):
    rng = random.Random(310)
    items = same_partition(sc, 2)
    a, b = items
    feed = pf.Feed()
    start(sc, items)
    sc.comment("single-bit errors in the threshold pair of a and the state row of b")
    inject(sc, regs.ARR_THRESHOLD, double=False, bit_a=7)
    thresholds(sc, a, ALWAYS_HIGH)
    sc.send([feed.frame(0, [pf.quote(b, rng)])])
    sc.wait_records()
    inject(sc, regs.ARR_STATE, double=False, bit_a=1)
    sc.host_clear(b.symbol)
    sc.comment("the first reads correct and write back, the later ones find clean words")
    sc.send([feed.frame(0, [pf.quote(a, rng)])])
    sc.wait_records()
    sc.idle(200)
    sc.send([feed.frame(0, [pf.quote(b, rng)])])
    sc.wait_records()
    sc.idle(1000)
    sc.send([feed.frame(0, [pf.quote(b, rng), pf.quote(a, rng)])])
    sc.wait_records()
    sc.write(regs.THR_INSTR, a.slot | 1 << 31)
    sc.read(regs.THR_READ_UPPER, "THR_READ_UPPER of a")
    finish(sc, items)


@test
def test_err_inject_writeback(sc):
    rng = random.Random(321)
    items = same_partition(sc, 2)
    a = items[0]
    feed = pf.Feed()
    unused_type = 12
    field_word = 16 * unused_type + 3

    start(sc, items, enable=False)
    thresholds(sc, a, ALWAYS_HIGH)

    # Disarming is polled, because a write-back may land after the read response
    sc.comment("a host write takes the first FIELD flip and the write-back after the scrub "
               "read the second")
    inject(sc, regs.ARR_FIELD, double=False, bit_a=5)
    sc.write(regs.field_addr(unused_type, 3), 0)
    check_disarmed(sc, "the FIELD write")
    inject(sc, regs.ARR_FIELD, double=False, bit_a=11)
    sc.write(regs.SCRUB_INTERVAL, 64)
    sc.poll(regs.ECC_INJECT, 1, 0, 60000, "ECC_INJECT.ARM cleared by the FIELD scrub write-back")
    # A FIELD pass takes 16,384 cycles, so the scrub stops long before it returns
    sc.write(regs.SCRUB_INTERVAL, 0)
    sc.engine.scrub_read(regs.ARR_FIELD, field_word, field_word)
    sc.read(regs.field_addr(unused_type, 3), "FIELD word corrected by a host read")
    sc.read(regs.field_addr(unused_type, 3), "FIELD word clean")
    check_ecc(sc, "FIELD scrub write-back")
    drain_faults(sc, "FIELD scrub write-back")

    sc.comment("a host write takes the first TYPE flip and the write-back of a host read "
               "the second")
    inject(sc, regs.ARR_TYPE, double=False, bit_a=4)
    sc.write(regs.type_addr(unused_type), 0)
    check_disarmed(sc, "the TYPE write")
    inject(sc, regs.ARR_TYPE, double=False, bit_a=9)
    sc.read(regs.type_addr(unused_type), "TYPE word corrected by the first read")
    sc.poll(regs.ECC_INJECT, 1, 0, 2000, "ECC_INJECT.ARM cleared by the TYPE write-back")
    sc.read(regs.type_addr(unused_type), "TYPE word corrected by the second read")
    sc.read(regs.type_addr(unused_type), "TYPE word clean")
    check_ecc(sc, "TYPE write-back")
    drain_faults(sc, "TYPE write-back")

    sc.set_enable(True)
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.quote(items[1], rng)])])
    finish(sc, items)


@test
def test_err_update_corrected(sc):
    rng = random.Random(329)
    items = same_partition(sc, 2)
    a, b = items
    feed = pf.Feed()
    start(sc, items, enable=False)
    thresholds(sc, a, ALWAYS_HIGH)

    sc.comment("single-bit error in UPDATE_OP[quote][0], found by the next quote, whose "
               "write-back takes a second armed flip")
    inject(sc, regs.ARR_UPDATE, double=False, bit_a=0)
    sc.write(regs.update_addr(pf.T_QUOTE, 0), regs.encode_update0(pf.U["store"], 1))
    check_disarmed(sc, "the UPDATE write")
    inject(sc, regs.ARR_UPDATE, double=False, bit_a=5)
    sc.set_enable(True)
    sc.send([feed.frame(0, [pf.quote(a, rng)])])
    sc.wait_records()
    sc.poll(regs.ECC_INJECT, 1, 0, 2000, "ECC_INJECT.ARM cleared by the UPDATE write-back")
    sc.comment("the next quote corrects the word again, and the one after it finds it clean")
    sc.send([feed.frame(0, [pf.quote(a, rng)])])
    sc.wait_records()
    sc.send([feed.frame(0, [pf.quote(a, rng)])])
    sc.wait_records()
    check_ecc(sc, "UPDATE found by quotes")
    drain_faults(sc, "UPDATE found by quotes")

    sc.comment("single-bit error in UPDATE_COEF[quote][2], found by a host read")
    sc.set_enable(False)
    inject(sc, regs.ARR_UPDATE, double=False, bit_a=17)
    sc.write(regs.update_addr(pf.T_QUOTE, 2) + 4,
             regs.encode_update1(pf.ALPHA_QUARTER, pf.BETA_THREE_QUARTERS))
    check_disarmed(sc, "the UPDATE_COEF write")
    sc.read(regs.update_addr(pf.T_QUOTE, 2) + 4, "UPDATE_COEF corrected by a host read")
    sc.read(regs.update_addr(pf.T_QUOTE, 2) + 4, "UPDATE_COEF clean")
    check_ecc(sc, "UPDATE found by a host read")
    drain_faults(sc, "UPDATE found by a host read")

    sc.set_enable(True)
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.quote(b, rng)])])
    finish(sc, items)


@test
def test_err_map(sc):
    rng = random.Random(317)
    items = same_partition(sc, 2)
    a, b = items
    feed = pf.Feed()
    start(sc, items)
    thresholds(sc, a, ALWAYS_HIGH)
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.quote(b, rng)])])
    sc.wait_records()
    sc.idle(1000)
    sc.comment("double-bit error in the MAP word that the first message of a writes")
    inject(sc, regs.ARR_MAP)
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.quote(b, rng), pf.quote(a, rng)])])
    sc.wait_records()
    check_disarmed(sc, "the packet")
    sc.check_state(a.symbol, "poisoned version of a")
    sc.send([feed.frame(0, [pf.quote(a, rng)])])
    sc.comment("the same in a failing packet leaves the committed state")
    sc.send([feed.frame(0, [pf.snapshot(a, rng), pf.quote(a, rng)])])
    sc.wait_records()
    sc.idle(1000)
    inject(sc, regs.ARR_MAP)
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.quote(b, rng), pf.quote(a, rng)],
                        tuser=True, advance=False)])
    sc.wait_records()
    sc.check_state(a.symbol, "a after the failing packet")
    sc.idle(1000)
    sc.comment("single-bit error in the MAP word of b")
    inject(sc, regs.ARR_MAP, double=False, bit_a=2)
    sc.send([feed.frame(0, [pf.quote(b, rng), pf.quote(a, rng), pf.quote(b, rng)])])
    finish(sc, items)


@test
def test_err_map_first_lookup(sc):
    rng = random.Random(331)
    items = same_partition(sc, 3)
    a, b, c = items
    feed = pf.Feed()
    start(sc, items)
    thresholds(sc, a, ALWAYS_HIGH)
    thresholds(sc, b, ALWAYS_HIGH)
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.quote(b, rng), pf.quote(c, rng)])])
    sc.wait_records()
    sc.idle(1000)

    sc.comment("double-bit error in the MAP word that the only message of a writes, found "
               "by the first lookup of the next packet")
    inject(sc, regs.ARR_MAP)
    sc.send([feed.frame(0, [pf.quote(a, rng)])])
    sc.wait_records()
    check_disarmed(sc, "the allocation of a")
    sc.idle(1000)
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.quote(b, rng), pf.quote(a, rng)])])
    sc.wait_records()
    sc.check_state(a.symbol, "poisoned version of a")
    sc.send([feed.frame(0, [pf.snapshot(a, rng), pf.quote(a, rng)])])
    sc.wait_records()
    sc.idle(1000)

    sc.comment("single-bit error in the MAP word of b, corrected by the next first lookup, "
               "whose allocation replaces the write-back")
    inject(sc, regs.ARR_MAP, double=False, bit_a=2)
    sc.send([feed.frame(0, [pf.quote(b, rng)])])
    sc.wait_records()
    check_disarmed(sc, "the allocation of b")
    sc.idle(1000)
    sc.send([feed.frame(0, [pf.quote(b, rng), pf.quote(a, rng)])])
    sc.wait_records()
    sc.idle(1000)
    sc.send([feed.frame(0, [pf.quote(b, rng)])])
    sc.wait_records()
    check_ecc(sc, "packet lookups")
    drain_faults(sc, "packet lookups")

    sc.comment("single-bit error in the MAP word of c, found by a HOST_READ")
    inject(sc, regs.ARR_MAP, double=False, bit_a=1)
    sc.send([feed.frame(0, [pf.quote(c, rng)])])
    sc.wait_records()
    check_disarmed(sc, "the allocation of c")
    sc.check_state(c.symbol, "c after a corrected MAP word")
    sc.check_state(c.symbol, "c with a clean MAP word")

    sc.comment("double-bit error in the MAP word of c, found by a HOST_CLEAR")
    inject(sc, regs.ARR_MAP)
    sc.send([feed.frame(0, [pf.quote(c, rng)])])
    sc.wait_records()
    check_disarmed(sc, "the second allocation of c")
    sc.idle(1000)
    sc.host_clear(c.symbol)
    sc.check_state(c.symbol, "c after the clear")
    check_ecc(sc, "host lookups")
    drain_faults(sc, "host lookups")
    sc.send([feed.frame(0, [pf.quote(c, rng), pf.quote(a, rng)])])
    finish(sc, items)


def check_errors(sc, label):
    sc.check_counters(label)
    check_ecc(sc, label)
    check_irq(sc, label)
    drain_faults(sc, label)
    sc.write(regs.IRQ_STATUS, regs.IRQ_GAP)


@test
def test_err_state_row_programs(sc):
    rng = random.Random(332)
    items = same_partition(sc, 2)
    a, b = items
    feed = pf.Feed()
    program = pf.feature_program()
    start(sc, items)
    thresholds(sc, a, ALWAYS_HIGH)
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.quote(b, rng)])])
    words = [
        ("UPDATE_OP[quote][0] correctable", regs.ARR_UPDATE, False,
         regs.update_addr(pf.T_QUOTE, 0), regs.encode_update0(pf.U["store"], 1)),
        ("FEATURE[1] uncorrectable", regs.ARR_FEATURE, True,
         regs.feature_addr(1), regs.encode_feature(*program[1])),
    ]
    for label, array, double, addr, value in words:
        sc.set_enable(False)
        sc.comment(f"double-bit error in the state row of a, and {label}")
        inject(sc, regs.ARR_STATE)
        sc.host_clear(a.symbol)
        check_disarmed(sc, "the host clear")
        inject(sc, array, double=double, bit_a=0, bit_b=2)
        sc.write(addr, value)
        check_disarmed(sc, f"the write of array {array}")
        sc.set_enable(True)

        # a packet of one message, so that no later message can find the table word
        sc.comment("the message of a finds its row uncorrectable and still reads its programs")
        sc.send([feed.frame(0, [pf.quote(a, rng)])])
        sc.wait_records()
        sc.idle(500)
        sc.check_sequence([0])
        check_errors(sc, label)
        sc.check_state(a.symbol, "poisoned row of a")
        if double:
            sc.set_enable(False)
            sc.comment("the host rewrites the word")
            sc.write(addr, value)
            sc.set_enable(True)
        sc.send([feed.frame(0, [pf.snapshot(a, rng), pf.quote(a, rng), pf.quote(b, rng)])])
        sc.wait_records()
    finish(sc, items)


@test
def test_err_lost_version_programs(sc):
    rng = random.Random(333)
    items = same_partition(sc, 3)
    a, b, c = items
    feed = pf.Feed()
    program = pf.feature_program()
    start(sc, items)
    thresholds(sc, a, ALWAYS_HIGH)
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.quote(b, rng), pf.quote(c, rng)])])
    sc.wait_records()

    sc.comment("single-bit error in UPDATE_OP[trade][5], which only trade messages read")
    sc.set_enable(False)
    inject(sc, regs.ARR_UPDATE, double=False, bit_a=0)
    sc.write(regs.update_addr(pf.T_TRADE, 5), regs.encode_update0(pf.U["store"], 1))
    check_disarmed(sc, "the UPDATE write")
    sc.set_enable(True)
    sc.comment("double-bit error in the buffer entry of a, read by a trade two lookups later")
    inject(sc, regs.ARR_SCB)
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.quote(b, rng), pf.quote(c, rng),
                            pf.trade(a, rng)])])
    sc.wait_records()
    check_disarmed(sc, "the packet")
    sc.idle(1000)
    check_errors(sc, "buffer entry")
    sc.check_state(a.symbol, "a after its unreadable buffer entry")
    sc.send([feed.frame(0, [pf.snapshot(a, rng), pf.trade(a, rng)])])
    sc.wait_records()
    sc.idle(1000)

    sc.comment("double-bit error in the MAP word that the only message of a writes")
    inject(sc, regs.ARR_MAP)
    sc.send([feed.frame(0, [pf.quote(a, rng)])])
    sc.wait_records()
    check_disarmed(sc, "the allocation of a")
    sc.comment("single-bit error in FEATURE[1], read first by the message that finds the MAP "
               "word lost")
    sc.set_enable(False)
    inject(sc, regs.ARR_FEATURE, double=False, bit_a=0)
    sc.write(regs.feature_addr(1), regs.encode_feature(*program[1]))
    check_disarmed(sc, "the FEATURE write")
    sc.set_enable(True)
    sc.send([feed.frame(0, [pf.quote(a, rng)])])
    sc.wait_records()
    sc.idle(1000)
    check_errors(sc, "MAP word")
    sc.check_state(a.symbol, "poisoned version of a")
    sc.send([feed.frame(0, [pf.snapshot(a, rng), pf.quote(a, rng), pf.trade(b, rng)])])
    finish(sc, items)


@test
def test_err_drain_row_programs(sc):
    """The commit drain takes a double flip into the state row of a during line-rate
    traffic, and a's first message some packets later finds the row uncorrectable. That
    message still reads the UPDATE words of its type and the FEATURE words. First a
    correctable UPDATE word that only trades read is found and corrected by it. Then an
    uncorrectable FEATURE word and an uncorrectable UPDATE word, each found first by a
    message of another instrument, so that the message of a adds to ECC_UNCORRECTABLE of
    the program array and enters no fault of its own there."""
    rng = random.Random(339)
    items = same_partition(sc, 3)
    a, b, c = items
    feed = pf.Feed()
    program = pf.feature_program()
    start(sc, items)
    thresholds(sc, a, ALWAYS_HIGH)
    thresholds(sc, b, ALWAYS_HIGH)
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.quote(b, rng), pf.trade(c, rng)])])
    sc.wait_records()

    def table_word(label, array, double, addr, value):
        sc.set_enable(False)
        sc.comment(label)
        inject(sc, array, double=double, bit_a=0, bit_b=2)
        sc.write(addr, value)
        check_disarmed(sc, f"the write of array {array}")
        sc.set_enable(True)

    def rewrite(name, addr, value):
        sc.set_enable(False)
        sc.comment(f"the host rewrites {name}")
        sc.write(addr, value)
        sc.set_enable(True)

    def poison_by_drain(label):
        """a's quote modifies it, so the commit drain writes its row with the flip. Six
        packets of b and c follow before the next message of a. The idle cycles let the
        drain of the packet before end, so that it cannot take the flip."""
        sc.idle(500)
        sc.comment(f"{label}: double-bit error armed for the drain of a's quote")
        inject(sc, regs.ARR_STATE)
        frames = [feed.frame(0, [pf.quote(a, rng)])]
        for k in range(6):
            frames.append(feed.frame(0, [pf.quote(b, rng) if k % 2 else pf.tick(c, rng)]))
        return frames

    update_trade = regs.update_addr(pf.T_TRADE, 5)
    update_value = regs.encode_update0(pf.U["store"], 1)

    # correctable UPDATE word, found first by the message of a
    table_word("single-bit error in UPDATE_OP[trade][5], which only trades read",
               regs.ARR_UPDATE, False, update_trade, update_value)
    frames = poison_by_drain("correctable UPDATE word")
    frames.append(feed.frame(0, [pf.quote(b, rng), pf.trade(a, rng), pf.quote(a, rng),
                                 pf.snapshot(a, rng), pf.quote(a, rng)]))
    sc.send(frames)
    check_disarmed(sc, "the drain")
    sc.wait_records()
    sc.idle(1000)
    sc.check_sequence([0])
    check_errors(sc, "correctable UPDATE word")
    sc.check_state(a.symbol, "a refreshed by the snapshot")

    # uncorrectable program words, found first by messages of b and c
    cases = [
        ("FEATURE[1]", regs.ARR_FEATURE, regs.feature_addr(1),
         regs.encode_feature(*program[1]),
         [pf.quote(b, rng), pf.tick(c, rng), pf.trade(a, rng), pf.quote(b, rng)]),
        ("UPDATE_OP[trade][5]", regs.ARR_UPDATE, update_trade, update_value,
         [pf.trade(c, rng), pf.quote(b, rng), pf.trade(a, rng), pf.quote(a, rng)]),
    ]
    for name, array, addr, value, messages in cases:
        label = f"uncorrectable {name}"
        sc.send(poison_by_drain(label))
        check_disarmed(sc, "the drain")
        sc.wait_records()
        table_word(f"double-bit error in {name}", array, True, addr, value)
        sc.comment("every packet aborts and declares a gap, and the message of a counts "
                   "its read of the corrupt word")
        sc.send([feed.frame(0, messages), feed.frame(0, [pf.quote(b, rng)])])
        sc.wait_records()
        sc.idle(1000)
        sc.check_sequence([0])
        check_errors(sc, label)
        sc.check_state(a.symbol, f"poisoned row of a, {label}")
        rewrite(name, addr, value)
        sc.send([feed.frame(0, [pf.snapshot(a, rng), pf.quote(a, rng), pf.trade(b, rng)])])
        sc.wait_records()
    finish(sc, items)


# -----------------------------------------------------------------------------
# Output FIFO and fault queue
# -----------------------------------------------------------------------------


@test
def test_err_out_fifo(sc):
    rng = random.Random(311)
    items = same_partition(sc, 2)
    a, b = items
    feed = pf.Feed()
    start(sc, items)
    thresholds(sc, a, ALWAYS_HIGH)
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.quote(b, rng), pf.quote(a, rng)])])
    sc.wait_records()
    sc.comment("double-bit error in reserved bits of the next record: sent as read")
    inject(sc, regs.ARR_OUT_FIFO, bit_a=24, bit_b=25)
    sc.send([feed.frame(0, [pf.quote(a, rng)])])
    sc.wait_records()
    check_disarmed(sc, "the record")
    sc.comment("single-bit error: the record is corrected")
    inject(sc, regs.ARR_OUT_FIFO, double=False, bit_a=26)
    sc.send([feed.frame(0, [pf.quote(b, rng), pf.quote(a, rng)])])
    finish(sc, items)


@test
def test_err_fault_queue(sc):
    rng = random.Random(312)
    items = same_partition(sc, 1)
    a = items[0]
    feed = pf.Feed()
    start(sc, items)
    sc.comment("double-bit error in the next fault entry, a FORMAT fault")
    inject(sc, regs.ARR_FAULT_QUEUE)
    sc.send([feed.frame(0, [pf.status(a, rng)], trailer=bytes(4), advance=False)])
    sc.idle(200)
    check_disarmed(sc, "the fault")
    drain_faults(sc, "corrupt entry")
    check_ecc(sc, "fault queue")
    sc.send([feed.frame(0, [pf.status(a, rng)], trailer=bytes(4), advance=False)])
    finish(sc, items)


@test
def test_err_fault_queue_corrected(sc):
    rng = random.Random(330)
    items = same_partition(sc, 1)
    a = items[0]
    feed = pf.Feed()
    start(sc, items)
    for bit, label in ((35, "a data bit"), (66, "a check bit")):
        sc.comment(f"single-bit error in {label} of the next fault entry, a FORMAT fault")
        inject(sc, regs.ARR_FAULT_QUEUE, double=False, bit_a=bit)
        sc.send([feed.frame(0, [pf.status(a, rng)], trailer=bytes(4), advance=False)])
        sc.idle(200)
        check_disarmed(sc, "the fault")
        drain_faults(sc, f"entry with {label}")
        check_ecc(sc, f"fault queue {label}")
        drain_faults(sc, f"fault of {label}")
    sc.send([feed.frame(0, [pf.status(a, rng)], trailer=bytes(4), advance=False)])
    finish(sc, items)


@test
def test_err_overflow(sc):
    rng = random.Random(313)
    items = same_partition(sc, 1)
    a = items[0]
    feed = pf.Feed()
    start(sc, items)
    sc.comment("70 packets with a format error each queue a FORMAT fault")
    sc.send([feed.frame(0, [pf.status(a, rng)], trailer=bytes(4), advance=False)
             for _ in range(70)])
    sc.idle(200)
    sc.read(regs.FAULT_FLAGS, "FAULT_FLAGS with a full queue")
    check_irq(sc, "full queue")
    sc.write(regs.FAULT_FLAGS, 1)
    sc.write(regs.IRQ_STATUS, regs.IRQ_OVERFLOW | regs.IRQ_FAULT)
    sc.read(regs.FAULT_FLAGS, "FAULT_FLAGS after the clear")
    check_irq(sc, "full queue after the clear")
    drain_faults(sc, "full queue")
    check_irq(sc, "empty queue")
    sc.comment("the queue takes faults again")
    sc.send([feed.frame(0, [pf.status(a, rng)], trailer=bytes(4), advance=False),
             feed.frame(0, [pf.status(a, rng)])])
    finish(sc, items)


@test
def test_err_burst(sc):
    """Faults of one source in consecutive cycles enter an almost empty queue."""
    rng = random.Random(314)
    items = same_partition(sc, 2)
    a, b = items
    feed = pf.Feed()
    sc.write(regs.SCRUB_INTERVAL, 0)
    sc.write(regs.IRQ_ENABLE, IRQ_ERRORS)
    sc.wait_init()
    pf.configure(sc, items)
    thresholds(sc, a, ALWAYS_HIGH)
    sc.comment("one FORMAT fault, then single-bit errors in six consecutive words of tree 0")
    sc.set_enable(True)
    sc.send([feed.frame(0, [pf.status(a, rng)], trailer=bytes(4), advance=False)])
    sc.set_enable(False)
    single = regs.encode_inject(regs.ARR_NODE, 3, 0, False)
    # the second node of a pair takes the flip, so that no later write reaches the word
    words = {(0, node, False): single for node in (0, 2, 4, 6, 8, 10)}
    words[(0, 1, True)] = regs.encode_inject(regs.ARR_LEAF, 3, 0, False)
    sc.load_model(1, pf.model_image(34), inject=words)
    sc.verify(True)
    sc.activate()
    sc.set_enable(True)
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.quote(b, rng)])])
    sc.wait_records()
    sc.read(regs.FAULT_FLAGS, "FAULT_FLAGS after the walk")
    finish(sc, items)


# -----------------------------------------------------------------------------
# Several events in one cycle
# -----------------------------------------------------------------------------


@test
def test_err_same_cycle(sc):
    rng = random.Random(315)
    items = same_partition(sc, 2)
    a, b = items
    feed = pf.Feed()
    start(sc, items, enable=False)
    thresholds(sc, a, ALWAYS_HIGH)
    program = pf.feature_program()
    sc.comment("single-bit errors in three fields of the quote type")
    for f in (3, 1, 2):
        offset, size, kind, big_endian, frac = pf.FIELDS[pf.T_QUOTE][f]
        inject(sc, regs.ARR_FIELD, double=False, bit_a=f)
        sc.write(regs.field_addr(pf.T_QUOTE, f),
                 regs.encode_field(1, offset, size == 8, kind, big_endian, frac))
    sc.comment("single-bit errors in feature words 40 and 41, a double-bit one in 42")
    for j, double in ((41, False), (42, True), (40, False)):
        inject(sc, regs.ARR_FEATURE, double=double, bit_a=1, bit_b=4)
        sc.write(regs.feature_addr(j), regs.encode_feature(*program[j]))
    sc.set_enable(True)
    sc.send([feed.frame(0, [pf.quote(a, rng)])])
    sc.idle(500)
    check_ecc(sc, "one message")
    drain_faults(sc, "one message")
    sc.set_enable(False)
    sc.write(regs.feature_addr(42), regs.encode_feature(*program[42]))
    sc.set_enable(True)
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.quote(b, rng)])])
    finish(sc, items)


# -----------------------------------------------------------------------------
# Speculative context buffer
# -----------------------------------------------------------------------------


@test
def test_scb_full_ring(sc):
    """Packets naming 91 instruments each, back to back, fill the buffer ring while the
    previous packet's entries drain."""
    rng = random.Random(316)
    count = 182
    items = [pf.Instrument(3000 + k, (7 * k + 3) % sc.instruments, 0) for k in range(count)]
    feed = pf.Feed()
    sc.write(regs.IRQ_ENABLE, IRQ_ERRORS)
    pf.bring_up(sc, items[:2])
    for item in items[2:]:
        pf.map_symbol(sc, item.symbol, item.slot, 0)
    thresholds(sc, items[0], ALWAYS_HIGH)
    thresholds(sc, items[91], ALWAYS_HIGH)
    frames = []
    for k in range(6):
        group = items[91 * (k % 2):91 * (k % 2) + 91]
        order = group[:] if k < 2 else rng.sample(group, len(group))
        frames.append(feed.frame(0, [pf.status(item, rng) for item in order],
                                 tuser=(k == 3), advance=(k != 3)))
    sc.send(frames)
    sc.comment("scores read the state that the full packets left")
    sc.send([feed.frame(0, [pf.quote(items[0], rng), pf.trade(items[91], rng),
                            pf.quote(items[45], rng)])])
    sc.wait_records()
    sc.set_enable(False)
    sc.check_counters()
    sc.check_sequence([0])
    for item in items[0:182:13] + [items[45], items[91]]:
        sc.check_state(item.symbol, f"state of symbol {item.symbol}", settle=0)
    sc.finish()
