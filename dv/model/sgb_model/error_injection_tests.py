# =============================================================================
# error_injection_tests.py : fault queue limits and injected table errors
# =============================================================================

import random

from . import profile as pf
from . import regs
from .error_tests import (CODE_ARRAY, FULL, check_disarmed, check_ecc, check_irq, drain_faults,
                          finish, inject, start)
from .end_stall_tests import BUFFER_MASKS
from .engine import ModelImage
from .frames import build_frame, packet_payload
from .scenario import SINK_READY, SINK_STALLED
from .tests import ALWAYS_HIGH, NEVER, same_partition, test, thresholds

# -----------------------------------------------------------------------------
# Shared steps
# -----------------------------------------------------------------------------


def format_packets(sc, feed, item, rng, count):
    """Packets of one status message with bytes left after it, each queueing a FORMAT
    fault from the framer alone."""
    sc.send([feed.frame(0, [pf.status(item, rng)], trailer=bytes(4), advance=False)
             for _ in range(count)])
    sc.idle(300)


def remove_entries(sc, count, label):
    """Oldest entries read in queue order, FAULT_HI removing each."""
    for k in range(count):
        sc.read(regs.FAULT_LO, f"{label} entry {k} FAULT_LO")
        sc.read(regs.FAULT_HI, f"{label} entry {k} FAULT_HI")


def queue_state(sc, label):
    sc.read(regs.FAULT_COUNT, f"{label} FAULT_COUNT")
    sc.read(regs.FAULT_FLAGS, f"{label} FAULT_FLAGS")
    sc.read(regs.ECC_INJECT, f"{label} ECC_INJECT")
    check_irq(sc, label)


def clear_overflow(sc):
    sc.write(regs.FAULT_FLAGS, 1)
    sc.write(regs.IRQ_STATUS, regs.IRQ_OVERFLOW)


def field_word(field):
    offset, size, kind, big_endian, frac = field
    return offset, size == 8, kind, big_endian, frac


# -----------------------------------------------------------------------------
# Fault queue at its limit
# -----------------------------------------------------------------------------


