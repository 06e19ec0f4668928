# =============================================================================
# host_access_tests.py : host port, enable and model command tests
# =============================================================================

import random

from . import fp
from . import profile as pf
from . import regs
from .error_tests import drain_faults
from .frames import MODE_BURST, MODE_FLOOD, Frame
from .tests import (ALWAYS_HIGH, NEVER, close, same_partition, swap_at_next_frame, test,
                    thresholds)

# A response that needs no array is presented within 4 cycles of the access
ANSWER_CYCLES = 4
ALWAYS_LOW = (fp.POS_INF, fp.MAX_NORMAL)
STATUS_BITS = regs.STATUS_INIT_DONE | regs.STATUS_IDLE | regs.STATUS_RUNNING
RUNT_FLOOD = 66000


def level(sc, label):
    sc.read(regs.IRQ_STATUS, f"IRQ_STATUS {label}")
    sc.irq_pin(f"irq_o {label}")


# -----------------------------------------------------------------------------
# Write strobes and refused addresses
# -----------------------------------------------------------------------------

# kind, setup writes, address, data, strobes, response, name
EARLY_REFUSALS = [
    ("W", [(regs.SYMBOL_INDEX, 0x155)], regs.SYMBOL_ENTRY, regs.encode_symbol(True, 5, 1), 0x7,
     regs.SLVERR, "SYMBOL_ENTRY strobes 0x7"),
    ("W", [], regs.filter_port(3), 5000 | 1 << 31, 0x0, regs.SLVERR, "FILTER_PORT[3] strobes 0x0"),
    ("W", [], regs.THR_INSTR, 3, 0xE, regs.SLVERR, "THR_INSTR strobes 0xE"),
    ("W", [], regs.type_addr(1), 0x401, 0x1, regs.SLVERR, "TYPE[1] strobes 0x1"),
    ("W", [], regs.feature_addr(0), 0x9, 0x8, regs.SLVERR, "FEATURE[0] strobes 0x8"),
    ("W", [(regs.MODEL_ADDR, regs.encode_model_addr(1, 0, 0, False))], regs.MODEL_CMD,
     regs.MCMD_READ, 0x1, regs.SLVERR, "MODEL_CMD READ strobes 0x1"),
    ("W", [(regs.COMMAND_ARG, 1000)], regs.COMMAND, regs.CMD_HOST_READ, 0x1, regs.SLVERR,
     "COMMAND HOST_READ strobes 0x1"),
    ("W", [], regs.field_addr(0, 0) + 1, 0x3, 0xF, regs.SLVERR, "FIELD[0][0] unaligned"),
    ("W", [], regs.update_addr(2, 1) + 2, 0x11, 0x3, regs.SLVERR, "UPDATE_OP[2][1] unaligned"),
    ("R", [], regs.SYMBOL_ENTRY + 2, 0, 0xF, regs.SLVERR, "SYMBOL_ENTRY unaligned"),
    ("R", [], regs.filter_addr(0) + 1, 0, 0xF, regs.SLVERR, "FILTER_ADDR[0] unaligned"),
    ("R", [], regs.THR_INSTR + 3, 0, 0xF, regs.SLVERR, "THR_INSTR unaligned"),
]


