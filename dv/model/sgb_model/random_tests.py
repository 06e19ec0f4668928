# =============================================================================
# random_tests.py : random top-level tests and measured targets
# =============================================================================

import random
from pathlib import Path

from . import fp
from . import profile as pf
from . import regs
from .frames import MODE_BURST, MODE_FLOOD, MODE_LINE, Message
from .scenario import SINK_RANDOM, SINK_READY
from .tests import ALWAYS_HIGH, NEVER, TESTS, mixed_32, same_partition, test, thresholds

SCRUBBED = (regs.ARR_FILTER, regs.ARR_TYPE, regs.ARR_FIELD, regs.ARR_SYMBOL, regs.ARR_STATE,
            regs.ARR_UPDATE, regs.ARR_FEATURE, regs.ARR_NODE, regs.ARR_LEAF,
            regs.ARR_THRESHOLD, regs.ARR_MAP)

# -----------------------------------------------------------------------------
# Random traffic
# -----------------------------------------------------------------------------


class Traffic:
    """Random packets of three partitions. Evaluating messages start 32 bytes apart or
    more at full size (128 bytes reduced), so no evaluation finds the queue full."""

    def __init__(self, sc, rng, items, feed):
        self.sc = sc
        self.rng = rng
        self.items = items
        self.feed = feed
        self.spacing = 32 * 16 // sc.lanes
        self.by_partition = {p: [item for item in items if item.partition == p]
                             for p in range(3)}

    def messages(self, partition, count, burst=False, exclude=()):
        rng = self.rng
        group = [item for item in self.by_partition[partition] if item not in exclude]
        messages = []
        since_eval = self.spacing
        evaluations = 0
        for _ in range(count):
            item = rng.choice(group)
            roll = rng.random()
            if roll < 0.08:
                messages.append(pf.snapshot(item, rng))
            elif roll < 0.16:
                messages.append(pf.status(item, rng))
            elif roll < 0.19:
                messages.append(Message(rng.choice([0, 11, 15, 99]), rng.randint(16, 64)))
            elif roll < 0.21:
                messages.append(pf.quote(pf.Instrument(rng.randint(0, 70000), 0, 0), rng))
            elif roll < 0.22:
                other = rng.choice(self.by_partition[(partition + 1) % 3])
                messages.append(pf.quote(other, rng))
            else:
                kind = rng.choice([pf.T_QUOTE, pf.T_QUOTE, pf.T_TRADE, pf.T_TICK, pf.T_WIDE])
                if (burst and evaluations >= 3) or since_eval < self.spacing:
                    messages.append(pf.status(item, rng))
                    since_eval += 16
                    continue
                messages.append(pf.evaluating(item, rng, kind))
                since_eval = pf.LENGTH[kind]
                evaluations += 1
                continue
            since_eval += len(bytes(messages[-1]))
        return messages

    def frame(self, partitions, exclude=()):
        rng = self.rng
        feed = self.feed
        partition = rng.choice(partitions)
        burst = rng.random() < 0.15
        messages = self.messages(partition, rng.randint(0, 10), burst, exclude)
        args = dict(mode=MODE_BURST if burst else MODE_LINE,
                    vlan=rng.choice([None, None, None, 10]), idle=rng.choice([0, 0, 0, 40]))
        roll = rng.random()
        if roll < 0.08:
            return feed.frame(partition, messages, tuser=True, advance=False, **args)
        if roll < 0.12:
            return feed.frame(partition, messages, trailer=bytes(4), advance=False, **args)
        if roll < 0.16:
            start = feed.next[partition] - 1
            frame = feed.frame(partition, messages, advance=False, sequence=start, **args)
            feed.next[partition] = max(feed.next[partition], start + len(messages))
            return frame
        if roll < 0.20:
            feed.next[partition] += rng.randint(1, 4)
            return feed.frame(partition, messages, **args)
        if roll < 0.23:
            return feed.frame(partition, messages, advance=False, chksum=0x1111, **args)
        if roll < 0.26:
            return feed.frame(partition, messages, advance=False, dport=9, **args)
        return feed.frame(partition, messages, **args)

    def batch(self, count, partitions=(0, 1, 2), exclude=()):
        return [self.frame(partitions, exclude) for _ in range(count)]


# -----------------------------------------------------------------------------
# Host actions of the random test
# -----------------------------------------------------------------------------


def variant_image(rng, image):
    """The image with a few thresholds and leaves changed, so that scores move."""
    image = image.copy()
    for _ in range(12):
        tree = rng.choice([0, 1] + [2 + (k * 3) % 126 for k in range(40)])
        if rng.random() < 0.5:
            index = rng.randint(0, 2)
            low, high = pf.TREE_FEATURES.get(image.ctrl[tree][index] & 0x3F, (-1.0, 1.0))
            image.threshold[tree][index] = fp.from_float(rng.uniform(low, high))
        else:
            image.leaf[tree][rng.choice([0, 15, 16, 31, 32, 47, 48, 63])] = fp.from_float(
                rng.uniform(-0.125, 0.125))
    image.touch()
    return image