@test
def test_inj_fault_queue_full_flip(sc):
    """FAULT_QUEUE flips meet a full queue. A dropped fault is never written, so an
    arming made while the queue is full must wait for the next fault that is taken, and
    the position in INDEX counts taken faults only."""
    rng = random.Random(380)
    items = same_partition(sc, 1)
    a = items[0]
    feed = pf.Feed()
    start(sc, items)

    sc.comment("reads of an empty queue remove nothing")
    for k in range(3):
        sc.read(regs.FAULT_HI, f"empty queue FAULT_HI {k}")
    queue_state(sc, "empty queue after the reads")

    sc.comment("68 FORMAT faults: 64 held, 4 dropped")
    format_packets(sc, feed, a, rng, 68)
    queue_state(sc, "queue full")

    sc.comment("a flip armed at the full queue survives a dropped fault")
    inject(sc, regs.ARR_FAULT_QUEUE, double=False, bit_a=40)
    format_packets(sc, feed, a, rng, 1)
    queue_state(sc, "dropped fault with a flip armed")
    sc.write(regs.ECC_INJECT, regs.encode_inject(regs.ARR_FAULT_QUEUE, 40, 0, False) & ~1)
    sc.read(regs.ECC_INJECT, "ECC_INJECT written with ARM 0")
    clear_overflow(sc)

    sc.comment("five removed, four taken, then the flipped entry at position 68")
    remove_entries(sc, 5, "first five")
    format_packets(sc, feed, a, rng, 4)
    inject(sc, regs.ARR_FAULT_QUEUE, double=False, bit_a=40)
    format_packets(sc, feed, a, rng, 1)
    check_disarmed(sc, "the taken fault")
    queue_state(sc, "flipped entry newest")

    sc.comment("the flipped entry becomes the oldest of a full queue")
    remove_entries(sc, 63, "older entries")
    format_packets(sc, feed, a, rng, 63)
    queue_state(sc, "flipped entry oldest")

    sc.comment("its ECC_CORRECTED fault takes the place that its removal freed")
    remove_entries(sc, 1, "corrected entry")
    sc.idle(50)
    queue_state(sc, "after the corrected entry")
    check_ecc(sc, "corrected entry")
    format_packets(sc, feed, a, rng, 1)
    queue_state(sc, "one more fault")
    clear_overflow(sc)
    remove_entries(sc, 64, "full queue")
    queue_state(sc, "empty queue")

    sc.comment("a double flip in the oldest entry of a full queue is counted only")
    inject(sc, regs.ARR_FAULT_QUEUE, bit_a=33, bit_b=34)
    format_packets(sc, feed, a, rng, 64)
    check_disarmed(sc, "the first fault")
    remove_entries(sc, 1, "uncorrectable entry")
    sc.idle(50)
    queue_state(sc, "after the uncorrectable entry")
    check_ecc(sc, "uncorrectable entry")
    format_packets(sc, feed, a, rng, 1)
    queue_state(sc, "refilled")

    sc.comment("a corrected last entry keeps FAULT set while its fault is on its way")
    remove_entries(sc, 64, "refilled queue")
    inject(sc, regs.ARR_FAULT_QUEUE, double=False, bit_a=65)
    format_packets(sc, feed, a, rng, 1)
    remove_entries(sc, 1, "corrected last entry")
    queue_state(sc, "after the corrected last entry")
    remove_entries(sc, 1, "its fault")
    queue_state(sc, "end of the queue")

    sc.comment("the fault of a corrected entry takes the next armed flip")
    inject(sc, regs.ARR_FAULT_QUEUE, double=False, bit_a=40)
    format_packets(sc, feed, a, rng, 1)
    inject(sc, regs.ARR_FAULT_QUEUE, double=False, bit_a=18)
    remove_entries(sc, 1, "first corrected entry")
    sc.idle(50)
    queue_state(sc, "after the first corrected entry")
    remove_entries(sc, 1, "second corrected entry")
    sc.idle(50)
    queue_state(sc, "after the second corrected entry")
    remove_entries(sc, 1, "last fault of the chain")
    check_ecc(sc, "chain")

    sc.comment("flips in the low half, read through FAULT_LO")
    for double, bit_a, bit_b in ((False, 3, 0), (False, 20, 0), (True, 3, 17)):
        inject(sc, regs.ARR_FAULT_QUEUE, double=double, bit_a=bit_a, bit_b=bit_b)
        format_packets(sc, feed, a, rng, 2)
        remove_entries(sc, 2, f"bit {bit_a} flipped")
        sc.idle(50)
        check_ecc(sc, f"bit {bit_a} flipped")
        drain_faults(sc, f"bit {bit_a} flipped")

    sc.comment("positions at and beyond the 72 bits of an entry")
    for double, bit_a, bit_b in ((False, 72, 0), (True, 3, 150), (True, 200, 255)):
        inject(sc, regs.ARR_FAULT_QUEUE, double=double, bit_a=bit_a, bit_b=bit_b)
        format_packets(sc, feed, a, rng, 1)
        check_disarmed(sc, f"the entry with bit {bit_a}")
        remove_entries(sc, 1, f"entry with bit {bit_a}")
        sc.idle(50)
        check_ecc(sc, f"entry with bit {bit_a}")
        drain_faults(sc, f"entry with bit {bit_a}")

    sc.comment("a new arming replaces the one in place")
    inject(sc, regs.ARR_FAULT_QUEUE, bit_a=3, bit_b=4)
    inject(sc, regs.ARR_THRESHOLD, double=False, bit_a=6)
    format_packets(sc, feed, a, rng, 1)
    sc.read(regs.ECC_INJECT, "ECC_INJECT replaced")
    thresholds(sc, a, NEVER)
    check_disarmed(sc, "the threshold write")
    sc.write(regs.THR_INSTR, a.slot | 1 << 31)
    sc.read(regs.THR_READ_UPPER, "THR_READ_UPPER corrected")
    sc.idle(50)
    check_ecc(sc, "replaced arming")
    drain_faults(sc, "replaced arming")
    finish(sc, items)


# -----------------------------------------------------------------------------
# Output FIFO positions behind dropped records
# -----------------------------------------------------------------------------


@test
def test_inj_out_fifo_positions(sc):
    """The INDEX of an OUT_FIFO fault counts the records queued since reset, so signals
    dropped for a full FIFO must not move it."""
    rng = random.Random(381)
    items = same_partition(sc, 2)
    a, b = items
    feed = pf.Feed()
    start(sc, items)
    thresholds(sc, a, ALWAYS_HIGH)
    thresholds(sc, b, NEVER)
    sc.send([feed.frame(0, [pf.quote(a, rng)])])
    sc.wait_records()

    for round_index, (packets, bit) in enumerate(((9, 26), (6, 27), (11, 24))):
        sc.comment(f"round {round_index}: the FIFO fills behind a stalled sink")
        sc.sink(SINK_STALLED)
        sc.send([feed.frame(0, [pf.quote(a, rng) for _ in range(3)], idle=100)
                 for _ in range(packets)])
        sc.idle(2000)
        sc.read(regs.OUT_STATUS, f"round {round_index} OUT_STATUS with the sink stalled")
        sc.sink(SINK_READY)
        sc.wait_records()
        sc.idle(500)

        sc.comment(f"round {round_index}: a single flip in the next record")
        inject(sc, regs.ARR_OUT_FIFO, double=False, bit_a=bit)
        sc.send([feed.frame(0, [pf.quote(b, rng), pf.quote(a, rng)])])
        sc.wait_records()
        check_disarmed(sc, f"round {round_index} record")
        sc.idle(200)
        check_ecc(sc, f"round {round_index}")
        drain_faults(sc, f"round {round_index}")
        clear_overflow(sc)

    sc.comment("a double flip in a signal record after the drops, sent as read")
    inject(sc, regs.ARR_OUT_FIFO, bit_a=24, bit_b=25)
    sc.send([feed.frame(0, [pf.quote(b, rng)]), feed.frame(0, [pf.quote(a, rng)])])
    finish(sc, items)


