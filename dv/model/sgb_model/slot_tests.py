# =============================================================================
# slot_tests.py : top-level tests of model slot release and ownership
# =============================================================================

import random

from . import profile as pf
from . import regs
from .error_tests import CODE_ARRAY, FULL, check_disarmed, check_ecc, drain_faults, inject
from .frames import MODE_FLOOD
from .packet_end_tests import cut
from .tests import ALWAYS_HIGH, NEVER, close, thresholds, test

SLOT_STATUS = (regs.MST_ACTIVE_SLOT | regs.MST_VERIFIED0 | regs.MST_VERIFIED1
               | regs.MST_ACTIVATE_PENDING | regs.MST_ACTIVATE_REFUSED)
BUFFER_MASKS = {regs.F_ECC_UNCORRECTED: (CODE_ARRAY, FULL),
                regs.F_ECC_CORRECTED: (CODE_ARRAY, FULL)}

# bits 48 and 49 of the first buffer beat hold the reserved bytes of the packet header
HARMLESS_BIT = 48
CONTROL_FIRST = 64
# inside the codeword for the model: 64 data bits and at least 8 check bits
CONTROL_KNOWN_END = 72
INJECT_BITS = 256
# control bits swept by a test of their own, where the packet ID of a packet must hold
PACKET_ID_BITS = range(79, 111)
# counters that follow the messages that a packet's words as read let through
AS_READ_COUNTERS = ("PKT_FORMAT_ERROR", "PKT_BUFFER_ECC", "MESSAGES", "MSG_UNKNOWN_TYPE",
                    "MSG_UNKNOWN_SYMBOL", "MSG_PARTITION_MISMATCH", "MSG_FORMAT", "EVALUATIONS",
                    "EVAL_SUPPRESSED", "SIGNALS", "RETRACTS", "NAN_SCORES", "STATE_READS",
                    "STATE_WRITES", "EVAL_SUPPRESSED_ECC")


# -----------------------------------------------------------------------------
# Shared steps
# -----------------------------------------------------------------------------


def two_slots(sc, items, feed, rng, seeds):
    """Slot 1 active with the first image and slot 0 verified with the second."""
    pf.bring_up(sc, items, image=pf.model_image(seeds[0], full_trees=1, sparse_trees=12))
    sc.send([feed.frame(0, [pf.status(items[0], rng)])])
    sc.load_model(0, pf.model_image(seeds[1], full_trees=1, sparse_trees=12))
    sc.verify(True)
    sc.read(regs.MODEL_STATUS, "MODEL_STATUS with both slots verified", mask=SLOT_STATUS)


def rewrite_and_verify(sc, slot, tree, label):
    """A WRITE of one leaf of slot with its own value, which must be taken at the first
    attempt, and a VERIFY of the unchanged image, which must pass."""
    value = sc.engine.slots[slot].image.leaf[tree][0]
    sc.write(regs.MODEL_ADDR, regs.encode_model_addr(slot, tree, 0, True))
    sc.write(regs.MODEL_DATA0, value)
    sc.write(regs.MODEL_CMD, regs.MCMD_WRITE, expect=regs.OKAY)
    sc.read(regs.MODEL_STATUS, f"MODEL_STATUS after the WRITE, {label}", mask=SLOT_STATUS)
    sc.verify(True)


def arm_beyond_model(sc, bit_a, bit_b):
    """Arms a double flip in the ingress buffer whose second position the model cannot
    place inside or beyond the codeword. The model applies nothing, and the caller
    allows for either outcome."""
    data = regs.encode_inject(regs.ARR_INGRESS_BUF, bit_a, bit_b, True)
    sc.host.append(f"W {regs.ECC_INJECT:04x} {data:08x} f {regs.OKAY}")
    sc.budget += 20
    sc.engine.inject = None
    sc.engine.inject_reg = data & 0x7FFFFF


