# =============================================================================
# scenario.py : test scenario builder and testbench file writer
# =============================================================================

import math
import os
import random

from . import regs
from .engine import Engine, STATE_WORDS

SINK_READY = 0
SINK_RANDOM = 1
SINK_STALLED = 2

# A bubble follows a wait of BUBBLE_INTERVAL cycles, and bubbles are at least that
# far apart, so the count is bounded by the cycles of traffic
BUBBLE_INTERVAL = 512
BUBBLE_BOUND = 3
BUBBLE_BOUND_NONZERO = 4


class Scenario:
    """Host program, frames and expectations, kept in step with the reference model."""

    def __init__(self, name, lanes, instruments, seed=1):
        self.name = name
        self.lanes = lanes
        self.instruments = instruments
        self.rng = random.Random(seed)
        self.engine = Engine(instruments)
        self.host = []
        self.frames = []
        self.batch = 0
        self.phases = []
        self.limits = {}
        # groups whose evaluations may be dropped for a full evaluation queue
        self.loose_groups = set()
        self.budget = 20000
        self.notes = []
        # rough input and tree-issue timeline, used only to space frames
        self.issue_interval = 128 // lanes
        self.mac_time = 0.0
        self.issue_free = 0.0
        # False sends frames back to back whatever the tree issue
        self.spacing = True
        # frames since the last reset that the model did not process
        self.unmodelled = False
        # counters checked by their rise: address -> (expected value, optional events)
        self.rise_base = {}

    # -------------------------------------------------------------------------
    # Host accesses
    # -------------------------------------------------------------------------

    def comment(self, text):
        self.host.append(f"C {text}")
        self.notes.append(text)

    def write(self, addr, data, strb=0xF, expect=None):
        resp = self.engine.write(addr, data & 0xFFFFFFFF, strb)
        if expect is not None and expect != resp:
            raise AssertionError(f"{self.name}: write 0x{addr:04x} model gives {resp}, "
                                 f"test expects {expect}")
        self.host.append(f"W {addr:04x} {data & 0xFFFFFFFF:08x} {strb:x} {resp}")
        self.budget += 20
        return resp

    def read(self, addr, label, mask=0xFFFFFFFF, resp=regs.OKAY, value=None):
        if value is None:
            value = self.engine.read(addr) if resp == regs.OKAY else 0
        label = label.replace(" ", "_")
        self.host.append(f"R {addr:04x} {value & mask:08x} {mask:08x} {resp} {label}")
        self.budget += 20

    def timed_write(self, addr, data, limit, label, strb=0xF, expect=None):
        """A write whose response must be presented at most limit cycles after the
        access was taken."""
        resp = self.engine.write(addr, data & 0xFFFFFFFF, strb)
        if expect is not None and expect != resp:
            raise AssertionError(f"{self.name}: write 0x{addr:04x} model gives {resp}, "
                                 f"test expects {expect}")
        label = label.replace(" ", "_")
        self.host.append(f"L W {addr:04x} {data & 0xFFFFFFFF:08x} 0 {strb:x} {resp} {limit} "
                         f"{label}")
        self.budget += 20
        return resp

    def timed_read(self, addr, limit, label, mask=0xFFFFFFFF, resp=regs.OKAY, value=None):
        if value is None:
            value = self.engine.read(addr) if resp == regs.OKAY else 0
        label = label.replace(" ", "_")
        self.host.append(f"L R {addr:04x} {value & mask:08x} {mask:08x} 0 {resp} {limit} "
                         f"{label}")
        self.budget += 20

    def write_retried(self, addr, data, label, least=0, timeout=20000):
        """A write that the block refuses with SLVERR for a time that the model does not
        follow. The testbench repeats it until it gets OKAY, which must follow at least
        `least` refusals, and the model applies it once."""
        resp = self.engine.write(addr, data & 0xFFFFFFFF)
        if resp != regs.OKAY:
            raise AssertionError(f"{self.name}: write 0x{addr:04x} model gives {resp}, "
                                 f"a retried write must end with OKAY")
        label = label.replace(" ", "_")
        self.host.append(f"U {addr:04x} {data & 0xFFFFFFFF:08x} {least} {timeout} {label}")
        self.budget += timeout
        return resp

    def read_rise(self, addr, label, low, high):
        """Reads a counter whose rise since its last read_rise, or since reset, must lie
        between low and high."""
        label = label.replace(" ", "_")
        self.host.append(f"D {addr:04x} 5 {label} {low} {high}")
        self.budget += 20

    def poll(self, addr, mask, value, timeout=200000, label="poll"):
        label = label.replace(" ", "_")
        self.host.append(f"P {addr:04x} {mask:08x} {value:08x} {timeout} {label}")
        self.budget += timeout

    def report(self, addr, label, check=0, bound=None):
        """Reads a register whose value depends on timing and prints it; check 1
        requires a nonzero value, check 2 the number of signals missing from the
        loose groups, and check 6 a value above 0 and below bound."""
        label = label.replace(" ", "_")
        suffix = "" if bound is None else f" {bound}"
        self.host.append(f"D {addr:04x} {check} {label}{suffix}")
        self.budget += 20

    def bubbles_none(self):
        """True when no wait on the active slot's banks can reach BUBBLE_INTERVAL
        cycles since the last reset. Only trees occupy those banks, 128 / LANES issue
        cycles for each evaluation, and a host read waits another 128 / LANES + 16
        cycles, so fewer evaluations than fill the interval with that margin take no
        bubble. Without the scrub and without host reads or write-backs of the active
        slot's banks nothing waits at all."""
        if self.unmodelled:
            return False
        engine = self.engine
        issue = 128 // self.lanes
        limit = (BUBBLE_INTERVAL - issue - 16) // issue - 1
        evaluations = engine.counters[regs.COUNTER_ID["EVALUATIONS"]]
        if evaluations <= limit:
            return True
        return engine.scrub_evaluations <= limit and not engine.active_bank_access

    def check_bubbles(self, label, nonzero=False):
        """SCRUB_BUBBLES of the last STATS_SNAPSHOT: 0 where no bubble can be taken,
        otherwise at most one per BUBBLE_INTERVAL cycles from the first input beat
        after reset to the snapshot, and nonzero when asked."""
        addr = regs.counter_addr("SCRUB_BUBBLES")
        if not nonzero and self.bubbles_none():
            self.read(addr, f"{label} SCRUB_BUBBLES, none taken")
            return
        check = BUBBLE_BOUND_NONZERO if nonzero else BUBBLE_BOUND
        label = f"{label} SCRUB_BUBBLES".replace(" ", "_")
        self.host.append(f"D {addr:04x} {check} {label} {BUBBLE_INTERVAL}")
        self.budget += 20

    def scrub_watch(self, timeout, arrays, bound=None, open_arrays=(), limit=0, scaled=(),
                    scale=1):
        """Arrays in open_arrays may stay incomplete: the watch then ends once the others
        have passed and bound cycles have run, and the test fails. The passes of the
        arrays in scaled are multiplied by scale, and the longest pass must not exceed
        limit cycles (0 checks nothing)."""
        mask = sum(1 << a for a in arrays)
        open_mask = sum(1 << a for a in open_arrays)
        scale_mask = sum(1 << a for a in scaled)
        bound = timeout if bound is None else bound
        self.host.append(f"Z {timeout} {mask:08x} {regs.SCRUB_PASSES:04x} "
                         f"{regs.SCRUB_PASSES_ARRAY:04x} {bound} {open_mask:08x} "
                         f"{limit} {scale_mask:08x} {scale}")
        self.budget += timeout

    def idle(self, cycles):
        self.engine.settle()
        self.mac_time += cycles
        self.host.append(f"I {cycles}")
        self.budget += cycles

    def host_timing(self, aw_delay, w_delay, b_delay, r_delay):
        """Cycles by which the host holds back AW, W, bready and rready from now on."""
        self.host.append(f"A {aw_delay} {w_delay} {b_delay} {r_delay}")

    def irq_pin(self, label):
        level = int(bool(self.engine.read(regs.IRQ_STATUS) & self.engine.irq_enable))
        self.host.append(f"Y {level} {label.replace(' ', '_')}")

    def sink(self, mode, percent=100, seed=1):
        self.engine.set_sink_stalled(mode == SINK_STALLED)
        self.host.append(f"K {mode} {percent} {seed}")

    def wait_records(self, timeout=100000):
        self.host.append(f"Q {timeout} {len(self.engine.records)}")
        self.budget += timeout // 4

    # -------------------------------------------------------------------------
    # Frames
    # -------------------------------------------------------------------------

    def send(self, frames, wait=True, process=True):
        if self.engine.fifo_stalled and process:
            self.engine.hit("sink_stalled_traffic")
        """process=False: the frames are cut by a reset and never reach the model."""
        self.batch += 1
        if not process:
            self.unmodelled = True
        for frame in frames:
            frame.index = len(self.frames)
            frame.batch = self.batch
            self.frames.append(frame)
            if process:
                self._space_evaluations(frame)
            self.budget += 3 * (len(frame.data) // 8 + 12) + frame.idle
        self.host.append(f"S {self.batch}")
        if wait:
            self.host.append(f"T {self.batch}")
        return self.batch

    def _space_evaluations(self, frame):
        """Delays a frame until the tree issue has caught up with the evaluations of
        the frames before it, so that no test fills the evaluation queue."""
        start = self.mac_time + frame.idle
        if self.issue_free > start and self.spacing:
            extra = math.ceil(self.issue_free - start)
            frame.idle += extra
            start += extra
        before = self.engine.counters[regs.COUNTER_ID["EVALUATIONS"]]
        self.engine.process_frame(frame)
        evaluations = self.engine.counters[regs.COUNTER_ID["EVALUATIONS"]] - before
        self.issue_free = max(self.issue_free, start) + evaluations * self.issue_interval
        self.mac_time = start + (len(frame.data) + 24) / 3.90625

    def write_in_packet(self, frame, message, addr, data):
        """A write that the host makes while frame is sent and that the model applies
        before message `message` of its packet. It goes on the host port when
        issue_in_packet is called, which the test places in time with wait_beat, and the
        test must leave a margin of many messages on both sides. Call it before send."""
        frame.writes = getattr(frame, "writes", {})
        frame.writes.setdefault(message, []).append(dict(addr=addr, data=data))

    def issue_in_packet(self, frame, message):
        for entry in frame.writes[message]:
            if "resp" not in entry:
                raise AssertionError(f"{self.name}: the packet ended before message {message}")
            self.host.append(f"W {entry['addr']:04x} {entry['data'] & 0xFFFFFFFF:08x} f "
                             f"{entry['resp']}")
            self.budget += 20

    def wait_sent(self, batch):
        self.host.append(f"T {batch}")

    def wait_beat(self, frame, beat):
        self.host.append(f"M {frame.index} {beat}")

    # -------------------------------------------------------------------------
    # Reset
    # -------------------------------------------------------------------------

    def held_write(self, addr, data):
        """A write that must still wait for initialization when the next reset abandons
        it, so it never takes effect."""
        self.host.append(f"H {addr:04x} {data & 0xFFFFFFFF:08x}")

    def held_command(self, addr, data):
        """A write presented while the host program goes on; it takes effect when the
        block answers it (see held_pending and held_answer)."""
        self.held_response = self.engine.write(addr, data & 0xFFFFFFFF)
        self.host.append(f"H {addr:04x} {data & 0xFFFFFFFF:08x}")

    def held_pending(self, label):
        self.host.append(f"J 0 0 0 {label.replace(' ', '_')}")

    def held_answer(self, label, timeout=40000):
        self.host.append(f"J 1 {self.held_response} {timeout} {label.replace(' ', '_')}")
        self.budget += timeout

    def reset(self, low_cycles, probe, beats=0):
        """Reset in mid-traffic; probe 0 presents an access in the first cycle after the
        internal reset ends, probe 1 holds it from the release of rst_ni. beats one-beat
        frames follow seven that fall in reset, from the first cycle after it; the input
        must be idle then."""
        self.engine.hit("reset_mid_traffic" if probe == 0 else "reset_probe_held")
        self.phases.append(self.engine.records)
        self.engine.reset()
        self.unmodelled = False
        self.rise_base = {}
        self.host.append(f"X {low_cycles} {probe} {beats}")
        self.budget += low_cycles + beats + 100
        # the probe writes COMMAND_ARG
        self.engine.command_arg = 0x00C0FFEE
        if beats:
            # taken before initialization is done, so every one is dropped
            self.engine.hit("reset_first_cycle_beat")
            self.engine.count("FRAMES", beats)
            self.engine.count("DROP_NOT_READY", beats)

    # -------------------------------------------------------------------------
    # Common sequences
    # -------------------------------------------------------------------------

    def wait_init(self):
        self.poll(regs.STATUS, regs.STATUS_INIT_DONE, regs.STATUS_INIT_DONE, 40000,
                  "STATUS.INIT_DONE")
        self.engine.initializing = False

    def set_enable(self, enable):
        self.write(regs.CTRL, int(enable))
        if not enable:
            self.poll(regs.STATUS, regs.STATUS_IDLE, regs.STATUS_IDLE, 100000, "STATUS.IDLE")
            self.engine.settle()

    def model_command(self, code):
        return self.write(regs.MODEL_CMD, code)

    def load_model(self, slot, image, inject=None):
        """Writes every non-zero word of the image into slot; inject maps a word key
        (tree, index, leaf) to an ECC_INJECT value armed just before that write."""
        inject = inject or {}
        base = self.engine.slots[slot].image
        for tree in range(128):
            for index in range(63):
                key = (tree, index, False)
                threshold = image.threshold[tree][index]
                ctrl = image.ctrl[tree][index]
                same = (threshold == base.threshold[tree][index] and ctrl == base.ctrl[tree][index])
                if same and key not in inject:
                    continue
                if key in inject:
                    self.write(regs.ECC_INJECT, inject[key])
                self.write(regs.MODEL_ADDR, regs.encode_model_addr(slot, tree, index, False))
                self.write(regs.MODEL_DATA0, threshold)
                self.write(regs.MODEL_DATA1, ctrl)
                self.model_command(regs.MCMD_WRITE)
            for index in range(64):
                key = (tree, index, True)
                value = image.leaf[tree][index]
                if value == base.leaf[tree][index] and key not in inject:
                    continue
                if key in inject:
                    self.write(regs.ECC_INJECT, inject[key])
                self.write(regs.MODEL_ADDR, regs.encode_model_addr(slot, tree, index, True))
                self.write(regs.MODEL_DATA0, value)
                self.model_command(regs.MCMD_WRITE)

    def verify(self, expect_pass=True, crc=None, wait=True):
        slot = self.engine.slots[1 - self.engine.active_slot]
        self.write(regs.MODEL_CRC, slot.image.crc() if crc is None else crc)
        self.model_command(regs.MCMD_VERIFY)
        if wait:
            self.verify_wait(expect_pass)

    def verify_wait(self, expect_pass):
        self.engine.finish_verify()
        self.poll(regs.MODEL_STATUS, regs.MST_VERIFY_DONE | regs.MST_BUSY, regs.MST_VERIFY_DONE,
                  200000, "MODEL_STATUS.VERIFY_DONE")
        if self.engine.verify_pass != expect_pass:
            raise AssertionError(f"{self.name}: model verify outcome differs from the test")
        self.read(regs.MODEL_STATUS, "MODEL_STATUS after verify",
                  mask=regs.MST_VERIFY_PASS | regs.MST_VERIFIED0 | regs.MST_VERIFIED1)
        self.read(regs.MODEL_CRC_RESULT, "MODEL_CRC_RESULT after verify")

    def activate(self):
        self.model_command(regs.MCMD_ACTIVATE)
        self.read(regs.MODEL_STATUS, "MODEL_STATUS after activate",
                  mask=regs.MST_ACTIVATE_PENDING | regs.MST_ACTIVATE_REFUSED)

    def host_command(self, code, symbol):
        self.write(regs.COMMAND_ARG, symbol)
        self.write(regs.COMMAND, code)
        self.poll(regs.COMMAND_STATUS, 1, 0, 100000, "COMMAND_STATUS.BUSY")

    def host_clear(self, symbol, settle=1000):
        """Packets whose last beat came settle cycles or more before the command are
        ordered before it, and the next batch is sent after BUSY falls."""
        if settle:
            self.idle(settle)
        self.host_command(regs.CMD_HOST_CLEAR, symbol)

    def check_state(self, symbol, label, settle=1000):
        if settle:
            self.idle(settle)
        self.host_command(regs.CMD_HOST_READ, symbol)
        result = self.engine.host_result
        self.read(regs.STATE_VALID, f"{label} STATE_VALID")
        if result is None:
            return
        self.read(regs.STATE_EPOCH, f"{label} STATE_EPOCH")
        for w in range(STATE_WORDS):
            self.read(regs.STATE_WORD + 4 * w, f"{label} STATE_WORD[{w}]")

    def check_counters(self, label="counter", reported=()):
        """Counters named in reported depend on timing and are printed, not compared."""
        counters = dict(zip(regs.COUNTER_NAMES, self.engine.counters))
        drops = sum(value for name, value in counters.items() if name.startswith("DROP_"))
        if counters["FRAMES"] != counters["PACKETS"] + drops or counters["PACKETS"] != (
                counters["PKT_COMMITTED"] + counters["PKT_ABORTED"] + counters["PKT_DUPLICATE"]):
            raise AssertionError(f"{self.name}: model counters break the identities of the "
                                 f"counter table: {counters}")
        self.write(regs.COMMAND, regs.CMD_STATS_SNAPSHOT)
        for index, name in enumerate(regs.COUNTER_NAMES):
            if name == "SCRUB_BUBBLES":
                self.check_bubbles(label)
            elif name in reported:
                self.report(regs.COUNTER_BASE + 4 * index, f"{label} {name}")
            else:
                self.read(regs.COUNTER_BASE + 4 * index, f"{label} {name}")
        self.read(regs.COUNTER_BASE + 4 * 40, f"{label} unused id 40")
        self.read(regs.COUNTER_BASE + 4 * 63, f"{label} unused id 63")

    def check_sequence(self, partitions):
        for p in partitions:
            self.read(regs.sequence_addr(p, 0), f"EXPECTED_LO[{p}]")
            self.read(regs.sequence_addr(p, 4), f"EXPECTED_HI[{p}]")
            self.read(regs.sequence_addr(p, 8), f"EPOCH[{p}]")
            self.read(regs.sequence_addr(p, 12), f"SYNCED[{p}]")

    # -------------------------------------------------------------------------
    # Output
    # -------------------------------------------------------------------------

    def finish(self):
        self.host.append("E")

    def write_files(self, out):
        os.makedirs(out, exist_ok=True)
        phases = self.phases + [self.engine.records]
        marked = set()
        for records in phases:
            for record in records:
                if record.mark is not None:
                    marked.add(record.mark)

        with open(os.path.join(out, "frames.txt"), "w") as f:
            for frame in self.frames:
                beats = frame.beats()
                f.write(f"F {frame.index} {frame.batch} {frame.mode} {frame.idle} {len(beats)}\n")
                for k, (data, keep, last, user) in enumerate(beats):
                    mark = int((frame.index, k) in marked)
                    f.write(f"B {data:016x} {keep:02x} {int(last)} {int(user)} {mark}\n")

        with open(os.path.join(out, "host.txt"), "w") as f:
            f.write("\n".join(self.host) + "\n")

        with open(os.path.join(out, "records.txt"), "w") as f:
            for phase, records in enumerate(phases):
                for record in records:
                    mark = -1 if record.mark is None else record.mark[0] * 256 + record.mark[1]
                    f.write(f"{phase} {record.beat0:016x} {record.beat1:016x} {mark} "
                            f"{record.group}\n")

        with open(os.path.join(out, "limits.txt"), "w") as f:
            f.write(f"watchdog {self.budget * 2 + 100000}\n")
            f.write(f"phases {len(phases)}\n")
            for group, limit in sorted(self.limits.items()):
                f.write(f"latency_limit {group} {limit}\n")
            for group in sorted(self.loose_groups):
                f.write(f"loose_group {group}\n")

        with open(os.path.join(out, "cover.txt"), "w") as f:
            for name, hits in sorted(self.engine.cover.items()):
                f.write(f"{name} {hits}\n")

        with open(os.path.join(out, "expected.log"), "w") as f:
            f.write(f"test {self.name} lanes {self.lanes} instruments {self.instruments}\n")
            for note in self.notes:
                f.write(f"note {note}\n")
            for evaluation in self.engine.evaluations:
                score = "-" if evaluation.score is None else f"{evaluation.score:08x}"
                f.write(f"eval packet {evaluation.pkt_id} message {evaluation.msg_index} "
                        f"instrument {evaluation.instrument} score {score} "
                        f"flags {evaluation.flags:02x} {evaluation.outcome}\n")
            for phase, records in enumerate(phases):
                for record in records:
                    f.write(f"record phase {phase} {record.beat0:016x} {record.beat1:016x} "
                            f"{record.note}\n")
            for index, name in enumerate(regs.COUNTER_NAMES):
                f.write(f"counter {name} {self.engine.counters[index]}\n")