@test
def test_host_strobes(sc):
    """Partial and empty write strobes and unaligned addresses are refused at once, even
    on array registers while initialization runs, and a refused write has no effect on
    any register, command or table. Every word address of the 16-bit space then decodes
    to its own register or to DECERR."""
    rng = random.Random(340)
    items = same_partition(sc, 2)
    a, b = items
    feed = pf.Feed()

    for k, (kind, setup, addr, data, strb, resp, name) in enumerate(EARLY_REFUSALS):
        if k:
            sc.reset(20, 0)
        sc.comment(f"{name} while initialization runs")
        for setup_addr, setup_data in setup:
            sc.write(setup_addr, setup_data)
        label = f"{name} while initialization runs"
        if kind == "W":
            sc.timed_write(addr, data, ANSWER_CYCLES, label, strb=strb, expect=resp)
        else:
            sc.timed_read(addr, ANSWER_CYCLES, label, resp=resp)
        sc.read(regs.STATUS, f"STATUS.INIT_DONE after {name}", mask=regs.STATUS_INIT_DONE,
                value=0)

    pf.bring_up(sc, items)
    thresholds(sc, a, ALWAYS_HIGH)
    thresholds(sc, b, NEVER)
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.quote(b, rng)])])
    sc.wait_records()
    sc.check_counters("before the partial strobes")

    sc.comment("traffic after the snapshot, then a snapshot with partial strobes")
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.quote(b, rng), pf.quote(a, rng)])])
    sc.wait_records()
    for strb in (0x1, 0xE, 0x0):
        sc.write(regs.COMMAND, regs.CMD_STATS_SNAPSHOT, strb=strb, expect=regs.SLVERR)
    for name in ("FRAMES", "PACKETS", "SIGNALS", "CONFIRMS", "EVALUATIONS", "STATE_READS"):
        sc.read(regs.counter_addr(name), f"{name} shadow after refused snapshots")

    sc.comment("global registers")
    sc.write(regs.CTRL, 0, strb=0x1, expect=regs.SLVERR)
    sc.read(regs.STATUS, "STATUS after a refused disable", mask=STATUS_BITS)
    sc.read(regs.CTRL, "CTRL after a refused disable")
    sc.write(regs.COMMAND_ARG, a.symbol)
    sc.write(regs.COMMAND_ARG, 0xFFFFFFFF, strb=0xE, expect=regs.SLVERR)
    sc.read(regs.COMMAND_ARG, "COMMAND_ARG after strobes 0xE")
    sc.write(regs.COMMAND, regs.CMD_HOST_CLEAR, strb=0x1, expect=regs.SLVERR)
    sc.read(regs.COMMAND_STATUS, "COMMAND_STATUS after a refused HOST_CLEAR")
    sc.write(regs.COMMAND, regs.CMD_HOST_READ, strb=0x3, expect=regs.SLVERR)
    sc.read(regs.COMMAND_STATUS, "COMMAND_STATUS after a refused HOST_READ")
    sc.read(regs.STATE_VALID, "STATE_VALID after a refused HOST_READ")
    level(sc, "before the IRQ writes")
    sc.write(regs.IRQ_STATUS, 0x3F, strb=0x1, expect=regs.SLVERR)
    sc.write(regs.IRQ_ENABLE, 0x3F, strb=0x1, expect=regs.SLVERR)
    sc.read(regs.IRQ_ENABLE, "IRQ_ENABLE after strobes 0x1")
    level(sc, "after refused IRQ writes")
    sc.write(regs.IRQ_ENABLE, regs.IRQ_INIT_DONE)
    level(sc, "with INIT_DONE enabled")
    sc.write(regs.IRQ_ENABLE, 0, strb=0x0, expect=regs.SLVERR)
    sc.write(regs.IRQ_STATUS, regs.IRQ_INIT_DONE, strb=0x0, expect=regs.SLVERR)
    level(sc, "after empty strobes")
    sc.write(regs.IRQ_ENABLE, 0)

    sc.comment("model store window")
    sc.verify(True)
    sc.write(regs.MODEL_ADDR, regs.encode_model_addr(0, 10, 4, True))
    sc.write(regs.MODEL_DATA0, fp.from_float(0.5))
    sc.write(regs.MODEL_DATA1, 0x105)
    sc.write(regs.MODEL_ADDR, regs.encode_model_addr(0, 20, 6, False), strb=0x3,
             expect=regs.SLVERR)
    sc.write(regs.MODEL_DATA0, fp.from_float(-7.0), strb=0x7, expect=regs.SLVERR)
    sc.write(regs.MODEL_DATA1, 0x3F, strb=0x0, expect=regs.SLVERR)
    sc.write(regs.MODEL_CRC, 0x1234, strb=0xE, expect=regs.SLVERR)
    for addr, name in ((regs.MODEL_ADDR, "MODEL_ADDR"), (regs.MODEL_DATA0, "MODEL_DATA0"),
                       (regs.MODEL_DATA1, "MODEL_DATA1"), (regs.MODEL_CRC, "MODEL_CRC")):
        sc.read(addr, f"{name} after partial strobes")
    for code, strb in ((regs.MCMD_WRITE, 0x1), (regs.MCMD_VERIFY, 0x1), (regs.MCMD_ACTIVATE, 0x7),
                       (regs.MCMD_READ, 0x1), (regs.MCMD_WRITE, 0x0)):
        sc.write(regs.MODEL_CMD, code, strb=strb, expect=regs.SLVERR)
        sc.read(regs.MODEL_STATUS, f"MODEL_STATUS after MODEL_CMD {code} with strobes {strb:#x}")
    sc.read(regs.MODEL_DATA0, "MODEL_DATA0 after a refused READ")
    sc.write(regs.MODEL_CMD, regs.MCMD_READ)
    sc.read(regs.MODEL_DATA0, "leaf 4 of tree 10 in slot 0, never written")

    sc.comment("decision, context, filter and error windows")
    sc.write(regs.THR_UPPER, fp.POS_INF)
    sc.write(regs.THR_LOWER, fp.NEG_INF)
    sc.write(regs.THR_INSTR, a.slot, strb=0x7, expect=regs.SLVERR)
    sc.write(regs.THR_UPPER, fp.from_float(3.0), strb=0x7, expect=regs.SLVERR)
    sc.write(regs.THR_LOWER, fp.from_float(-3.0), strb=0xC, expect=regs.SLVERR)
    sc.read(regs.THR_UPPER, "THR_UPPER after strobes 0x7")
    sc.read(regs.THR_LOWER, "THR_LOWER after strobes 0xC")
    sc.write(regs.THR_INSTR, a.slot | 1 << 31, strb=0x1, expect=regs.SLVERR)
    sc.read(regs.THR_INSTR, "THR_INSTR after refused writes")
    sc.write(regs.THR_INSTR, a.slot | 1 << 31)
    sc.read(regs.THR_READ_UPPER, "THR_READ_UPPER of a after a refused write")
    sc.read(regs.THR_READ_LOWER, "THR_READ_LOWER of a after a refused write")
    sc.write(regs.SYMBOL_INDEX, b.symbol)
    sc.write(regs.SYMBOL_INDEX, a.symbol, strb=0x3, expect=regs.SLVERR)
    sc.read(regs.SYMBOL_INDEX, "SYMBOL_INDEX after strobes 0x3")
    sc.write(regs.SYMBOL_ENTRY, regs.encode_symbol(False, 0, 0), strb=0x7, expect=regs.SLVERR)
    sc.write(regs.SYMBOL_ENTRY, regs.encode_symbol(True, a.slot, 0), strb=0x8, expect=regs.SLVERR)
    sc.read(regs.SYMBOL_ENTRY, "SYMBOL_ENTRY of b after refused writes")
    sc.write(regs.filter_port(0), 0, strb=0x1, expect=regs.SLVERR)
    sc.write(regs.filter_addr(0), 0, strb=0xB, expect=regs.SLVERR)
    sc.read(regs.filter_port(0), "FILTER_PORT[0] after strobes 0x1")
    sc.read(regs.filter_addr(0), "FILTER_ADDR[0] after strobes 0xB")
    sc.write(regs.ECC_INJECT, regs.encode_inject(regs.ARR_THRESHOLD, 3, 9, True), strb=0x1,
             expect=regs.SLVERR)
    sc.read(regs.ECC_INJECT, "ECC_INJECT after strobes 0x1")
    sc.write(regs.SCRUB_INTERVAL, 0, strb=0x3, expect=regs.SLVERR)
    sc.read(regs.SCRUB_INTERVAL, "SCRUB_INTERVAL after strobes 0x3")

    sc.comment("unaligned addresses of registers with side effects")
    sc.write(regs.COMMAND + 1, regs.CMD_STATS_SNAPSHOT, expect=regs.SLVERR)
    sc.write(regs.CTRL + 2, 0, expect=regs.SLVERR)
    sc.write(regs.IRQ_STATUS + 3, 0x3F, expect=regs.SLVERR)
    sc.write(regs.MODEL_CMD + 2, regs.MCMD_ACTIVATE, expect=regs.SLVERR)
    sc.write(regs.THR_INSTR + 1, b.slot, expect=regs.SLVERR)
    sc.write(regs.FAULT_FLAGS + 1, 1, expect=regs.SLVERR)
    sc.read(regs.FAULT_HI + 2, "FAULT_HI unaligned", mask=0, resp=regs.SLVERR)
    sc.read(regs.MODEL_STATUS, "MODEL_STATUS after unaligned commands")
    level(sc, "after unaligned writes")
    sc.read(regs.counter_addr("FRAMES"), "FRAMES shadow after an unaligned snapshot")

    sc.comment("addresses outside every window, unaligned and with partial strobes")
    for addr, strb in ((0x0500, 0x1), (0x0D02, 0xF), (0x1F00, 0x0), (0x2300, 0xF), (0xFFFF, 0x3)):
        sc.write(addr, 0x5A5A5A5A, strb=strb, expect=regs.DECERR)
    for addr in (0x0D00, 0x1903, 0x2300, 0xFFFC, 0xFFFF):
        sc.read(addr, f"outside the windows 0x{addr:04x}", mask=0, resp=regs.DECERR)

    sc.comment("table windows while idle")
    sc.set_enable(False)
    sc.write(regs.type_addr(pf.T_QUOTE), 0, strb=0x1, expect=regs.SLVERR)
    sc.write(regs.field_addr(pf.T_QUOTE, 0), 0, strb=0xE, expect=regs.SLVERR)
    sc.write(regs.update_addr(pf.T_QUOTE, 0), 0, strb=0x3, expect=regs.SLVERR)
    sc.write(regs.feature_addr(1), 0, strb=0x0, expect=regs.SLVERR)
    sc.read(regs.type_addr(pf.T_QUOTE), "TYPE of quotes after strobes 0x1")
    sc.read(regs.field_addr(pf.T_QUOTE, 0), "FIELD of the quote symbol after strobes 0xE")
    sc.read(regs.update_addr(pf.T_QUOTE, 0), "UPDATE_OP[1][0] after strobes 0x3")
    sc.read(regs.feature_addr(1), "FEATURE[1] after empty strobes")
    sc.write(regs.CTRL, 1, strb=0x1, expect=regs.SLVERR)
    sc.read(regs.STATUS, "STATUS after a refused enable", mask=STATUS_BITS)
    sc.send([feed.frame(0, [pf.quote(a, rng)], advance=False)])
    sc.set_enable(True)

    sc.comment("traffic on the configuration that the refused writes left")
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.quote(b, rng), pf.quote(a, rng)])
             for _ in range(3)])
    sc.check_state(a.symbol, "state of a after the refused HOST_CLEAR")
    sc.wait_records()
    address_sweep(sc)

    sc.comment("traffic after the sweep")
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.quote(b, rng), pf.quote(a, rng)])
             for _ in range(3)])
    close(sc, items, partitions=(0,))


# Values that depend on the cycle of the read, so only the response is compared
SCRUB_COUNTERS = {regs.SCRUB_PASSES} | {regs.SCRUB_PASSES_ARRAY + 4 * a for a in range(16)}


def address_sweep(sc):
    """Every word address of the 16-bit space is read, and every one outside the
    windows is written with ones, so that no decode bit is ignored. Unaligned reads of
    the first and last word of every window get SLVERR."""
    sc.comment("every word address read")
    for addr in range(0, 0x10000, 4):
        if sc.engine.window(addr) is None:
            sc.read(addr, f"0x{addr:04x} outside the windows", mask=0, resp=regs.DECERR)
        elif addr in SCRUB_COUNTERS:
            sc.read(addr, f"scrub counter 0x{addr:04x}", mask=0, value=0)
        else:
            sc.read(addr, f"0x{addr:04x}")
    sc.comment("every word address outside the windows written with ones")
    for addr in range(0, 0x10000, 4):
        if sc.engine.window(addr) is None:
            sc.write(addr, 0xFFFFFFFF, expect=regs.DECERR)
    sc.comment("unaligned reads of the first and last word of every window")
    for base, size in regs.WINDOWS:
        for addr in (base, base + size - 4):
            for offset in (1, 2, 3):
                sc.read(addr + offset, f"0x{addr + offset:04x} unaligned", mask=0,
                        resp=regs.SLVERR)
    sc.comment("registers with side effects after the sweep")
    for addr, name in ((regs.CTRL, "CTRL"), (regs.IRQ_ENABLE, "IRQ_ENABLE"),
                       (regs.IRQ_STATUS, "IRQ_STATUS"), (regs.MODEL_STATUS, "MODEL_STATUS"),
                       (regs.ECC_INJECT, "ECC_INJECT"), (regs.SCRUB_INTERVAL, "SCRUB_INTERVAL"),
                       (regs.THR_UPPER, "THR_UPPER"), (regs.COMMAND_ARG, "COMMAND_ARG"),
                       (regs.FAULT_COUNT, "FAULT_COUNT"), (regs.FAULT_FLAGS, "FAULT_FLAGS")):
        sc.read(addr, f"{name} after the sweep")
    sc.irq_pin("irq_o after the sweep")