# -----------------------------------------------------------------------------
# Program tables with several corrupt words
# -----------------------------------------------------------------------------


def table_round(sc, feed, items, rng, label, frames):
    sc.comment(label)
    sc.send(frames)
    sc.wait_records()
    sc.idle(1000)
    sc.check_sequence([0])
    sc.check_counters(label)
    check_ecc(sc, label)
    check_irq(sc, label)
    drain_faults(sc, label)
    sc.write(regs.IRQ_STATUS, regs.IRQ_GAP)


def rewrite(sc, addr, value, arm=None):
    """A table word rewritten while the block is idle, taking the arming given."""
    sc.set_enable(False)
    if arm is not None:
        inject(sc, arm, bit_a=0, bit_b=2)
    sc.write(addr, value)
    if arm is not None:
        check_disarmed(sc, f"the write of 0x{addr:04x}")
    sc.set_enable(True)


@test
def test_inj_table_corrupt_words(sc):
    """Several uncorrectable program words at once. The table stays corrupt until the
    host has rewritten every word found uncorrectable, and a rewrite that takes a new
    double flip makes the word newly uncorrectable."""
    rng = random.Random(382)
    items = same_partition(sc, 2)
    a, b = items
    feed = pf.Feed()
    start(sc, items)
    thresholds(sc, a, ALWAYS_HIGH)
    program = pf.feature_program()
    feature_40 = (regs.feature_addr(40), regs.encode_feature(*program[40]))
    feature_45 = (regs.feature_addr(45), regs.encode_feature(*program[45]))
    feature_20 = (regs.feature_addr(20), regs.encode_feature(*program[20]))
    update_9 = (regs.update_addr(pf.T_QUOTE, 9), 0)
    field_9 = (regs.field_addr(pf.T_QUOTE, 9), 0)
    field_11 = (regs.field_addr(pf.T_QUOTE, 11), 0)
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.quote(b, rng)])])

    sc.comment("feature words 40 and 45 uncorrectable, found by one message")
    rewrite(sc, *feature_45, arm=regs.ARR_FEATURE)
    rewrite(sc, *feature_40, arm=regs.ARR_FEATURE)
    table_round(sc, feed, items, rng, "two feature words",
                [feed.frame(0, [pf.quote(a, rng), pf.status(b, rng)])])

    sc.comment("word 40 and a clean word rewritten, word 45 keeps the table corrupt")
    rewrite(sc, *feature_40)
    rewrite(sc, *feature_20)
    table_round(sc, feed, items, rng, "heartbeat with word 45 corrupt",
                [feed.frame(0, [])])
    table_round(sc, feed, items, rng, "quote with word 45 corrupt",
                [feed.frame(0, [pf.quote(a, rng)])])

    sc.comment("host state operations while the table is corrupt")
    sc.host_clear(a.symbol)
    sc.check_state(a.symbol, "a cleared with the table corrupt")
    sc.check_state(b.symbol, "b with the table corrupt")
    check_ecc(sc, "host operations")
    drain_faults(sc, "host operations")

    sc.comment("word 45 rewritten with a new double flip, then clean")
    rewrite(sc, *feature_45, arm=regs.ARR_FEATURE)
    table_round(sc, feed, items, rng, "word 45 corrupt again",
                [feed.frame(0, [pf.status(b, rng), pf.quote(a, rng)])])
    rewrite(sc, *feature_45)
    table_round(sc, feed, items, rng, "feature table repaired",
                [feed.frame(0, [pf.snapshot(a, rng), pf.quote(a, rng)])])

    sc.comment("an update word and a feature word in one message, two field words in one")
    rewrite(sc, *feature_40, arm=regs.ARR_FEATURE)
    rewrite(sc, *update_9, arm=regs.ARR_UPDATE)
    rewrite(sc, *field_11, arm=regs.ARR_FIELD)
    rewrite(sc, *field_9, arm=regs.ARR_FIELD)
    table_round(sc, feed, items, rng, "three arrays",
                [feed.frame(0, [pf.quote(b, rng), pf.quote(a, rng)])])

    sc.comment("words repaired one at a time, the table corrupt until the last")
    for addr, value in (update_9, field_9, feature_40):
        rewrite(sc, addr, value)
        table_round(sc, feed, items, rng, f"0x{addr:04x} rewritten",
                    [feed.frame(0, [pf.status(b, rng)])])
    rewrite(sc, *field_11)
    table_round(sc, feed, items, rng, "every word repaired",
                [feed.frame(0, [pf.snapshot(a, rng), pf.quote(a, rng), pf.quote(b, rng)])])

    sc.comment("both words of filter entry 0 uncorrectable, FILTER_ADDR[1] correctable")
    filter_addr = (regs.filter_addr(0), pf.FILTERS[0][0])
    filter_port = (regs.filter_port(0), pf.FILTERS[0][1] | 1 << 31)
    inject(sc, regs.ARR_FILTER, bit_a=3, bit_b=30)
    sc.write(*filter_addr)
    inject(sc, regs.ARR_FILTER, bit_a=2, bit_b=35)
    sc.write(*filter_port)
    inject(sc, regs.ARR_FILTER, double=False, bit_a=7)
    sc.write(regs.filter_addr(1), pf.FILTERS[1][0])
    check_disarmed(sc, "the filter writes")
    table_round(sc, feed, items, rng, "filter entry 0 corrupt",
                [feed.frame(0, [pf.quote(a, rng)], advance=False) for _ in range(2)])
    sc.write(*filter_addr)
    table_round(sc, feed, items, rng, "filter port word still corrupt",
                [feed.frame(0, [pf.quote(a, rng)], advance=False)])
    sc.write(*filter_port)
    table_round(sc, feed, items, rng, "filter entry 0 repaired",
                [feed.frame(0, [pf.quote(a, rng)])])

    sc.comment("a double flip in the reserved bits of FILTER_PORT[1]")
    entry_1 = dict(dst="239.1.1.1", dport=6000)
    inject(sc, regs.ARR_FILTER, bit_a=20, bit_b=25)
    sc.write(regs.filter_port(1), pf.FILTERS[1][1] | 1 << 31)
    table_round(sc, feed, items, rng, "reserved bits of entry 1",
                [feed.frame(0, [pf.quote(a, rng)], advance=False, **entry_1)])
    sc.write(regs.filter_port(1), pf.FILTERS[1][1] | 1 << 31)
    table_round(sc, feed, items, rng, "entry 1 repaired",
                [feed.frame(0, [pf.quote(a, rng)], **entry_1)])
    finish(sc, items)