def random_pair(rng, item):
    return rng.choice([ALWAYS_HIGH, NEVER, (fp.from_float(item.upper), fp.from_float(item.lower)),
                       (fp.from_float(0.05), fp.from_float(-0.05))])


def settle(sc):
    """Every evaluation of the frames sent so far has left the tree array."""
    sc.wait_records()
    sc.idle(500)


def inject_correctable(sc, rng, items):
    """Arms a single-bit flip and makes the write that takes it, where one follows."""
    array = rng.choice([regs.ARR_FILTER, regs.ARR_SYMBOL, regs.ARR_STATE, regs.ARR_THRESHOLD])
    sc.comment(f"correctable error injected into array {array}")
    sc.write(regs.ECC_INJECT, regs.encode_inject(array, rng.randint(0, 31), 0, False))
    item = rng.choice(items)
    if array == regs.ARR_FILTER:
        address, port = pf.FILTERS[0]
        sc.write(regs.filter_addr(0), address)
        sc.write(regs.filter_port(0), port | 1 << 31)
    elif array == regs.ARR_SYMBOL:
        pf.map_symbol(sc, item.symbol, item.slot, item.partition)
    elif array == regs.ARR_THRESHOLD:
        settle(sc)
        thresholds(sc, item, random_pair(rng, item))
    # a STATE flip is taken by the next commit or host clear
    return array


class ModelSlots:
    """Loads, verifies, activates and reverts model slots between and during packets."""

    def __init__(self, sc, rng):
        self.sc = sc
        self.rng = rng
        self.ready = False
        self.verifying = False
        self.injected = set()
        self.loads = 1

    def reset(self):
        self.ready = False
        self.verifying = False

    def inactive(self):
        return 1 - self.sc.engine.active_slot

    def load(self):
        sc = self.sc
        rng = self.rng
        slot = self.inactive()
        self.loads -= 1
        settle(sc)
        image = variant_image(rng, sc.engine.slots[sc.engine.active_slot].image)
        inject = {}
        if rng.random() < 0.5:
            leaf = rng.random() < 0.5
            array = regs.ARR_LEAF if leaf else regs.ARR_NODE
            key = (rng.choice([0, 1]), rng.randint(0, 62), leaf)
            inject[key] = regs.encode_inject(array, rng.randint(0, 31), 0, False)
            self.injected.add(array)
        sc.comment(f"new image into slot {slot}")
        sc.load_model(slot, image, inject=inject)
        if rng.random() < 0.5:
            sc.verify(True)
            self.ready = True
        else:
            sc.comment("verify walk during the next batch")
            sc.verify(wait=False)
            self.verifying = True

    def verified(self):
        if self.verifying:
            self.sc.verify_wait(True)
            self.verifying = False
            self.ready = True

    def activate(self, where="between packets"):
        self.sc.comment(f"activate {where}")
        self.sc.activate()
        self.ready = False

    def revert(self):
        sc = self.sc
        engine = sc.engine
        slot = engine.slots[self.inactive()]
        if engine.pending is not None or not slot.verified or slot.retired:
            return
        sc.comment("revert between packets")
        sc.model_command(regs.MCMD_REVERT)
        sc.read(regs.MODEL_STATUS, "MODEL_STATUS after revert",
                mask=regs.MST_ACTIVATE_PENDING | regs.MST_ACTIVATE_REFUSED)


def overrun_and_reset(sc, rng, traffic, items):
    """Frames above line rate overrun the ingress buffer. The block is then reset in
    mid-traffic, so none of these frames reaches the model."""
    sc.wait_records()
    sc.comment("16-byte messages at one beat per cycle overrun the ingress buffer")
    item = rng.choice(items)
    flood = [traffic.feed.frame(item.partition, [pf.status(item, rng) for _ in range(91)],
                                mode=MODE_FLOOD) for _ in range(8)]
    sc.send(flood, process=False)
    sc.idle(3000)
    sc.write(regs.COMMAND, regs.CMD_STATS_SNAPSHOT)
    sc.report(regs.counter_addr("PKT_OVERRUN"), "PKT_OVERRUN after the flood", check=1)
    for name in ("FRAMES", "PACKETS", "DROP_NOT_READY", "PKT_COMMITTED", "MESSAGES"):
        sc.report(regs.counter_addr(name), f"{name} after the flood")
    # updates only, so that no record of the cut traffic is expected
    cut = [traffic.feed.frame(item.partition, [pf.status(item, rng) for _ in range(91)],
                              mode=MODE_FLOOD) for _ in range(3)]
    sc.send(cut, wait=False, process=False)
    beat = rng.randint(0, 120)
    sc.wait_beat(cut[-1], beat)
    # the last frame sends one beat per cycle, so its tail either ends in reset or
    # arrives after it and counts as a frame dropped for DROP_NOT_READY
    remaining = len(cut[-1].beats()) - beat
    tail = rng.random() < 0.5
    low = rng.randint(20, remaining - 20) if tail else remaining + rng.randint(20, 100)
    sc.comment("reset in mid-traffic" + (", the frame tail arriving after it" if tail else ""))
    sc.reset(low, rng.randint(0, 1))
    if tail:
        sc.engine.count("FRAMES")
        sc.engine.count("DROP_NOT_READY")
    sc.read(regs.COMMAND_ARG, "COMMAND_ARG written by the first access")