# -----------------------------------------------------------------------------
# Channel timing: same-cycle accesses and held-back responses
# -----------------------------------------------------------------------------

# AW, W, bready and rready delays
CHANNEL_TIMINGS = [
    (0, 0, 0, 0),
    (0, 0, 7, 0),
    (0, 0, 0, 7),
    (3, 3, 0, 0),
    (0, 4, 0, 0),
    (2, 0, 5, 5),
]
SLOW_TIMINGS = [
    (0, 0, 9, 0),
    (0, 6, 0, 9),
    (5, 0, 12, 12),
]


def pair(sc, write_addr, write_data, read_addr, label, mask=0xFFFFFFFF, read_resp=regs.OKAY,
         offset=0, timeout=2000):
    """A write presented in the same cycle as a read, or offset cycles before it."""
    sc.held_command(write_addr, write_data)
    if offset:
        sc.idle(offset)
    sc.read(read_addr, f"{label}, read", mask=mask if read_resp == regs.OKAY else 0,
            resp=read_resp)
    sc.held_answer(f"{label}, write", timeout=timeout)


def same_cycle_sweep(sc, tag, c):
    for t, timing in enumerate(CHANNEL_TIMINGS):
        sc.host_timing(*timing)
        for offset in (0, 1, 2):
            k = 3 * t + offset
            name = f"{tag} timing {t} offset {offset}"
            sc.comment(f"{name}: AW, W, bready and rready held back by {timing}")
            pair(sc, regs.COMMAND_ARG, 0x5A5A0100 + k, regs.THR_UPPER,
                 f"{name} COMMAND_ARG and THR_UPPER", offset=offset)
            pair(sc, 0x0500, k, regs.ID, f"{name} DECERR write and ID", offset=offset)
            pair(sc, regs.MODEL_DATA0, 0x4000 + k, 0x0D00, f"{name} MODEL_DATA0 and DECERR read",
                 read_resp=regs.DECERR, offset=offset)
            pair(sc, regs.ID, k, regs.COMMAND_ARG + 1,
                 f"{name} read-only write and unaligned read", read_resp=regs.SLVERR,
                 offset=offset)
            pair(sc, 0x0504, k, 0x0508, f"{name} DECERR write and DECERR read",
                 read_resp=regs.DECERR, offset=offset)
            pair(sc, regs.MODEL_CMD, 0x09, regs.MODEL_STATUS,
                 f"{name} MODEL_CMD 9 and MODEL_STATUS", offset=offset)
            pair(sc, regs.STATUS, 0, regs.TYPE_BASE + 0xFC, f"{name} STATUS write and type hole",
                 offset=offset)
            pair(sc, regs.THR_UPPER, fp.from_float(k + 0.25), regs.THR_LOWER,
                 f"{name} THR_UPPER and THR_LOWER", offset=offset)
            pair(sc, regs.THR_INSTR, c.slot, regs.SYMBOL_ENTRY,
                 f"{name} THR_INSTR and SYMBOL_ENTRY", offset=offset)
            pair(sc, regs.SYMBOL_ENTRY, regs.encode_symbol(k % 2 == 0, 200 + k, 5),
                 regs.filter_port(1), f"{name} SYMBOL_ENTRY and FILTER_PORT[1]", offset=offset)
            pair(sc, regs.filter_addr(2), 0x0A0B0C00 | k, regs.filter_addr(2),
                 f"{name} FILTER_ADDR[2] written and read", mask=0xFFFFFF00, offset=offset)
            pair(sc, regs.COMMAND_ARG, 0x5A5A0200 + k, regs.COMMAND_ARG,
                 f"{name} COMMAND_ARG written and read", mask=0xFFFF0000, offset=offset)
            pair(sc, regs.IRQ_ENABLE, regs.IRQ_GAP if k % 2 else 0, regs.IRQ_STATUS,
                 f"{name} IRQ_ENABLE and IRQ_STATUS", offset=offset)
            for addr, reg in ((regs.COMMAND_ARG, "COMMAND_ARG"), (regs.THR_UPPER, "THR_UPPER"),
                              (regs.MODEL_DATA0, "MODEL_DATA0"),
                              (regs.SYMBOL_ENTRY, "SYMBOL_ENTRY"),
                              (regs.filter_addr(2), "FILTER_ADDR[2]"),
                              (regs.IRQ_ENABLE, "IRQ_ENABLE")):
                sc.read(addr, f"{name} {reg} afterwards")
            sc.write(regs.THR_INSTR, c.slot | 1 << 31)
            sc.read(regs.THR_READ_UPPER, f"{name} THR_READ_UPPER of c")
    sc.host_timing(0, 0, 0, 0)


def slow_rounds(sc, feed, rng, a, b):
    """Commands, W1C writes and FAULT_HI reads act once while bready or rready is held
    low, and the fault queue returns its entries in order."""
    for t, timing in enumerate(SLOW_TIMINGS):
        name = f"slow timing {t}"
        sc.host_timing(*timing)
        sc.comment(f"{name}: AW, W, bready and rready held back by {timing}")

        sc.host_clear(b.symbol, settle=0)
        sc.check_state(a.symbol, f"{name} state of a", settle=0)
        sc.write(regs.COMMAND, regs.CMD_STATS_SNAPSHOT)
        for counter in ("HOST_OPS", "STATE_READS", "STATE_WRITES", "FRAMES", "SIGNALS"):
            sc.read(regs.counter_addr(counter), f"{name} {counter}")

        sc.write(regs.MODEL_ADDR, regs.encode_model_addr(0, 40 + t, 2 * t + 1, True))
        sc.write(regs.MODEL_DATA0, fp.from_float(0.5 + t))
        sc.model_command(regs.MCMD_WRITE)
        sc.write(regs.MODEL_DATA0, 0)
        sc.model_command(regs.MCMD_READ)
        sc.read(regs.MODEL_DATA0, f"{name} leaf read back from slot 0")
        sc.read(regs.MODEL_STATUS, f"{name} MODEL_STATUS")

        sc.write(regs.THR_UPPER, fp.from_float(10.0 + t))
        sc.write(regs.THR_INSTR, 100 + t)
        sc.write(regs.THR_INSTR, a.slot | 1 << 31)
        sc.read(regs.THR_READ_UPPER, f"{name} THR_READ_UPPER of a")
        sc.read(regs.THR_INSTR, f"{name} THR_INSTR selecting a")
        sc.write(regs.THR_INSTR, (100 + t) | 1 << 31)
        sc.read(regs.THR_READ_UPPER, f"{name} THR_READ_UPPER of instrument {100 + t}")
        sc.read(regs.THR_READ_LOWER, f"{name} THR_READ_LOWER of instrument {100 + t}")

        sc.comment(f"{name}: four FORMAT entries read back in order")
        sc.send([feed.frame(0, [pf.status(a, rng)], trailer=bytes(4), advance=False)
                 for _ in range(4)])
        sc.idle(200)
        level(sc, f"{name} with four faults")
        for k in range(3):
            sc.read(regs.FAULT_COUNT, f"{name} FAULT_COUNT before entry {k}")
            sc.read(regs.FAULT_LO, f"{name} FAULT_LO of entry {k}")
            sc.read(regs.FAULT_LO, f"{name} FAULT_LO of entry {k} again")
            sc.read(regs.FAULT_HI, f"{name} FAULT_HI of entry {k}")
        sc.read(regs.FAULT_LO, f"{name} FAULT_LO of the last entry")
        pair(sc, regs.THR_UPPER, fp.from_float(20.0 + t), regs.FAULT_HI,
             f"{name} FAULT_HI of the last entry with a THR_UPPER write")
        sc.read(regs.FAULT_COUNT, f"{name} FAULT_COUNT when empty")
        sc.read(regs.FAULT_HI, f"{name} FAULT_HI when empty")
        sc.read(regs.THR_UPPER, f"{name} THR_UPPER after the write")
        level(sc, f"{name} with the queue empty")

        sc.write(regs.IRQ_ENABLE, regs.IRQ_VERIFY_DONE)
        sc.write(regs.MODEL_CRC, 0)
        sc.model_command(regs.MCMD_VERIFY)
        sc.verify_wait(False)
        sc.idle(20)
        level(sc, f"{name} after a failed walk")
        sc.write(regs.IRQ_STATUS, regs.IRQ_VERIFY_DONE)
        level(sc, f"{name} after VERIFY_DONE is cleared")
        drain_faults(sc, f"{name} failed walk")
        sc.write(regs.IRQ_ENABLE, 0)

        sc.send([feed.frame(0, [pf.quote(b, rng), pf.quote(a, rng)])])
        sc.wait_records()
    sc.host_timing(0, 0, 0, 0)