def read_buffer_faults(sc, label, packets):
    """The faults of the swept packets, in any order: one INGRESS_BUF entry each, whose
    beat position is not defined at the ports, and a FORMAT entry that the words as read
    may cause. packets holds (packet ID, code mask, entry required)."""
    engine = sc.engine
    while engine.fault_queue:
        engine.read(regs.FAULT_HI)
    code_array = regs.F_ECC_UNCORRECTED | regs.ARR_INGRESS_BUF << 8
    lines = []
    for packet, code_mask, required in packets:
        lines.append(f"f {code_array:08x} {packet:08x} {CODE_ARRAY & code_mask:08x} {FULL:08x} "
                     f"{int(not required)}")
        lines.append(f"f {regs.F_FORMAT:08x} {packet:08x} {CODE_ARRAY:08x} {FULL:08x} 1")
    least = sum(1 for _, _, required in packets if required)
    sc.host.append(f"F {len(lines)} {label.replace(' ', '_')} {least}")
    sc.host.extend(lines)
    sc.budget += 40 * len(lines)
    sc.read(regs.FAULT_COUNT, f"{label} FAULT_COUNT after reading")


# -----------------------------------------------------------------------------
# Slot release after every packet end
# -----------------------------------------------------------------------------


@test
def test_slot_release_packet_ends(sc):
    """For each way a packet can end, a packet of that kind on the active slot, an
    ACTIVATE, and one packet that swaps to the other slot. Once the block is idle the
    slot swapped out must take a WRITE and a VERIFY at the first attempt."""
    rng = random.Random(801)
    items = pf.instruments(6, sc.instruments)
    a, b = [item for item in items if item.partition == 0][:2]
    c = [item for item in items if item.partition == 2][0]
    feed = pf.Feed()
    sc.write(regs.SCRUB_INTERVAL, 0)
    two_slots(sc, items, feed, rng, (81, 82))
    thresholds(sc, a, ALWAYS_HIGH)
    thresholds(sc, c, NEVER)
    rounds = [0]

    def swap_round(label, frames, before=None, after=None):
        slot = sc.engine.active_slot
        sc.comment(f"{label} on slot {slot}, then a swap")
        if before:
            before()
        sc.send(frames)
        sc.activate()
        sc.send([feed.frame(0, [pf.quote(a, rng), pf.trade(b, rng)])])
        sc.wait_records()
        sc.set_enable(False)
        if after:
            after()
        sc.read(regs.MODEL_STATUS, f"MODEL_STATUS after the swap, {label}", mask=SLOT_STATUS)
        rewrite_and_verify(sc, slot, rounds[0], label)
        rounds[0] += 1
        sc.set_enable(True)

    def evaluating():
        return [pf.quote(a, rng), pf.trade(b, rng), pf.quote(a, rng)]

    swap_round("good packet", [feed.frame(0, evaluating())])
    swap_round("tuser error on the last beat",
               [feed.frame(0, evaluating(), tuser=True, advance=False)])
    swap_round("frame shorter than its IPv4 total length",
               [cut(feed.frame(0, evaluating(), advance=False), 16 + 32 + 24 + 10)])
    swap_round("message LENGTH 15",
               [feed.frame(0, [pf.quote(a, rng), pf.quote(a, rng).set_length_field(15),
                               pf.quote(a, rng)], advance=False)])
    start = feed.next[0]
    seen = evaluating()
    sc.send([feed.frame(0, seen)])
    swap_round("whole duplicate", [feed.frame(0, seen, sequence=start, advance=False)])
    swap_round("partial duplicate",
               [feed.frame(0, evaluating() + [pf.quote(a, rng)], sequence=feed.next[0] - 2)])
    swap_round("duplicate with a tuser error",
               [feed.frame(0, evaluating(), sequence=start, tuser=True, advance=False)])
    swap_round("heartbeat", [feed.frame(0, [])])
    swap_round("frame dropped by the filter",
               [feed.frame(0, evaluating(), dst="10.1.2.4", advance=False)])
    swap_round("double-bit error in the first ingress buffer beat",
               [feed.frame(0, evaluating(), advance=False)],
               before=lambda: inject(sc, regs.ARR_INGRESS_BUF, bit_a=HARMLESS_BIT,
                                     bit_b=HARMLESS_BIT + 1))
    check_disarmed(sc, "the ingress buffer flip")

    program = pf.feature_program()
    entry = regs.encode_feature(*program[1])

    def corrupt_table():
        sc.set_enable(False)
        inject(sc, regs.ARR_FEATURE, bit_a=2, bit_b=11)
        sc.write(regs.feature_addr(1), entry)
        sc.set_enable(True)

    swap_round("corrupt feature program word", [feed.frame(0, evaluating())],
               before=corrupt_table, after=lambda: sc.write(regs.feature_addr(1), entry))
    sc.send([feed.frame(0, [pf.snapshot(a, rng), pf.snapshot(b, rng), pf.quote(a, rng)])])
    sc.wait_records()
    sc.check_counters("modelled packet ends")
    sc.check_sequence((0,))
    check_ecc(sc, "modelled packet ends")
    drain_faults(sc, "modelled packet ends", BUFFER_MASKS)

    # The flood is not modelled, so its packet IDs, counters and partition 2 state are
    # not followed from here to the reset, and none of its messages may signal
    sc.comment("ingress buffer overrun by 16-byte messages at one beat per cycle")
    slot = sc.engine.active_slot
    flood = [feed.frame(2, [pf.tick(c, rng) for _ in range(3)]
                        + [pf.status(c, rng) for _ in range(88)], mode=MODE_FLOOD)
             for _ in range(8)]
    sc.send(flood, process=False)
    sc.activate()
    sc.send([feed.frame(1, [])], process=False)
    sc.engine.frame_start()
    sc.idle(3000)
    sc.write(regs.COMMAND, regs.CMD_STATS_SNAPSHOT)
    sc.report(regs.counter_addr("PKT_OVERRUN"), "PKT_OVERRUN after the flood", check=1)
    sc.set_enable(False)
    sc.read(regs.MODEL_STATUS, "MODEL_STATUS after the swap, overrun", mask=SLOT_STATUS)
    rewrite_and_verify(sc, slot, rounds[0], "overrun")
    if sc.engine.active_slot != 1:
        raise AssertionError(f"{sc.name}: the reset must meet traffic on slot 1")

    sc.comment("reset with evaluations of slot 1 in flight")
    sc.set_enable(True)
    traffic = [feed.frame(2, [pf.tick(c, rng) for _ in range(20)]) for _ in range(3)]
    sc.send(traffic, wait=False, process=False)
    sc.wait_beat(traffic[-1], 10)
    sc.reset(300, 0)
    sc.read(regs.COMMAND_ARG, "COMMAND_ARG written by the first access")
    sc.wait_init()
    sc.read(regs.MODEL_STATUS, "MODEL_STATUS after the reset", mask=SLOT_STATUS)
    sc.write(regs.MODEL_ADDR, regs.encode_model_addr(0, 7, 0, True))
    sc.write(regs.MODEL_CMD, regs.MCMD_WRITE, expect=regs.SLVERR)
    rewrite_and_verify(sc, 1, 7, "after the reset")

    sc.comment("bring-up and traffic after the reset")
    feed = pf.Feed(start=7000)
    two_slots(sc, items, feed, rng, (83, 84))
    thresholds(sc, a, ALWAYS_HIGH)
    swap_round("good packet after the reset", [feed.frame(0, evaluating())])
    close(sc, [a, b], partitions=(0,))