def bring_up(sc, rng, items, image):
    """After a reset no model is loaded, so evaluations are suppressed until a later
    load. A verify walk takes about 37,000 cycles, which this saves."""
    if image is None:
        sc.wait_init()
        pf.configure(sc, items)
        sc.set_enable(True)
    else:
        pf.bring_up(sc, items, image=image)
    for item in rng.sample(items, 3):
        thresholds(sc, item, ALWAYS_HIGH)


def random_test(sc, seed):
    rng = random.Random(seed)
    items = pf.instruments(10, sc.instruments, seed=seed)
    feed = pf.Feed(start=rng.randint(0, 2**40))
    traffic = Traffic(sc, rng, items, feed)
    slots = ModelSlots(sc, rng)
    bring_up(sc, rng, items, pf.model_image(seed + 100, full_trees=1, sparse_trees=24))
    percent = rng.choice([50, 70, 90])
    sc.sink(SINK_RANDOM, percent, seed)
    injected = set(slots.injected)
    batches = 8
    reset_batch = rng.randint(2, batches - 2)

    for batch in range(batches):
        if batch == reset_batch:
            overrun_and_reset(sc, rng, traffic, items)
            slots.reset()
            bring_up(sc, rng, items, None)

        # between batches
        if not slots.ready and slots.loads and rng.random() < 0.35:
            slots.load()
        elif slots.ready and rng.random() < 0.5:
            slots.activate()
        elif rng.random() < 0.2:
            slots.revert()
        if rng.random() < 0.35:
            injected.add(inject_correctable(sc, rng, items))
        if rng.random() < 0.3:
            settle(sc)
            item = rng.choice(items)
            sc.comment("threshold write between packets")
            thresholds(sc, item, random_pair(rng, item))
        if rng.random() < 0.4:
            sc.host_clear(rng.choice(items).symbol)
        if rng.random() < 0.4:
            sc.check_state(rng.choice(items).symbol, "state between batches")

        # during the batch
        count = rng.randint(4, 10)
        event = rng.choice(["none", "threshold", "clear", "read"]
                           + (["activate"] if slots.ready else []))
        if event == "activate":
            partition = rng.randint(0, 2)
            long_packet = feed.frame(partition, traffic.messages(partition, 40))
            sent = sc.send([long_packet], wait=False)
            sc.wait_beat(long_packet, len(long_packet.beats()) // 3)
            slots.activate("in the middle of a packet")
            sc.wait_sent(sent)
            sc.send(traffic.batch(count))
        elif event == "none":
            sc.send(traffic.batch(count))
        else:
            # the instrument, and for a clear its partition, is absent from the batch
            item = rng.choice(items)
            partitions = tuple(p for p in range(3) if p != item.partition or event != "clear")
            frames = traffic.batch(count, partitions, exclude=(item,))
            frames[0].idle += 1000
            sent = sc.send(frames, wait=False)
            sc.wait_beat(frames[1], 0)
            if event == "threshold":
                sc.comment("threshold write during packets")
                thresholds(sc, item, random_pair(rng, item))
            elif event == "clear":
                sc.comment("host clear during packets")
                sc.host_clear(item.symbol, settle=0)
            else:
                sc.comment("host read during packets")
                sc.check_state(item.symbol, "state during packets", settle=0)
            sc.wait_sent(sent)
        slots.verified()
        injected |= slots.injected

    sc.wait_records()
    sc.sink(SINK_READY)
    sc.set_enable(False)
    sc.check_counters()
    sc.check_sequence((0, 1, 2))
    for item in items:
        sc.check_state(item.symbol, f"state of symbol {item.symbol}", settle=0)
    for array in SCRUBBED:
        sc.read(regs.ecc_uncorrectable_addr(array), f"ECC_UNCORRECTABLE[{array}]", value=0)
    for array in sorted(injected):
        sc.report(regs.ecc_corrected_addr(array), f"ECC_CORRECTED[{array}]")
    sc.finish()


SEEDS = Path(__file__).resolve().parents[2] / "tests" / "cases" / "random_seeds.txt"


def _random_seeds():
    for line in SEEDS.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            yield int(line)


for _seed in _random_seeds():
    TESTS[f"test_random_{_seed}"] = (lambda seed: lambda sc: random_test(sc, seed))(_seed)


# -----------------------------------------------------------------------------
# Measured targets
# -----------------------------------------------------------------------------


@test
def test_latency_16b_frames(sc):
    rng = random.Random(26)
    items = same_partition(sc, 3)
    feed = pf.Feed()
    pf.bring_up(sc, items)
    for item in items:
        thresholds(sc, item, ALWAYS_HIGH)
    sc.spacing = False
    sc.loose_groups.add(4)
    sc.comment("group 4: full frames of 91 16-byte evaluating messages back to back at line rate")
    sc.send([feed.frame(0, [pf.tick(items[i % 3], rng) for i in range(91)], group=4)
             for _ in range(6)])
    sc.comment("an isolated message after the queue has drained")
    sc.send([feed.frame(0, [pf.quote(items[0], rng)], idle=2000, group=1)])
    sc.wait_records()
    sc.set_enable(False)
    sc.check_counters(reported=("EVAL_DROPPED", "SIGNALS"))
    sc.report(regs.counter_addr("EVAL_DROPPED"), "EVAL_DROPPED", check=2)
    sc.check_sequence((0,))
    for item in items:
        sc.check_state(item.symbol, f"state of symbol {item.symbol}", settle=0)
    sc.finish()


def scrub_measure(sc, frame_messages, bubbles=False):
    """Unmodelled traffic while the testbench times two increments of every scrub pass
    counter. Only the scrub passes and the counters below are read. The instrument
    arrays are scaled to the full configuration by their number of words, and the
    longest scaled pass is held to the scrub figure."""
    rng = random.Random(27)
    items = pf.instruments(16, sc.instruments)
    feed = pf.Feed()
    pf.bring_up(sc, items)
    for item in items:
        thresholds(sc, item, NEVER)
    sc.read(regs.SCRUB_INTERVAL, "SCRUB_INTERVAL at its reset value")
    frames = []
    for k in range(SCRUB_FRAMES):
        partition = k % 3
        group = [item for item in items if item.partition == partition]
        frames.append(feed.frame(partition, frame_messages(rng, group, k)))
    sc.send(frames, wait=False, process=False)
    sc.wait_beat(frames[4], 0)
    sc.scrub_watch(SCRUB_FRAMES * 390, SCRUBBED, limit=SCRUB_LIMIT, scaled=INSTRUMENT_ARRAYS,
                   scale=FULL_INSTRUMENTS // sc.instruments)
    sc.write(regs.COMMAND, regs.CMD_STATS_SNAPSHOT)
    for name in ("PKT_COMMITTED", "EVALUATIONS", "EVAL_DROPPED"):
        sc.report(regs.counter_addr(name), name)
    sc.check_bubbles("run", nonzero=bubbles)
    sc.finish()


def line_rate_messages(rng, group, k):
    return [mixed_32(group[(i * 7 + k) % len(group)], rng, i) for i in range(45)]


@test
def test_scrub_line_rate(sc):
    sc.comment("32-byte evaluating messages at line rate in full frames, which overload the "
               "reduced tree array four times")
    scrub_measure(sc, line_rate_messages, bubbles=True)


def issue_load_messages(rng, group, k):
    messages = []
    for i in range(11):
        messages.append(mixed_32(group[(i * 7 + k) % len(group)], rng, i))
        messages += [pf.status(group[(i + j) % len(group)], rng) for j in range(6)]
    return messages + [pf.status(group[j], rng) for j in range(3)]


@test
def test_scrub_issue_load(sc):
    sc.comment("11 evaluating messages in each full frame at line rate, so that the tree "
               "array is busy for about 90% of its issue cycles, as at full size")
    scrub_measure(sc, issue_load_messages)


@test
def test_scrub_full_rate(sc):
    if sc.lanes != 16:
        raise ValueError("test_scrub_full_rate needs the full tree array (16 lanes)")
    sc.comment("32-byte evaluating messages at line rate in full frames, full tree array")
    scrub_measure(sc, line_rate_messages)


SCRUB_FRAMES = 7000

# Scrub figure: 10 ms at 320 MHz. STATE, THRESHOLD and MAP grow with the number of
# instruments, and every other scrubbed array has the same words in every configuration.
SCRUB_LIMIT = 3200000
FULL_INSTRUMENTS = 1024
INSTRUMENT_ARRAYS = (regs.ARR_STATE, regs.ARR_THRESHOLD, regs.ARR_MAP)