def fault_race(sc, feed, rng, a):
    """FAULT_COUNT is polled while a FORMAT fault arrives, and the entry is read at once.
    The frame moves by one cycle from round to round, so the poll meets the queue write
    at every phase."""
    sc.comment("FAULT_LO and FAULT_HI read as soon as FAULT_COUNT shows the entry")
    for k in range(12):
        frame = feed.frame(0, [pf.status(a, rng)], trailer=bytes(4), advance=False, idle=k)
        sc.send([frame], wait=False)
        sc.poll(regs.FAULT_COUNT, 0x7F, 1, 20000, f"FAULT_COUNT of round {k}")
        sc.read(regs.FAULT_LO, f"FAULT_LO of round {k}")
        sc.read(regs.FAULT_HI, f"FAULT_HI of round {k}")
        sc.read(regs.FAULT_COUNT, f"FAULT_COUNT after round {k}")


def busy_commands(sc, feed, rng, a, b, c):
    """A state command written while another one waits for the packet in progress is
    refused as long as the first is pending, and is then performed once."""
    for k, beat in enumerate((4, 20, 60, 120)):
        sc.comment(f"a second state command while a HOST_READ waits, from beat {beat}")
        frame = feed.frame(0, [pf.status(b, rng) for _ in range(90)])
        batch = sc.send([frame], wait=False)
        sc.wait_beat(frame, beat)
        sc.write(regs.COMMAND_ARG, a.symbol)
        sc.write(regs.COMMAND, regs.CMD_HOST_READ)
        sc.write(regs.COMMAND_ARG, c.symbol)
        sc.write(regs.COMMAND, regs.CMD_HOST_READ, strb=0x1, expect=regs.SLVERR)
        sc.write_retried(regs.COMMAND, regs.CMD_HOST_CLEAR if k % 2 else regs.CMD_HOST_READ,
                         f"second state command from beat {beat}")
        sc.poll(regs.COMMAND_STATUS, 1, 0, 100000, f"COMMAND_STATUS.BUSY from beat {beat}")
        sc.wait_sent(batch)
        sc.read(regs.STATE_VALID, f"STATE_VALID of the last HOST_READ from beat {beat}")
        sc.read(regs.STATE_EPOCH, f"STATE_EPOCH of the last HOST_READ from beat {beat}")
        sc.read(regs.STATE_WORD + 4, f"STATE_WORD[1] of the last HOST_READ from beat {beat}")
        sc.read(regs.COMMAND_ARG, f"COMMAND_ARG from beat {beat}")
    sc.wait_records()
    sc.write(regs.COMMAND, regs.CMD_STATS_SNAPSHOT)
    sc.read(regs.counter_addr("HOST_OPS"), "HOST_OPS after the second state commands")
    sc.read(regs.counter_addr("STATE_READS"), "STATE_READS after the second state commands")
    sc.read(regs.counter_addr("STATE_WRITES"), "STATE_WRITES after the second state commands")


@test
def test_host_channels(sc):
    """A read and a write presented in the same cycle or a few cycles apart, with every
    combination of responses and held-back channels, before initialization ends, on an
    idle block and during traffic. Commands, W1C writes and fault queue reads act once
    while bready or rready is held low, and a fault entry is complete as soon as
    FAULT_COUNT shows it."""
    rng = random.Random(341)
    items = same_partition(sc, 3)
    a, b, c = items
    feed = pf.Feed()

    sc.comment("array accesses of both directions held together for initialization")
    sc.write(regs.SYMBOL_INDEX, 0x123)
    pair(sc, regs.SYMBOL_ENTRY, regs.encode_symbol(True, 17, 3), regs.filter_addr(0),
         "SYMBOL_ENTRY and FILTER_ADDR[0] before INIT_DONE", timeout=40000)
    sc.read(regs.SYMBOL_ENTRY, "SYMBOL_ENTRY written before INIT_DONE")
    sc.reset(20, 0)
    sc.write(regs.COMMAND_ARG, 0x123)
    pair(sc, regs.COMMAND, regs.CMD_HOST_READ, regs.THR_INSTR,
         "HOST_READ and THR_INSTR before INIT_DONE", timeout=40000)
    sc.poll(regs.COMMAND_STATUS, 1, 0, 100000, "COMMAND_STATUS.BUSY after the early HOST_READ")
    sc.read(regs.STATE_VALID, "STATE_VALID of the early HOST_READ")
    sc.reset(20, 0)
    sc.write(regs.THR_UPPER, fp.from_float(4.0))
    pair(sc, regs.THR_INSTR, 7, regs.type_addr(3), "THR_INSTR and TYPE[3] before INIT_DONE",
         timeout=40000)
    sc.write(regs.THR_INSTR, 7 | 1 << 31)
    sc.read(regs.THR_READ_UPPER, "THR_READ_UPPER of instrument 7 written before INIT_DONE")

    # The testbench reads the bready delay while the write waits, so it stays in place
    # until the reset has abandoned the write
    sc.comment("a reset while a write response waits for bready")
    sc.host_timing(0, 0, 40, 0)
    sc.held_write(regs.COMMAND_ARG, 0x12345678)
    sc.idle(12)
    sc.reset(10, 0)
    sc.host_timing(0, 0, 0, 0)
    sc.read(regs.COMMAND_ARG, "COMMAND_ARG written by the access after the reset")
    sc.host_timing(0, 0, 0, 30)
    sc.read(regs.ID, "ID with rready held back after the reset")
    sc.host_timing(0, 0, 0, 0)

    pf.bring_up(sc, items)
    thresholds(sc, a, ALWAYS_HIGH)
    thresholds(sc, b, ALWAYS_LOW)
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.quote(b, rng), pf.trade(a, rng)])])
    sc.wait_records()
    sc.check_counters("after bring-up")

    sc.write(regs.SYMBOL_INDEX, 3000)
    sc.write(regs.filter_addr(2), 0x0A0B0C00)
    sc.comment("idle block")
    same_cycle_sweep(sc, "idle", c)

    sc.comment("the same while frames arrive at line rate and records leave")
    frames = []
    # Frames are spaced by the issue time alone, so at full load the small delays of the
    # real issue add up and fill the evaluation queue. Status messages keep the reduced
    # tree array about three quarters busy.
    for k in range(30):
        messages = [pf.quote(a, rng)] + [pf.status(b, rng) for _ in range(12)] + [pf.tick(b, rng)]
        frames.append(feed.frame(0, messages))
    batch = sc.send(frames, wait=False)
    sc.wait_beat(frames[0], 2)
    same_cycle_sweep(sc, "traffic", c)
    sc.wait_sent(batch)
    sc.write(regs.IRQ_ENABLE, 0)
    sc.wait_records()

    slow_rounds(sc, feed, rng, a, b)
    fault_race(sc, feed, rng, a)
    busy_commands(sc, feed, rng, a, b, c)
    close(sc, items, partitions=(0,))


# -----------------------------------------------------------------------------
# ENABLE toggled between and during frames
# -----------------------------------------------------------------------------