# -----------------------------------------------------------------------------
# Model slot of a packet under a double-bit buffer error
# -----------------------------------------------------------------------------


def buffer_double_error_sweep(sc, seed, keep):
    """Double flips in the first ingress buffer beat of a packet, at the pairs of
    positions that ECC_INJECT can name from bit 64 up, where the control bits lie. The
    packet must keep slot 1, whose scores differ from those of slot 0, and abort. The
    words as read may end the payload early, so the packets form a loose group and the
    counters of messages and evaluations are printed only. A packet that loses every
    signal leaves its records unmatched until a later record, so the test waits for
    records only after the sweep."""
    rng = random.Random(seed)
    items = pf.instruments(6, sc.instruments)
    a, b = [item for item in items if item.partition == 0][:2]
    feed = pf.Feed()
    sc.write(regs.SCRUB_INTERVAL, 0)
    two_slots(sc, items, feed, rng, (85, 86))
    thresholds(sc, a, ALWAYS_HIGH)
    thresholds(sc, b, ALWAYS_HIGH)
    sc.loose_groups.add(1)

    def evaluating():
        return [pf.quote(a, rng), pf.trade(b, rng), pf.quote(a, rng)]

    # A position at or beyond the codeword's width flips nothing, so a pair above the
    # positions known to lie inside may leave a correctable word or none. A tuser error
    # then aborts the packet whatever the width.
    inside = [(HARMLESS_BIT, bit) for bit in range(CONTROL_FIRST, CONTROL_KNOWN_END)]
    inside += [(bit, bit + 1) for bit in range(CONTROL_FIRST, CONTROL_KNOWN_END, 2)]
    beyond = [(HARMLESS_BIT, bit) for bit in range(CONTROL_KNOWN_END, INJECT_BITS)]
    beyond += [(bit, bit + 1) for bit in range(CONTROL_KNOWN_END, INJECT_BITS - 1)]
    packets = []
    for bit_a, bit_b in [pair for pair in inside + beyond if keep(pair)]:
        known = bit_b < CONTROL_KNOWN_END
        sc.comment(f"bits {bit_a} and {bit_b}")
        if known:
            inject(sc, regs.ARR_INGRESS_BUF, bit_a=bit_a, bit_b=bit_b)
        else:
            arm_beyond_model(sc, bit_a, bit_b)
            for double in (False, True):
                sc.engine.ecc_optional[(regs.ARR_INGRESS_BUF, double)] += 1
        code_mask = 0xFFFF if known else 0xFFFE
        packets.append((sc.engine.next_pkt_id, code_mask, bit_a < CONTROL_KNOWN_END))
        sc.send([feed.frame(0, evaluating(), tuser=not known, advance=False, group=1)])
        sc.idle(600)
        sc.engine.inject_reg &= ~1
        check_disarmed(sc, f"bits {bit_a} and {bit_b}")
        if len(packets) == 24:
            read_buffer_faults(sc, f"bits up to {bit_a} and {bit_b}", packets)
            packets = []
    if packets:
        read_buffer_faults(sc, "last swept bits", packets)

    sc.comment("a good packet after the sweep")
    sc.send([feed.frame(0, evaluating())])
    sc.wait_records()
    sc.read(regs.MODEL_STATUS, "MODEL_STATUS after the sweep", mask=SLOT_STATUS)
    sc.set_enable(False)
    sc.check_counters(reported=AS_READ_COUNTERS)
    sc.report(regs.counter_addr("PKT_BUFFER_ECC"), "PKT_BUFFER_ECC", check=1)
    sc.check_sequence((0,))
    check_ecc(sc, "end")
    drain_faults(sc, "end")
    for item in (a, b):
        sc.check_state(item.symbol, f"state of symbol {item.symbol}", settle=0)
    sc.finish()


def touches_packet_id(pair):
    return any(bit in PACKET_ID_BITS for bit in pair)


@test
def test_slot_buffer_double_error(sc):
    """The sweep without the packet ID bits: every packet keeps slot 1."""
    buffer_double_error_sweep(sc, 802, lambda pair: not touches_packet_id(pair))


@test
def test_packet_id_buffer_double_error(sc):
    """The sweep over the packet ID bits: every packet keeps slot 1 and its own ID."""
    buffer_double_error_sweep(sc, 803, touches_packet_id)