# -----------------------------------------------------------------------------
# Arming held through the scrub and traffic
# -----------------------------------------------------------------------------


@test
def test_inj_arming_held(sc):
    """An arming stays set until a codeword of its array is really written. A scrub read
    of a clean word writes nothing, and neither does a read by traffic, so the arrays
    whose only writers are the host and write-backs keep their arming while the scrub
    reads every free cycle under traffic, and the host write then takes it. The arrays
    written only by traffic keep it through frames, requests and records that are not
    stored."""
    rng = random.Random(383)
    items = same_partition(sc, 2)
    a, b = items
    feed = pf.Feed()
    start(sc, items)
    thresholds(sc, a, ALWAYS_HIGH)
    spare = (a.slot + 17) % sc.instruments
    spare_symbol = 9000
    node_addr = regs.encode_model_addr(0, 5, 4, False)
    leaf_addr = regs.encode_model_addr(0, 9, 21, True)
    program = pf.feature_program()
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.quote(b, rng)])])

    def filter_case():
        sc.write(regs.filter_port(1), pf.FILTERS[1][1] | 1 << 31)
        sc.read(regs.filter_port(1), "FILTER_PORT[1]")

    def type_case():
        sc.write(regs.type_addr(12), 0)
        sc.read(regs.type_addr(12), "TYPE[12]")

    def field_case():
        sc.write(regs.field_addr(pf.T_QUOTE, 10), 0)
        sc.read(regs.field_addr(pf.T_QUOTE, 10), "FIELD[1][10]")

    def symbol_case():
        pf.map_symbol(sc, spare_symbol, spare, 0)
        sc.write(regs.SYMBOL_INDEX, spare_symbol)
        sc.read(regs.SYMBOL_ENTRY, "SYMBOL_ENTRY of the spare symbol")

    def update_case():
        sc.write(regs.update_addr(pf.T_QUOTE, 8) + 4, 0)
        sc.read(regs.update_addr(pf.T_QUOTE, 8) + 4, "UPDATE_COEF[1][8]")

    def feature_case():
        sc.write(regs.feature_addr(33), regs.encode_feature(*program[33]))
        sc.read(regs.feature_addr(33), "FEATURE[33]")

    def threshold_case():
        pf.set_thresholds(sc, spare, 0x3F800000, 0xBF800000)
        sc.write(regs.THR_INSTR, spare | 1 << 31)
        sc.read(regs.THR_READ_UPPER, "THR_READ_UPPER of the spare instrument")
        sc.read(regs.THR_READ_LOWER, "THR_READ_LOWER of the spare instrument")

    def model_case(addr, value):
        sc.write(regs.MODEL_ADDR, addr)
        sc.write(regs.MODEL_DATA0, value)
        sc.write(regs.MODEL_DATA1, 3)
        sc.model_command(regs.MCMD_WRITE)
        sc.write(regs.MODEL_DATA0, 0)
        sc.model_command(regs.MCMD_READ)
        sc.read(regs.MODEL_DATA0, "MODEL_DATA0 read back")
        sc.read(regs.MODEL_STATUS, "MODEL_STATUS after the read", mask=regs.MST_READ_UE)

    cases = [
        (regs.ARR_FILTER, filter_case),
        (regs.ARR_TYPE, type_case),
        (regs.ARR_FIELD, field_case),
        (regs.ARR_SYMBOL, symbol_case),
        (regs.ARR_UPDATE, update_case),
        (regs.ARR_FEATURE, feature_case),
        (regs.ARR_THRESHOLD, threshold_case),
        (regs.ARR_NODE, lambda: model_case(node_addr, 0x40400000)),
        (regs.ARR_LEAF, lambda: model_case(leaf_addr, 0x3E000000)),
    ]
    for array, case in cases:
        name = regs.ARRAY_NAMES[array]
        sc.comment(f"{name} armed while the scrub reads every free cycle under traffic")
        inject(sc, array, double=False, bit_a=2)
        sc.write(regs.SCRUB_INTERVAL, 1)
        sc.send([feed.frame(0, [pf.quote(a, rng), pf.trade(b, rng), pf.quote(a, rng)])
                 for _ in range(3)])
        sc.wait_records()
        sc.idle(3000)
        sc.read(regs.ECC_INJECT, f"{name} ECC_INJECT still armed")
        sc.write(regs.SCRUB_INTERVAL, 0)
        sc.idle(100)
        sc.set_enable(False)
        sc.comment(f"{name}: the host write takes the flip and the host read corrects it")
        case()
        check_disarmed(sc, f"{name} host write")
        sc.idle(100)
        check_ecc(sc, name)
        drain_faults(sc, name)
        sc.set_enable(True)
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.quote(b, rng)])])
    sc.wait_records()
    armed_without_writer(sc, items, feed, rng)
    armed_before_init(sc, program)
    finish(sc, [])