@test
def test_host_enable_toggle(sc):
    """CTRL.ENABLE and INIT_DONE take effect at a frame start only: a frame that starts
    disabled or before INIT_DONE is dropped whole however ENABLE moves during it, and one
    that starts enabled completes however ENABLE moves. STATUS.IDLE stays 0 and table
    writes are refused while any frame is in progress at the input. One-beat frames at
    one beat per cycle then take FRAMES and both drop counters past 65,535."""
    rng = random.Random(342)
    items = same_partition(sc, 2)
    a, b = items
    feed = pf.Feed()

    sc.comment("ENABLE set while initialization runs: frames are dropped until INIT_DONE")
    sc.write(regs.CTRL, 1)
    sc.read(regs.STATUS, "STATUS with ENABLE set while initialization runs", mask=STATUS_BITS,
            value=0)
    sc.send([feed.frame(0, [pf.quote(a, rng)], advance=False),
             Frame(bytes(8), 42, mode=MODE_FLOOD)])
    sc.read(regs.STATUS, "STATUS after the frames", mask=STATUS_BITS, value=0)
    # Initialization ends about 16,400 cycles after the reset in both configurations, so
    # this frame of 190 beats starts about 200 cycles before INIT_DONE and ends after it
    sc.comment("a full-size frame in progress while INIT_DONE rises is dropped whole")
    across = feed.frame(0, [pf.quote(a, rng) for _ in range(45)], advance=False, idle=16150)
    batch = sc.send([across], wait=False)
    sc.wait_init()
    sc.read(regs.STATUS, "STATUS once initialization is done", mask=STATUS_BITS)
    sc.wait_sent(batch)
    sc.send([feed.frame(0, [pf.quote(a, rng)], advance=False),
             Frame(bytes(8), 42, mode=MODE_FLOOD)])
    sc.set_enable(False)
    sc.check_counters("after the frames around INIT_DONE")

    pf.bring_up(sc, items, enable=False)
    thresholds(sc, a, ALWAYS_HIGH)
    thresholds(sc, b, ALWAYS_LOW)

    def long_frame(advance=True, **args):
        messages = []
        for k in range(10):
            messages.append(pf.quote(a if k % 2 else b, rng))
            messages.extend(pf.status(a, rng) for _ in range(6))
        return feed.frame(0, messages, advance=advance, **args)

    def status(label, value):
        sc.read(regs.STATUS, f"STATUS {label}", mask=STATUS_BITS, value=value)

    running = regs.STATUS_INIT_DONE | regs.STATUS_RUNNING
    stopped = regs.STATUS_INIT_DONE

    sc.comment("a frame that arrives while disabled is in progress at the input until its "
               "last beat, so STATUS.IDLE stays 0 and table writes are refused")
    dropped = long_frame(advance=False)
    batch = sc.send([dropped], wait=False)
    sc.wait_beat(dropped, 20)
    sc.engine.busy = True
    status("inside a frame dropped while disabled", stopped)
    sc.write(regs.type_addr(12), regs.encode_type(1, 0, 0, 0, 1), expect=regs.SLVERR)
    sc.wait_sent(batch)
    sc.engine.busy = False
    sc.poll(regs.STATUS, regs.STATUS_IDLE, regs.STATUS_IDLE, 100000, "STATUS.IDLE after the frame")
    sc.read(regs.type_addr(12), "TYPE[12] after the write refused inside the frame")

    sc.comment("ENABLE cleared inside a frame that the filter drops")
    sc.write(regs.CTRL, 1)
    filtered = long_frame(advance=False, dport=5999)
    batch = sc.send([filtered], wait=False)
    sc.wait_beat(filtered, 20)
    sc.write(regs.CTRL, 0)
    sc.engine.busy = True
    status("inside a frame dropped by the filter", stopped)
    sc.write(regs.type_addr(13), regs.encode_type(1, 0, 0, 0, 1), expect=regs.SLVERR)
    sc.wait_sent(batch)
    sc.engine.busy = False
    sc.poll(regs.STATUS, regs.STATUS_IDLE, regs.STATUS_IDLE, 100000, "STATUS.IDLE after the frame")
    sc.read(regs.type_addr(13), "TYPE[13] after the write refused inside the frame")

    sc.comment("ENABLE cleared in the header of a frame that becomes a packet, then a write "
               "that would disable the type of its messages")
    sc.write(regs.CTRL, 1)
    quote_type = regs.encode_type(1, *pf.TYPES[pf.T_QUOTE])
    for beat in (0, 1, 2):
        packet = feed.frame(0, [pf.quote(a, rng), pf.quote(b, rng)] +
                            [pf.status(a, rng) for _ in range(20)])
        batch = sc.send([packet], wait=False)
        sc.wait_beat(packet, beat)
        sc.write(regs.CTRL, 0)
        sc.engine.busy = True
        sc.write(regs.type_addr(pf.T_QUOTE), quote_type & ~1, expect=regs.SLVERR)
        status(f"in the header of a packet, disabled at beat {beat}", stopped)
        sc.wait_sent(batch)
        sc.wait_records()
        sc.engine.busy = False
        sc.poll(regs.STATUS, regs.STATUS_IDLE, regs.STATUS_IDLE, 100000, "STATUS.IDLE")
        sc.read(regs.type_addr(pf.T_QUOTE), f"TYPE of quotes after the write at beat {beat}")
        sc.write(regs.type_addr(pf.T_QUOTE), quote_type)
        sc.write(regs.CTRL, 1)
    sc.write(regs.CTRL, 0)

    sc.comment("a frame that starts disabled, enabled at beat 4, then toggled")
    dropped = long_frame(advance=False)
    batch = sc.send([dropped], wait=False)
    sc.wait_beat(dropped, 4)
    sc.write(regs.CTRL, 1)
    status("enabled inside a dropped frame", running)
    sc.wait_beat(dropped, 40)
    sc.write(regs.CTRL, 0)
    status("disabled again inside the dropped frame", stopped)
    sc.wait_beat(dropped, 80)
    sc.write(regs.CTRL, 1)
    sc.wait_sent(batch)
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.quote(b, rng)])])

    sc.comment("a frame that starts enabled, disabled at beat 4 and enabled at beat 60")
    kept = long_frame()
    batch = sc.send([kept], wait=False)
    sc.wait_beat(kept, 4)
    sc.write(regs.CTRL, 0)
    status("disabled inside an accepted frame", stopped)
    sc.wait_beat(kept, 60)
    sc.write(regs.CTRL, 1)
    sc.wait_sent(batch)
    sc.send([feed.frame(0, [pf.quote(a, rng)])])

    sc.comment("disabled at beat 4 of a failing frame, and the next frame is dropped")
    failing = long_frame(advance=False, tuser=True)
    batch = sc.send([failing], wait=False)
    sc.wait_beat(failing, 4)
    sc.write(regs.CTRL, 0)
    status("disabled inside a failing frame", stopped)
    sc.wait_sent(batch)
    sc.send([feed.frame(0, [pf.quote(a, rng)], advance=False),
             feed.frame(0, [pf.quote(b, rng)], advance=False, mode=MODE_BURST)])
    sc.poll(regs.STATUS, regs.STATUS_IDLE, regs.STATUS_IDLE, 100000, "STATUS.IDLE after the drops")
    sc.engine.settle()
    sc.write(regs.CTRL, 1)
    sc.send([feed.frame(0, [pf.quote(b, rng), pf.quote(a, rng)])])

    sc.comment("ENABLE pulsed low and high between back-to-back frames")
    for k in range(4):
        frames = [feed.frame(0, [pf.quote(a, rng), pf.quote(b, rng)]),
                  feed.frame(0, [pf.quote(b, rng)] + [pf.status(a, rng) for _ in range(8)])]
        batch = sc.send(frames, wait=False)
        sc.wait_sent(batch)
        sc.write(regs.CTRL, 0)
        if k % 2:
            sc.idle(k * 7)
        sc.write(regs.CTRL, 1)

    sc.comment("a pulse of ENABLE inside a frame that starts disabled")
    sc.wait_records()
    sc.write(regs.CTRL, 0)
    dropped = long_frame(advance=False)
    batch = sc.send([dropped], wait=False)
    sc.wait_beat(dropped, 10)
    sc.write(regs.CTRL, 1)
    sc.write(regs.CTRL, 0)
    sc.wait_beat(dropped, 30)
    status("after a pulse inside a dropped frame", stopped)
    sc.wait_sent(batch)
    sc.write(regs.CTRL, 1)
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.quote(b, rng)])])

    sc.comment("one-beat frames at one beat per cycle, disabled and then enabled, so that "
               "FRAMES and both drop counters pass 65,535")
    sc.wait_records()
    sc.set_enable(False)
    sc.send([Frame(bytes(8), 42, mode=MODE_FLOOD) for _ in range(RUNT_FLOOD)])
    sc.write(regs.CTRL, 1)
    sc.send([Frame(bytes(8), 42, mode=MODE_FLOOD) for _ in range(RUNT_FLOOD)])
    sc.send([feed.frame(0, [pf.quote(b, rng), pf.quote(a, rng)])])
    close(sc, items, partitions=(0,))


# -----------------------------------------------------------------------------
# Model store commands and their status
# -----------------------------------------------------------------------------


@test
def test_host_model_commands(sc):
    """MODEL_CMD READ of leaves and nodes, VERIFY of a verified slot, a verify cancelled
    by a write, a pending activation cancelled by a write, REVERT of an unverified slot,
    and the VERIFY_DONE and FAULT interrupts and VERIFY_FAILED entries that they give."""
    rng = random.Random(343)
    items = same_partition(sc, 2)
    a, b = items
    feed = pf.Feed()
    image = pf.bring_up(sc, items)
    thresholds(sc, a, ALWAYS_HIGH)
    thresholds(sc, b, ALWAYS_LOW)
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.quote(b, rng)])])
    sc.write(regs.IRQ_STATUS, 0x3F)
    sc.write(regs.IRQ_ENABLE, regs.IRQ_VERIFY_DONE | regs.IRQ_FAULT)
    level(sc, "with VERIFY_DONE and FAULT enabled")

    sc.comment("READ of a leaf sets MODEL_DATA1 to 0, and READ of a node loads its control word")
    for leaf, tree, index in ((True, 0, 5), (False, 0, 7), (True, 1, 63), (False, 1, 62),
                              (True, 127, 0)):
        sc.write(regs.MODEL_DATA0, 0xFFFFFFFF)
        sc.write(regs.MODEL_DATA1, 0xFFFFFFFF)
        sc.read(regs.MODEL_DATA1, f"MODEL_DATA1 before the READ of tree {tree} index {index}")
        sc.write(regs.MODEL_ADDR, regs.encode_model_addr(1, tree, index, leaf))
        sc.model_command(regs.MCMD_READ)
        kind = "leaf" if leaf else "node"
        sc.read(regs.MODEL_DATA0, f"MODEL_DATA0 of {kind} {index} of tree {tree}")
        sc.read(regs.MODEL_DATA1, f"MODEL_DATA1 after a READ of {kind} {index} of tree {tree}")
    sc.comment("node control words are stored without their reserved bits")
    for tree, index, ctrl in ((127, 62, 0xFFFFFFFF), (64, 0, 0xFFFFFEC0), (3, 30, 0x00000115)):
        sc.write(regs.MODEL_ADDR, regs.encode_model_addr(0, tree, index, False))
        sc.write(regs.MODEL_DATA0, fp.from_float(tree + index / 64.0))
        sc.write(regs.MODEL_DATA1, ctrl)
        sc.model_command(regs.MCMD_WRITE)
        sc.write(regs.MODEL_DATA1, 0)
        sc.write(regs.MODEL_ADDR, regs.encode_model_addr(0, tree, 63 if index == 62 else index + 1,
                                                         True))
        sc.model_command(regs.MCMD_READ)
        sc.write(regs.MODEL_ADDR, regs.encode_model_addr(0, tree, index, False))
        sc.model_command(regs.MCMD_READ)
        sc.read(regs.MODEL_DATA0, f"threshold of node {index} of tree {tree} in slot 0")
        sc.read(regs.MODEL_DATA1, f"control word of node {index} of tree {tree} in slot 0")
    sc.write(regs.MODEL_ADDR, regs.encode_model_addr(0, 127, 63, True))
    sc.write(regs.MODEL_DATA0, fp.from_float(-0.125))
    sc.model_command(regs.MCMD_WRITE)
    sc.write(regs.MODEL_DATA0, 0)
    sc.model_command(regs.MCMD_READ)
    sc.read(regs.MODEL_DATA0, "leaf 63 of tree 127 in slot 0")
    sc.read(regs.MODEL_DATA1, "MODEL_DATA1 after the READ of leaf 63")

    sc.comment("a wrong CRC fails the walk: VERIFY_DONE, VERIFY_FAILED and the FAULT interrupt")
    sc.verify(False, crc=0xDEADBEEF)
    sc.idle(20)
    level(sc, "after the failed walk")
    drain_faults(sc, "failed walk")
    level(sc, "after the VERIFY_FAILED entry is read")
    sc.write(regs.IRQ_STATUS, regs.IRQ_VERIFY_DONE)
    level(sc, "after VERIFY_DONE is cleared")

    sc.comment("VERIFY of a verified slot clears VERIFIED at once, and ACTIVATE is refused "
               "until the walk passes")
    sc.verify(True)
    level(sc, "after the passing walk")
    sc.model_command(regs.MCMD_VERIFY)
    sc.read(regs.MODEL_STATUS, "MODEL_STATUS as the second walk runs",
            value=sc.engine.model_status() | regs.MST_BUSY)
    level(sc, "as the second walk runs")
    sc.model_command(regs.MCMD_ACTIVATE)
    sc.read(regs.MODEL_STATUS, "MODEL_STATUS after ACTIVATE during the walk",
            value=sc.engine.model_status() | regs.MST_BUSY)
    sc.verify_wait(True)
    sc.write(regs.IRQ_STATUS, regs.IRQ_VERIFY_DONE)
    sc.activate()
    level(sc, "with an activation pending")

    sc.comment("a model write to the pending slot cancels the activation at once")
    sc.write(regs.MODEL_ADDR, regs.encode_model_addr(0, 9, 9, True))
    sc.write(regs.MODEL_DATA0, fp.from_float(0.0625))
    sc.model_command(regs.MCMD_WRITE)
    sc.read(regs.MODEL_STATUS, "MODEL_STATUS after the write that cancels the activation")
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.quote(b, rng)])])
    sc.read(regs.MODEL_STATUS, "MODEL_STATUS after the frame start")
    sc.model_command(regs.MCMD_REVERT)
    sc.read(regs.MODEL_STATUS, "MODEL_STATUS after a REVERT to the unverified slot")

    sc.comment("a write during the walk cancels it at once")
    sc.verify(wait=False)
    sc.write(regs.MODEL_ADDR, regs.encode_model_addr(0, 9, 8, True))
    sc.write(regs.MODEL_DATA0, fp.from_float(-0.0625))
    sc.model_command(regs.MCMD_WRITE)
    sc.engine.finish_verify()
    sc.read(regs.MODEL_STATUS, "MODEL_STATUS after the write that cancels the walk")
    sc.read(regs.MODEL_CRC_RESULT, "MODEL_CRC_RESULT of the cancelled walk")
    level(sc, "after the cancelled walk")
    drain_faults(sc, "cancelled walk")
    sc.write(regs.IRQ_STATUS, regs.IRQ_VERIFY_DONE)
    level(sc, "after the cancelled walk is acknowledged")

    sc.comment("swap to slot 0 and back with REVERT")
    sc.verify(True)
    sc.write(regs.IRQ_STATUS, regs.IRQ_VERIFY_DONE)
    sc.activate()
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.quote(b, rng)])])
    sc.read(regs.MODEL_STATUS, "MODEL_STATUS on slot 0")
    sc.model_command(regs.MCMD_REVERT)
    sc.read(regs.MODEL_STATUS, "MODEL_STATUS with the REVERT pending")
    sc.send([feed.frame(0, [pf.quote(b, rng), pf.quote(a, rng)])])
    sc.wait_records()
    sc.read(regs.MODEL_STATUS, "MODEL_STATUS back on slot 1")
    sc.write(regs.MODEL_ADDR, regs.encode_model_addr(1, 0, 0, False))
    sc.write(regs.MODEL_DATA0, image.threshold[0][0])
    sc.write(regs.MODEL_DATA1, image.ctrl[0][0])
    sc.model_command(regs.MCMD_WRITE)
    sc.idle(1000)
    sc.write(regs.MODEL_ADDR, regs.encode_model_addr(0, 0, 0, True))
    sc.write(regs.MODEL_DATA0, fp.from_float(0.75))
    sc.model_command(regs.MCMD_WRITE)
    sc.read(regs.MODEL_STATUS, "MODEL_STATUS after the write of slot 0")
    level(sc, "after the write of slot 0")

    sc.comment("VERIFY and WRITE of the slot swapped out, refused while its packet is in "
               "flight, leave it verified")
    sc.verify(True)
    sc.write(regs.IRQ_STATUS, regs.IRQ_VERIFY_DONE)
    sc.write(regs.MODEL_ADDR, regs.encode_model_addr(1, 5, 7, True))
    sc.write(regs.MODEL_DATA0, fp.from_float(2.0))
    # Three trades close the packet, so its last evaluation waits behind two others
    # and the packet stays in flight long after the next frame has started
    messages = [pf.status(b, rng) for _ in range(12)] + [pf.trade(a, rng) for _ in range(3)]
    swap_at_next_frame(sc, feed.frame(0, messages), feed.frame(0, [pf.quote(a, rng)]))
    refused_in_flight(sc, regs.MODEL_CMD, regs.MCMD_VERIFY)
    refused_in_flight(sc, regs.MODEL_CMD, regs.MCMD_WRITE)
    sc.read(regs.MODEL_STATUS, "MODEL_STATUS after the refused VERIFY and WRITE")
    level(sc, "after the refused VERIFY")
    sc.wait_records()
    sc.model_command(regs.MCMD_REVERT)
    sc.read(regs.MODEL_STATUS, "MODEL_STATUS with the REVERT to the slot swapped out pending")
    sc.send([feed.frame(0, [pf.quote(b, rng), pf.quote(a, rng)])])
    sc.model_command(regs.MCMD_READ)
    sc.read(regs.MODEL_DATA0, "leaf 7 of tree 5 in slot 1, never written")
    sc.read(regs.MODEL_STATUS, "MODEL_STATUS at the end")
    level(sc, "at the end")
    sc.write(regs.IRQ_ENABLE, 0)
    close(sc, items, partitions=(0,))