# -----------------------------------------------------------------------------
# Arming held while the array has no writer
# -----------------------------------------------------------------------------


def armed_without_writer(sc, items, feed, rng):
    """Dropped frames store no buffer beat, and messages that request no evaluation (a
    heartbeat, status messages, an unreadable state row, a corrupt table) store nothing
    in the evaluation queue."""
    a, b = items
    program = pf.feature_program()
    feature_50 = (regs.feature_addr(50), regs.encode_feature(*program[50]))

    sc.comment("INGRESS_BUF armed through dropped frames")
    inject(sc, regs.ARR_INGRESS_BUF, bit_a=48, bit_b=49)
    dropped = [
        ("filter", dict(dport=7000)),
        ("checksum", dict(chksum=0x1234)),
        ("runt", dict(truncate=40)),
        ("protocol", dict(proto=6)),
    ]
    for label, args in dropped:
        sc.send([feed.frame(0, [pf.quote(a, rng)], advance=False, **args)])
        sc.idle(200)
        sc.read(regs.ECC_INJECT, f"ECC_INJECT after the {label} drop")
    sc.set_enable(False)
    sc.send([feed.frame(0, [pf.quote(a, rng)], advance=False)])
    sc.idle(200)
    sc.read(regs.ECC_INJECT, "ECC_INJECT after a frame while disabled")
    sc.set_enable(True)
    sc.comment("the next packet takes the flip and aborts")
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.quote(b, rng)], advance=False)])
    sc.wait_records()
    check_disarmed(sc, "the packet")
    sc.idle(500)
    sc.check_counters("ingress buffer")
    check_ecc(sc, "ingress buffer")
    drain_faults(sc, "ingress buffer", masks=BUFFER_MASKS)

    sc.comment("state row of b poisoned and feature word 50 corrupt, before the arming")
    sc.set_enable(False)
    inject(sc, regs.ARR_STATE)
    sc.host_clear(b.symbol)
    check_disarmed(sc, "the host clear")
    sc.set_enable(True)

    sc.comment("EVAL_QUEUE armed through packets that request no evaluation")
    inject(sc, regs.ARR_EVAL_QUEUE, bit_a=5, bit_b=6)
    sc.send([feed.frame(0, [])])
    sc.read(regs.ECC_INJECT, "ECC_INJECT after a heartbeat")
    sc.send([feed.frame(0, [pf.status(a, rng) for _ in range(3)])])
    sc.read(regs.ECC_INJECT, "ECC_INJECT after status messages")
    sc.send([feed.frame(0, [pf.quote(b, rng), pf.status(a, rng)])])
    sc.read(regs.ECC_INJECT, "ECC_INJECT after the poisoned row")
    sc.set_enable(False)
    inject(sc, regs.ARR_FEATURE, bit_a=0, bit_b=2)
    sc.write(*feature_50)
    inject(sc, regs.ARR_EVAL_QUEUE, bit_a=5, bit_b=6)
    sc.set_enable(True)
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.trade(b, rng)])])
    sc.wait_records()
    sc.idle(500)
    sc.read(regs.ECC_INJECT, "ECC_INJECT after the corrupt table")
    check_ecc(sc, "before the request")
    drain_faults(sc, "before the request")
    sc.write(regs.IRQ_STATUS, regs.IRQ_GAP)
    sc.set_enable(False)
    sc.write(*feature_50)
    sc.set_enable(True)

    sc.comment("the next request takes the flip, and the packet confirms its signal")
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.snapshot(a, rng), pf.quote(a, rng)])])
    sc.wait_records()
    check_disarmed(sc, "the request")
    sc.set_enable(False)
    sc.check_counters("before the resets")
    check_ecc(sc, "before the resets")
    drain_faults(sc, "before the resets",
                 masks={(regs.F_ECC_UNCORRECTED, regs.ARR_EVAL_QUEUE): (CODE_ARRAY, FULL)})


def armed_before_init(sc, program):
    """After its own reset each program table is armed while initialization runs. TYPE
    and FEATURE get no initialization write, and UPDATE and FIELD are initialized in the
    first 16 cycles only, so the flip must wait for the host write after INIT_DONE."""
    cases = [
        (regs.ARR_TYPE, regs.type_addr(13), regs.encode_type(1, 1, 0, 0, 4)),
        (regs.ARR_FEATURE, regs.feature_addr(52), regs.encode_feature(*program[52])),
        (regs.ARR_FIELD, regs.field_addr(6, 12), regs.encode_field(1, 8, False, 1, 0, 0)),
        (regs.ARR_UPDATE, regs.update_addr(6, 14), regs.encode_update0(1, 2)),
    ]
    for array, addr, value in cases:
        name = regs.ARRAY_NAMES[array]
        sc.reset(20, 0)
        sc.comment(f"{name} armed while initialization runs")
        sc.idle(100)
        sc.engine.type_rows_initialized = True
        sc.write(regs.SCRUB_INTERVAL, 0)
        inject(sc, array, double=False, bit_a=4)
        sc.wait_init()
        sc.read(regs.ECC_INJECT, f"{name} ECC_INJECT after INIT_DONE")
        sc.write(addr, value)
        check_disarmed(sc, f"{name} host write")
        sc.read(addr, f"{name} word corrected")
        sc.read(addr, f"{name} word clean")
        sc.idle(100)
        check_ecc(sc, f"{name} before INIT_DONE")
        drain_faults(sc, f"{name} before INIT_DONE")


# -----------------------------------------------------------------------------
# Messages that are never delivered read no table
# -----------------------------------------------------------------------------