def refused_in_flight(sc, addr, data):
    """A write that the block refuses while the slot it names has evaluations in flight.
    The model does not follow evaluations in flight, so the write is left out of it."""
    sc.host.append(f"W {addr:04x} {data:08x} f {regs.SLVERR}")
    sc.budget += 20


# -----------------------------------------------------------------------------
# Thresholds written during traffic
# -----------------------------------------------------------------------------

A_PAIRS = [ALWAYS_HIGH, ALWAYS_LOW, NEVER, (fp.from_float(1e30), fp.from_float(1e30)),
           (fp.NEG_INF, fp.NEG_INF), (fp.QNAN, fp.NEG_INF)]


@test
def test_host_thresholds_traffic(sc):
    """The pair of an instrument is rewritten with its own values while that instrument
    evaluates, the pairs of its neighbouring slots change beside it, and another
    instrument's pair changes from round to round, written inside the traffic or just
    before that instrument's next frame. Every frame that starts after the write response
    must use the new pair."""
    rng = random.Random(345)
    items = same_partition(sc, 2)
    a, b = items
    feed = pf.Feed()
    pf.bring_up(sc, items)
    b_pair = (fp.from_float(b.upper), fp.from_float(b.lower))
    thresholds(sc, a, ALWAYS_HIGH)
    pf.set_thresholds(sc, b.slot, *b_pair)
    neighbours = [b.slot - 1, b.slot + 1, a.slot + 1]

    def b_frame():
        messages = [pf.tick(b, rng)] + [pf.status(b, rng) for _ in range(12)]
        messages += [pf.quote(b, rng)] + [pf.status(a, rng) for _ in range(12)]
        messages += [pf.trade(b, rng)]
        frame = feed.frame(0, messages)
        frame.idle += 150
        return frame

    for k in range(18):
        pair = A_PAIRS[k % len(A_PAIRS)]
        late = k % 3 == 2
        sc.comment(f"round {k}: the pair of a becomes {pair[0]:08x} {pair[1]:08x}"
                   + (" just before its frame" if late else " inside the traffic"))
        frame = b_frame()
        batch = sc.send([frame], wait=False)
        sc.wait_beat(frame, 10)
        pf.set_thresholds(sc, b.slot, *b_pair)
        for n, slot in enumerate(neighbours):
            pf.set_thresholds(sc, slot, fp.from_float(-(k + n + 1.0)), fp.from_float(k + n + 1.0))
        sc.wait_beat(frame, 40)
        sc.write(regs.THR_UPPER, pair[0])
        sc.write(regs.THR_LOWER, pair[1])
        if not late:
            sc.write(regs.THR_INSTR, a.slot)
            sc.write(regs.THR_INSTR, a.slot | 1 << 31)
            sc.read(regs.THR_READ_UPPER, f"round {k} THR_READ_UPPER of a")
            sc.read(regs.THR_READ_LOWER, f"round {k} THR_READ_LOWER of a")
        sc.write(regs.THR_INSTR, b.slot | 1 << 31)
        sc.read(regs.THR_READ_LOWER, f"round {k} THR_READ_LOWER of b")
        sc.wait_sent(batch)
        if late:
            sc.write(regs.THR_INSTR, a.slot)
        sc.send([feed.frame(0, [pf.quote(a, rng)] + [pf.status(b, rng) for _ in range(4)]
                            + [pf.tick(a, rng)])], wait=False)

    sc.wait_records()
    sc.comment("a write with READ = 0 leaves the pair loaded by the last selection")
    sc.write(regs.THR_INSTR, b.slot | 1 << 31)
    sc.write(regs.THR_UPPER, fp.from_float(7.0))
    sc.write(regs.THR_LOWER, fp.from_float(-7.0))
    sc.write(regs.THR_INSTR, neighbours[0])
    sc.read(regs.THR_READ_UPPER, "THR_READ_UPPER after a write with READ = 0")
    sc.read(regs.THR_READ_LOWER, "THR_READ_LOWER after a write with READ = 0")
    sc.read(regs.THR_INSTR, "THR_INSTR after a write with READ = 0")
    sc.read(regs.THR_READ_UPPER, "THR_READ_UPPER after the read of THR_INSTR")

    sc.comment("pairs read back after the traffic")
    for slot in [a.slot, b.slot] + neighbours:
        sc.write(regs.THR_INSTR, slot | 1 << 31)
        sc.read(regs.THR_READ_UPPER, f"THR_READ_UPPER of instrument {slot}")
        sc.read(regs.THR_READ_LOWER, f"THR_READ_LOWER of instrument {slot}")
    close(sc, items, partitions=(0,))


# -----------------------------------------------------------------------------
# Array accesses against their response bound
# -----------------------------------------------------------------------------

# An access that reaches an array is answered within 64 cycles of its handshake, and a
# READ of the active slot can wait up to 512 + 128 / LANES + 16 cycles for its bank
ARRAY_CYCLES = 64
BANK_WAIT = 512


@test
def test_host_array_timing(sc):
    """Every array access that the specification bounds is answered within 64 cycles,
    on an idle block, while 16-byte messages arrive at line rate and evaluate, and with
    the scrub reading in every free cycle: symbol, filter, threshold and program table
    accesses, host state commands, and model reads and writes of the inactive slot, also
    while a verify walk reads that slot."""
    rng = random.Random(346)
    items = same_partition(sc, 3)
    a, b, c = items
    feed = pf.Feed()
    pf.bring_up(sc, items)
    thresholds(sc, a, ALWAYS_HIGH)
    thresholds(sc, b, ALWAYS_LOW)
    idle_symbols = [4000, 9001, 16383]
    limit = ARRAY_CYCLES
    sc.send([feed.frame(0, [pf.quote(a, rng)])])

    def accesses(tag, step):
        symbol = idle_symbols[step % len(idle_symbols)]
        sc.write(regs.SYMBOL_INDEX, symbol)
        sc.timed_write(regs.SYMBOL_ENTRY, regs.encode_symbol(step % 2 == 1, 210 + step, 7), limit,
                       f"{tag} SYMBOL_ENTRY write")
        sc.timed_read(regs.SYMBOL_ENTRY, limit, f"{tag} SYMBOL_ENTRY read")
        sc.timed_write(regs.filter_addr(9), 0x0A090000 + step, limit, f"{tag} FILTER_ADDR[9] write")
        sc.timed_read(regs.filter_port(1), limit, f"{tag} FILTER_PORT[1] read")
        sc.timed_read(regs.filter_addr(9), limit, f"{tag} FILTER_ADDR[9] read")
        sc.write(regs.THR_UPPER, fp.from_float(step + 0.5))
        sc.timed_write(regs.THR_INSTR, 150 + step % 4, limit, f"{tag} THR_INSTR write")
        sc.timed_write(regs.THR_INSTR, b.slot | 1 << 31, limit, f"{tag} THR_INSTR select of b")
        sc.timed_read(regs.THR_INSTR, limit, f"{tag} THR_INSTR read")
        sc.read(regs.THR_READ_LOWER, f"{tag} THR_READ_LOWER of b")
        sc.timed_read(regs.type_addr(pf.T_TICK), limit, f"{tag} TYPE read")
        sc.timed_read(regs.field_addr(pf.T_STATUS, 1), limit, f"{tag} FIELD read")
        sc.timed_read(regs.feature_addr(step % 64), limit, f"{tag} FEATURE read")
        sc.write(regs.COMMAND_ARG, c.symbol if step % 2 else symbol)
        sc.timed_write(regs.COMMAND, regs.CMD_HOST_READ if step % 3 else regs.CMD_HOST_CLEAR, limit,
                       f"{tag} host state command")
        sc.poll(regs.COMMAND_STATUS, 1, 0, 100000, f"{tag} COMMAND_STATUS.BUSY")
        sc.read(regs.STATE_VALID, f"{tag} STATE_VALID")
        sc.write(regs.MODEL_ADDR, regs.encode_model_addr(0, 100 + step, step % 63, False))
        sc.write(regs.MODEL_DATA0, fp.from_float(step / 8.0))
        sc.write(regs.MODEL_DATA1, step % 64)
        sc.timed_write(regs.MODEL_CMD, regs.MCMD_WRITE, limit, f"{tag} model WRITE of slot 0")
        sc.write(regs.MODEL_ADDR, regs.encode_model_addr(0, 3, 2 * step % 64, True))
        sc.timed_write(regs.MODEL_CMD, regs.MCMD_READ, limit, f"{tag} model READ of slot 0")
        sc.read(regs.MODEL_DATA0, f"{tag} leaf of slot 0")

        fast = ANSWER_CYCLES
        sc.timed_read(regs.ID, fast, f"{tag} ID")
        sc.timed_write(regs.COMMAND_ARG, 0x600D0000 + step, fast, f"{tag} COMMAND_ARG write")
        sc.timed_read(regs.COMMAND_ARG, fast, f"{tag} COMMAND_ARG read")
        sc.timed_read(regs.counter_addr("MESSAGES"), fast, f"{tag} MESSAGES shadow")
        sc.timed_read(regs.IRQ_STATUS, fast, f"{tag} IRQ_STATUS")
        sc.timed_read(regs.MODEL_STATUS, fast, f"{tag} MODEL_STATUS")
        sc.timed_read(regs.sequence_addr(3, 0), fast, f"{tag} EXPECTED_LO[3]")
        sc.timed_read(regs.ecc_corrected_addr(4), fast, f"{tag} ECC_CORRECTED of SYMBOL")
        sc.timed_write(regs.THR_LOWER, fp.from_float(-step - 0.5), fast, f"{tag} THR_LOWER write")
        sc.timed_write(regs.MODEL_CMD, 0x0E, fast, f"{tag} unknown MODEL_CMD", expect=regs.SLVERR)
        sc.timed_write(0x1A00, step, fast, f"{tag} DECERR write", expect=regs.DECERR)
        if sc.instruments < 1024:
            sc.timed_write(regs.THR_INSTR, sc.instruments, fast,
                           f"{tag} THR_INSTR out of range", expect=regs.SLVERR)

    def walk(tag):
        sc.write(regs.MODEL_CRC, sc.engine.slots[0].image.crc())
        sc.timed_write(regs.MODEL_CMD, regs.MCMD_VERIFY, limit, f"{tag} VERIFY")
        for step in range(4):
            sc.write(regs.MODEL_ADDR,
                     regs.encode_model_addr(0, 127 - 30 * step, 60, step % 2 == 0))
            sc.timed_write(regs.MODEL_CMD, regs.MCMD_READ, limit,
                           f"{tag} READ {step} during the walk")
            sc.read(regs.MODEL_DATA0, f"{tag} MODEL_DATA0 of READ {step} during the walk")
        sc.read(regs.MODEL_STATUS, f"{tag} MODEL_STATUS as the walk runs",
                value=sc.engine.model_status() | regs.MST_BUSY)
        sc.verify_wait(True)

    def traffic(count):
        frames = []
        for k in range(count):
            messages = []
            for n in range(5):
                messages.append(pf.tick(b, rng))
                messages.extend(pf.status(a, rng) for _ in range(16))
            frames.append(feed.frame(0, messages))
        batch = sc.send(frames, wait=False)
        sc.wait_beat(frames[0], 3)
        return batch

    sc.comment("idle block")
    for step in range(3):
        accesses("idle", step)
    walk("idle")

    sc.comment("16-byte messages at line rate")
    batch = traffic(8)
    for step in range(3, 7):
        accesses("traffic", step)
    walk("traffic")
    sc.wait_sent(batch)

    sc.comment("the scrub in every free cycle, with and without traffic")
    sc.write(regs.SCRUB_INTERVAL, 1)
    batch = traffic(8)
    for step in range(7, 11):
        accesses("scrub and traffic", step)
    walk("scrub and traffic")
    sc.wait_sent(batch)
    sc.wait_records()
    sc.set_enable(False)
    for step in range(11, 13):
        accesses("scrub", step)
    sc.comment("program tables written while idle")
    for step, (addr, data) in enumerate([(regs.type_addr(12), 0x0021),
                                         (regs.field_addr(12, 3), 0x0301),
                                         (regs.update_addr(12, 5), 0x31),
                                         (regs.update_addr(12, 5) + 4, 0x3F003E80),
                                         (regs.feature_addr(63), 0x0)]):
        sc.timed_write(addr, data, limit, f"program table write {step}")
        # a read of an UPDATE word may also wait for the feature unit
        if regs.UPDATE_BASE <= addr < regs.FEATURE_BASE:
            sc.read(addr, f"program table read {step}")
        else:
            sc.timed_read(addr, limit, f"program table read {step}")
    sc.write(regs.SCRUB_INTERVAL, 64)
    sc.set_enable(True)
    sc.send([feed.frame(0, [pf.quote(a, rng), pf.tick(b, rng)])])
    sc.wait_records()

    # Evaluating 16-byte messages at line rate overload the tree array, so the queue
    # drops evaluations and fills the fault queue. No fault entry or IRQ_STATUS bit is
    # compared after this point, and EVAL_DROPPED is only reported.
    sc.comment("MODEL_CMD READ of the active slot while every issue cycle is wanted")
    pf.set_thresholds(sc, b.slot, *NEVER)
    sc.spacing = False
    frames = [feed.frame(0, [pf.tick(b, rng) for _ in range(91)]) for _ in range(12)]
    batch = sc.send(frames, wait=False)
    sc.wait_beat(frames[1], 0)
    bound = ARRAY_CYCLES + BANK_WAIT + 128 // sc.lanes + 16
    for step in range(6):
        sc.write(regs.MODEL_ADDR, regs.encode_model_addr(1, 20 * step, 9 * step, step % 2 == 1))
        sc.timed_write(regs.MODEL_CMD, regs.MCMD_READ, bound,
                       f"READ {step} of the active slot at full issue load")
        sc.read(regs.MODEL_DATA0, f"MODEL_DATA0 of READ {step} at full issue load")
    sc.wait_sent(batch)
    sc.spacing = True
    sc.wait_records()
    sc.set_enable(False)
    sc.check_counters(reported=("EVAL_DROPPED",))
    sc.check_sequence((0,))
    for item in items:
        sc.check_state(item.symbol, f"state of symbol {item.symbol}", settle=0)
    sc.finish()