@test
def test_inj_undelivered_messages(sc):
    """An uncorrectable FIELD word of the trade type and an uncorrectable symbol entry
    named only by trades that the framing rules never deliver: duplicates, skipped
    messages of a partial duplicate, messages at and after a format error, a packet with
    PARTITION 16 or more and a dropped frame. None of them may read the words, so no
    ECC event, no TABLE_CORRUPT and no abort may follow until a delivered trade."""
    rng = random.Random(384)
    items = same_partition(sc, 3)
    a, b, c = items
    feed = pf.Feed()
    start(sc, items)
    thresholds(sc, a, ALWAYS_HIGH)
    field_10 = (regs.field_addr(pf.T_TRADE, 10), 0)
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.trade(c, rng)])])
    sc.wait_records()

    sc.comment("FIELD[2][10] and the symbol entry of c uncorrectable")
    sc.set_enable(False)
    inject(sc, regs.ARR_FIELD, bit_a=0, bit_b=2)
    sc.write(*field_10)
    inject(sc, regs.ARR_SYMBOL, bit_a=1, bit_b=3)
    pf.map_symbol(sc, c.symbol, c.slot, c.partition)
    check_disarmed(sc, "the symbol write")
    sc.set_enable(True)

    def trades(count):
        return [pf.trade(c, rng) for _ in range(count)]

    sc.comment("whole duplicates, a duplicate heartbeat and a partial duplicate")
    behind = feed.next[0] - 4
    sc.send([feed.frame(0, trades(3), sequence=behind, advance=False),
             feed.frame(0, trades(4), sequence=behind, advance=False),
             feed.frame(0, [], sequence=behind, advance=False)])
    start_at = feed.next[0] - 2
    sc.send([feed.frame(0, trades(2) + [pf.quote(a, rng), pf.status(b, rng)],
                        sequence=start_at, advance=False)])
    feed.next[0] = start_at + 4

    sc.comment("trades at and after a format error, past the payload, in partition 19")
    bad_length = pf.trade(c, rng).set_length_field(15)
    too_long = pf.trade(c, rng).set_length_field(65)
    cut_trade = bytes(pf.trade(c, rng))[:20]
    sc.send([feed.frame(0, [pf.quote(a, rng), bad_length] + trades(2), advance=False),
             feed.frame(0, [too_long, pf.quote(a, rng)], advance=False),
             feed.frame(0, [pf.quote(a, rng)], count=2, trailer=cut_trade, advance=False),
             build_frame(packet_payload(19, 0, trades(2)))])
    sc.comment("a frame dropped by the filter")
    sc.send([feed.frame(0, trades(2), dport=7000, advance=False)])
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.quote(b, rng)])])
    sc.wait_records()
    sc.idle(1000)
    sc.check_sequence([0])
    sc.check_counters("undelivered trades")
    check_ecc(sc, "undelivered trades")
    check_irq(sc, "undelivered trades")
    drain_faults(sc, "undelivered trades")

    sc.comment("a delivered trade of b finds the field word")
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.trade(b, rng)])])
    sc.wait_records()
    sc.idle(1000)
    check_ecc(sc, "delivered trade")
    drain_faults(sc, "delivered trade")
    sc.write(regs.IRQ_STATUS, regs.IRQ_GAP)
    sc.set_enable(False)
    sc.write(*field_10)
    sc.set_enable(True)
    sc.comment("a delivered trade of c finds the symbol entry")
    sc.send([feed.frame(0, [pf.trade(c, rng), pf.snapshot(a, rng), pf.quote(a, rng)])])
    finish(sc, items)


# -----------------------------------------------------------------------------
# Rewrites after an uncorrectable word take an armed flip
# -----------------------------------------------------------------------------


@test
def test_inj_rewrite_takes_flip(sc):
    """The rewrite of an uncorrectable SYMBOL entry, THRESHOLD pair or STATE row is a
    writer of its array, so a flip armed after the error was stored lands in it."""
    rng = random.Random(385)
    items = same_partition(sc, 3)
    a, b, c = items
    feed = pf.Feed()
    start(sc, items)
    for item in items:
        thresholds(sc, item, ALWAYS_HIGH)
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.quote(b, rng), pf.quote(c, rng)])])
    sc.wait_records()

    for double in (False, True):
        kind = "double" if double else "single"
        sc.comment(f"threshold pair of a uncorrectable, its rewrite takes a {kind} flip")
        inject(sc, regs.ARR_THRESHOLD, bit_a=4, bit_b=9)
        thresholds(sc, a, ALWAYS_HIGH)
        check_disarmed(sc, f"the threshold write, {kind}")
        inject(sc, regs.ARR_THRESHOLD, double=double, bit_a=5, bit_b=11)
        sc.send([feed.frame(0, [pf.quote(a, rng), pf.quote(b, rng)])])
        sc.wait_records()
        check_disarmed(sc, f"the threshold rewrite, {kind}")
        sc.idle(300)
        check_ecc(sc, f"threshold rewrite {kind}")
        drain_faults(sc, f"threshold rewrite {kind}")
        sc.send([feed.frame(0, [pf.quote(a, rng), pf.quote(c, rng)])])
        sc.wait_records()
        sc.idle(300)
        check_ecc(sc, f"threshold after the rewrite {kind}")
        drain_faults(sc, f"threshold after the rewrite {kind}")
        if not double:
            sc.write(regs.THR_INSTR, a.slot | 1 << 31)
            sc.read(regs.THR_READ_UPPER, "THR_READ_UPPER of the rewritten pair")
            sc.read(regs.THR_READ_LOWER, "THR_READ_LOWER of the rewritten pair")
        thresholds(sc, a, ALWAYS_HIGH)

        sc.comment(f"symbol entry of b uncorrectable, its rewrite takes a {kind} flip")
        inject(sc, regs.ARR_SYMBOL, bit_a=2, bit_b=7)
        pf.map_symbol(sc, b.symbol, b.slot, b.partition)
        check_disarmed(sc, f"the symbol write, {kind}")
        inject(sc, regs.ARR_SYMBOL, double=double, bit_a=12, bit_b=3)
        sc.send([feed.frame(0, [pf.quote(b, rng), pf.quote(a, rng)])])
        sc.wait_records()
        check_disarmed(sc, f"the symbol rewrite, {kind}")
        sc.send([feed.frame(0, [pf.quote(b, rng), pf.quote(c, rng)])])
        sc.wait_records()
        sc.idle(300)
        check_ecc(sc, f"symbol rewrite {kind}")
        drain_faults(sc, f"symbol rewrite {kind}")
        pf.map_symbol(sc, b.symbol, b.slot, b.partition)

        sc.comment(f"state row of c uncorrectable, its poisoned rewrite takes a {kind} flip")
        sc.set_enable(False)
        inject(sc, regs.ARR_STATE, bit_a=6, bit_b=13)
        sc.host_clear(c.symbol)
        check_disarmed(sc, f"the host clear, {kind}")
        inject(sc, regs.ARR_STATE, double=double, bit_a=1, bit_b=14)
        sc.set_enable(True)
        sc.send([feed.frame(0, [pf.quote(a, rng), pf.quote(c, rng)])])
        sc.wait_records()
        check_disarmed(sc, f"the state rewrite, {kind}")
        sc.idle(300)
        check_ecc(sc, f"state rewrite {kind}")
        drain_faults(sc, f"state rewrite {kind}")
        sc.set_enable(False)
        sc.check_state(c.symbol, f"row of c after the {kind} rewrite")
        check_ecc(sc, f"host read of c {kind}")
        drain_faults(sc, f"host read of c {kind}")
        sc.host_clear(c.symbol)
        sc.set_enable(True)
    sc.send([feed.frame(0, [pf.quote(c, rng), pf.quote(b, rng), pf.quote(a, rng)])])
    sc.wait_records()

    sc.comment("several corrected words written back at once, the flip in the lowest")
    program = pf.feature_program()
    corrected = [
        (regs.ARR_FIELD, [(regs.field_addr(pf.T_QUOTE, f),
                           regs.encode_field(1, *field_word(pf.FIELDS[pf.T_QUOTE][f])))
                          for f in (3, 1, 2)]),
        (regs.ARR_UPDATE, [(regs.update_addr(pf.T_QUOTE, w),
                            regs.encode_update0(pf.U[pf.UPDATES[pf.T_QUOTE][w][0]],
                                                pf.UPDATES[pf.T_QUOTE][w][1]))
                           for w in (3, 1)]),
        (regs.ARR_FEATURE, [(regs.feature_addr(j), regs.encode_feature(*program[j]))
                            for j in (41, 40, 44)]),
    ]
    for array, words in corrected:
        name = regs.ARRAY_NAMES[array]
        sc.set_enable(False)
        for addr, value in words:
            inject(sc, array, double=False, bit_a=9)
            sc.write(addr, value)
        inject(sc, array, double=False, bit_a=6)
        sc.set_enable(True)
        sc.send([feed.frame(0, [pf.quote(a, rng)])])
        sc.wait_records()
        check_disarmed(sc, f"the {name} write-backs")
        for k in range(2):
            sc.send([feed.frame(0, [pf.quote(b, rng)])])
            sc.wait_records()
            sc.idle(300)
            check_ecc(sc, f"{name} write-back {k}")
            drain_faults(sc, f"{name} write-back {k}")

    sc.comment("every score NaN: an uncorrectable pair suppresses it before the compare")
    image = ModelImage()
    for leaf in range(64):
        image.leaf[0][leaf] = 0x7FC00000
    sc.load_model(0, image)
    sc.verify(True)
    sc.activate()
    inject(sc, regs.ARR_THRESHOLD, bit_a=3, bit_b=8)
    thresholds(sc, a, ALWAYS_HIGH)
    sc.send([feed.frame(0, [pf.quote(a, rng)]), feed.frame(0, [pf.quote(a, rng)])])
    sc.wait_records()
    sc.idle(300)
    check_ecc(sc, "NaN scores")
    drain_faults(sc, "NaN scores")
    finish(sc, items)
