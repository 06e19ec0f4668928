#!/usr/bin/env python3
# =============================================================================
# gen.py : framer stimulus and expected items from a packet-level model
# =============================================================================

import random
import sys
from pathlib import Path

SEED = 20261220
PARTITIONS = 16
KEEP_BYTES = 8
CUT_PARTITION = 13
MASK64 = (1 << 64) - 1

# Counter ids (counter_e). PKT_COMMITTED and PKT_ABORTED are counted where the
# packet-end token reaches the context manager, so the framer never raises them.
CNT = {
    "PKT_TUSER_ERROR": 13, "PKT_FORMAT_ERROR": 14,
    "PKT_DUPLICATE": 16, "PKT_PARTIAL_DUPLICATE": 17, "MSG_DUPLICATE": 18, "GAPS": 19,
    "MESSAGES": 20,
}

ITEM_MSG, ITEM_TOKEN, ITEM_HOST = 0, 1, 2


# =============================================================================
# Reference model of the packet format and the sequence rules
# =============================================================================

class SequenceModel:
    def __init__(self):
        self.expected = [0] * PARTITIONS
        self.synced = [0] * PARTITIONS
        self.epoch = [0] * PARTITIONS
        self.counts = {name: 0 for name in CNT}
        self.faults = []
        self.own_gaps = []
        self.declared_gaps = []

    def declare(self, part, pkt_id):
        """A gap declared after the commit of a packet that was not gapped."""
        self.epoch[part] = (self.epoch[part] + 1) & 0xFFFFFFFF
        self.counts["GAPS"] += 1
        self.declared_gaps.append((part, pkt_id))

    def packet(self, pkt):
        """Items for one packet, given its payload, usable length and status."""
        pay = pkt["payload"]
        declared = pkt["declared"]
        usable = pkt["usable"]
        failed = pkt["failed"]
        items = []

        def tag(idx, part, gapped):
            return dict(pkt_id=pkt["pkt_id"], msg_idx=idx & 0xFF, partition=part & 0xF,
                        gapped=gapped, slot=pkt["slot"])

        part_byte = pkt["part_byte"]
        fmt = False
        classified = False
        gapped = 0
        skip = 0
        done = False

        if usable >= 1 and part_byte >= PARTITIONS:
            fmt = True
        if not fmt and usable >= 16:
            classified = True
            part = pay[0]
            restart = pay[1] & 1
            count = pay[2] | (pay[3] << 8)
            seq = int.from_bytes(bytes(pay[8:16]), "little")
            if not self.synced[part] or restart:
                gapped = restart
            else:
                delta = (seq - self.expected[part]) & MASK64
                if delta >= 1 << 63:
                    delta -= 1 << 64
                if delta > 0:
                    gapped = 1
                elif delta < 0:
                    if delta + count <= 0:
                        self.counts["PKT_DUPLICATE"] += 1
                        return []
                    skip = -delta
                    self.counts["PKT_PARTIAL_DUPLICATE"] += 1
            if count == 0:
                done = declared == 16
                fmt = not done
            elif declared - 16 < 16:
                fmt = True
        elif not fmt and not failed:
            fmt = True

        if classified and not fmt:
            pos = 16
            idx = 0
            while not fmt and not done:
                if pos + 1 >= usable:
                    break
                length = pay[pos] | (pay[pos + 1] << 8)
                if length < 16 or length > 64 or pos + length > declared:
                    fmt = True
                    break
                # a message counts once its header has arrived
                if pos + 3 >= usable:
                    break
                skipped = idx < skip
                self.counts["MSG_DUPLICATE" if skipped else "MESSAGES"] += 1
                beats = (length + 7) // 8
                emitted = 0
                for b in range(beats):
                    last_byte = pos + min(8 * b + 7, length - 1)
                    if last_byte >= usable:
                        break
                    emitted += 1
                    if not skipped:
                        chunk = pay[pos + 8 * b: pos + min(8 * b + 8, length)]
                        items.append(dict(kind=ITEM_MSG, **tag(idx, part, gapped),
                                          data=chunk, keep=(1 << len(chunk)) - 1, beat=b,
                                          first=int(b == 0), last=int(b == beats - 1),
                                          commit=0, host_op=0, end=last_byte))
                if emitted < beats:
                    # the closing beat carries the bytes of the cut beat that arrived
                    if not skipped:
                        start = pos + 8 * emitted
                        chunk = pay[start:min(start + 8, pos + length, usable)]
                        items.append(dict(kind=ITEM_MSG, **tag(idx, part, gapped), data=chunk,
                                          keep=(1 << len(chunk)) - 1, beat=emitted,
                                          first=int(emitted == 0), last=1, commit=0,
                                          host_op=0))
                    break
                idx += 1
                pos += length
                if idx == count:
                    done = pos == declared
                    fmt = not done
                elif declared - pos < 16:
                    fmt = True
            if not failed and not done and not fmt:
                fmt = True

        if fmt or pkt["cut"]:
            self.counts["PKT_FORMAT_ERROR"] += 1
            # INDEX is the PARTITION byte, 0 when the payload ends before it
            index = part_byte if pkt.get("received", len(pay)) >= 1 else 0
            self.faults.append((index, pkt["pkt_id"]))
        commit = int(classified and not fmt and not failed and not pkt["tuser"]
                     and not pkt.get("ecc"))
        token_part = part_byte if usable >= 1 else 0
        items.append(dict(kind=ITEM_TOKEN, **tag(0, token_part, gapped if classified else 0),
                          data=[], keep=0, beat=0, first=0, last=0, commit=commit, host_op=0))
        # PKT_COMMITTED and PKT_ABORTED are not framer counters
        if pkt["tuser"]:
            self.counts["PKT_TUSER_ERROR"] += 1
        if commit:
            part = pay[0]
            count = pay[2] | (pay[3] << 8)
            seq = int.from_bytes(bytes(pay[8:16]), "little")
            self.expected[part] = (seq + count) & MASK64
            self.synced[part] = 1
            if gapped:
                self.epoch[part] = (self.epoch[part] + 1) & 0xFFFFFFFF
                self.counts["GAPS"] += 1
                self.own_gaps.append((part, pkt["pkt_id"]))
        return items


# =============================================================================
# Packet construction
# =============================================================================

def message(rng, length, cover, lane):
    body = [rng.randrange(256) for _ in range(length)]
    body[0] = length & 0xFF
    body[1] = length >> 8
    body[2] = rng.randrange(20)
    cover.add((lane, length))
    return body


def build_payload(rng, part, flags, seq, lengths, count=None, junk=0, sop_lane=2, cover=None):
    if count is None:
        count = len(lengths)
    hdr = [part, flags] + list(count.to_bytes(2, "little"))
    hdr += [rng.randrange(256) for _ in range(4)]
    hdr += list((seq & MASK64).to_bytes(8, "little"))
    pay = hdr
    for length in lengths:
        lane = (sop_lane + len(pay)) % 8
        if 16 <= length <= 64:
            pay += message(rng, length, cover, lane)
        else:
            body = [rng.randrange(256) for _ in range(max(length, 4))]
            body[0] = length & 0xFF
            body[1] = length >> 8
            pay += body
    pay += [rng.randrange(256) for _ in range(junk)]
    return pay


def to_beats(pay, sop_lane, status, cut=None, overrun_at=None, ecc_at=None, pad_beat=False):
    """Beats as the buffer delivers them, and the number of usable payload bytes."""
    stream = [None] * sop_lane + list(pay if cut is None else pay[:cut])
    beats = []
    for k in range(0, max(len(stream), 1), 8):
        lanes = stream[k:k + 8]
        data = 0
        keep = 0
        for i, byte in enumerate(lanes):
            if byte is not None:
                data |= byte << (8 * i)
                keep |= 1 << i
        beats.append(dict(data=data, keep=keep, ecc=0, overrun=0))
    usable = len(pay)
    failed = False
    if overrun_at is not None:
        beats = beats[:overrun_at]
        beats.append(dict(data=0, keep=0, ecc=0, overrun=1))
        usable = max(0, 8 * overrun_at - sop_lane)
        failed = True
    elif ecc_at is not None and ecc_at < len(beats):
        # The packet is processed from the words as read and aborts at its end
        for k in range(ecc_at, len(beats)):
            beats[k]["ecc"] = 1
    elif cut is not None:
        usable = cut
        failed = True
    elif pad_beat:
        beats.append(dict(data=0, keep=0, ecc=0, overrun=0))
    for k, beat in enumerate(beats):
        beat["sop"] = int(k == 0)
        beat["eop"] = int(k == len(beats) - 1)
        beat["tuser"] = status.get("tuser", 0) if beat["eop"] else 0
        beat["lenerr"] = int(cut is not None) if beat["eop"] else 0
    return beats, usable, failed


def write_items(path, expect):
    """Expected framer items, one line each, as the testbench reads them."""
    with open(path, "w") as f:
        for it in expect:
            data = 0
            for i, byte in enumerate(it["data"]):
                data |= byte << (8 * i)
            f.write("I %d %08x %d %d %d %d %016x %02x %d %d %d %d %d %d %d\n" % (
                it["kind"], it["pkt_id"], it["msg_idx"], it["partition"], it["gapped"],
                it["slot"], data, it["keep"], it["beat"], it["first"], it["last"],
                it["commit"], it["host_op"], it.get("lat", 0), it.get("order", 0)))


# =============================================================================
# Scenario
# =============================================================================

def main():
    out = Path(sys.argv[1])
    out.mkdir(parents=True, exist_ok=True)
    rng = random.Random(SEED)
    model = SequenceModel()
    cover = set()
    stim = []
    expect = []
    pkt_id = rng.randrange(1 << 32)
    kinds_seen = set()

    def add_packet(kind, latency=False, part=None, sop_lane=None, cut_at=None,
                   part_byte=None, lengths=None, pad=None, tight=False, arm=None):
        nonlocal pkt_id
        this_id = pkt_id
        if part is None:
            part = rng.randrange(PARTITIONS)
        if sop_lane is None:
            sop_lane = rng.choice([2, 6, 2, 6, rng.randrange(8)])
        nmsg = rng.choice([0, 1, 2, 3, rng.randrange(1, 12), rng.randrange(1, 30)])
        if kind == "heartbeat":
            nmsg = 0
        if latency:
            # A heartbeat whose header ends in its last beat sends its token a cycle later
            nmsg = max(nmsg, 1)
        if lengths is None:
            lengths = [rng.randrange(16, 65) for _ in range(nmsg)]
        while 16 + sum(lengths) > 1472:
            lengths.pop()
        nmsg = len(lengths)
        flags = rng.randrange(256) & ~1
        seq = model.expected[part] if model.synced[part] else rng.randrange(1 << 64)
        count = None
        junk = 0
        status = {}
        cut = overrun_at = ecc_at = None
        if part_byte is None:
            part_byte = part
        if kind == "gap":
            seq = (seq + rng.randrange(1, 6)) & MASK64
        elif kind == "dup" and nmsg:
            seq = (seq - nmsg - rng.randrange(0, 4)) & MASK64
        elif kind == "partial" and nmsg >= 2:
            seq = (seq - rng.randrange(1, nmsg)) & MASK64
        elif kind == "reset":
            flags |= 1
            seq = rng.randrange(1 << 64)
        elif kind == "bad_partition":
            part_byte = rng.randrange(16, 256)
        elif kind == "bad_length" and nmsg:
            lengths[rng.randrange(nmsg)] = rng.choice([0, 4, 15, 65, 200, 1000])
        elif kind == "leftover":
            junk = rng.randrange(1, 40)
        elif kind == "fewer" and nmsg:
            count = nmsg + rng.randrange(1, 3)
        elif kind == "past_end" and nmsg:
            lengths[-1] = min(64, lengths[-1] + rng.randrange(1, 8))
        elif kind == "tuser":
            status["tuser"] = 1
        pay = build_payload(rng, part_byte, flags, seq, lengths, count, junk, sop_lane, cover)
        declared = len(pay)
        if kind == "past_end" and nmsg:
            declared = len(pay) - rng.randrange(1, 8)
            pay = pay[:declared]
        nbeats = (sop_lane + declared + 7) // 8
        if kind == "cut":
            cut = rng.randrange(1, declared) if cut_at is None else cut_at
        elif kind == "overrun":
            overrun_at = rng.randrange(0, nbeats)
        elif kind == "ecc":
            ecc_at = rng.randrange(0, nbeats)
        beats, usable, failed = to_beats(pay, sop_lane, status, cut, overrun_at, ecc_at,
                                         pad_beat=rng.random() < 0.2 if pad is None else pad)
        slot = rng.randrange(2)
        pkt = dict(payload=pay, declared=declared, usable=usable, failed=failed,
                   tuser=status.get("tuser", 0), pkt_id=pkt_id, slot=slot,
                   part_byte=part_byte, cut=cut is not None, ecc=ecc_at is not None,
                   received=usable if cut is None else cut)
        items = model.packet(pkt)
        if latency:
            # Each item leaves two cycles after the beat that completes it, one more
            # for a second item of the same beat
            first_beat = sum(1 for line in stim if line.startswith("B"))
            order = {}
            for it in items:
                k = (sop_lane + it["end"]) // 8 if "end" in it else len(beats) - 1
                it["lat"] = first_beat + k + 1
                it["order"] = order.get(k, 0)
                order[k] = it["order"] + 1
        expect.extend(items)
        for k, beat in enumerate(beats):
            gap = 0 if latency or tight else rng.choice([0, 0, 0, 1, 2, rng.randrange(0, 6)])
            if arm is not None and k == len(beats) - 1:
                stim.append("Q %d " % len(arm) + " ".join("%d %d %08x" % d for d in arm))
            stim.append("B %d %016x %02x %d %d %08x %d %d %d %d %d %d" % (
                gap, beat["data"], beat["keep"], beat["sop"], beat["eop"], pkt_id, slot,
                declared, beat["tuser"], beat["lenerr"], beat["overrun"], beat["ecc"]))
        kinds_seen.add(kind)
        pkt_id = (pkt_id + rng.randrange(1, 3)) & 0xFFFFFFFF
        return this_id

    def add_host():
        op = rng.choice([1, 2])
        symbol = rng.randrange(1 << 32)
        stim.append("H %d %d %08x" % (rng.randrange(0, 4), op, symbol))
        expect.append(dict(kind=ITEM_HOST, pkt_id=0, msg_idx=0, partition=0, gapped=0, slot=0,
                           data=list(symbol.to_bytes(4, "little")), keep=0, beat=0, first=0,
                           last=0, commit=0, host_op=op))

    kinds = (["normal"] * 12 + ["gap", "dup", "partial", "reset", "heartbeat", "tuser",
             "bad_partition", "bad_length", "leftover", "fewer", "past_end", "cut",
             "overrun", "ecc"])
    for n in range(900):
        add_packet(rng.choice(kinds) if n >= 16 else "normal")
        if rng.random() < 0.08:
            add_host()

    # Frames cut in their first beat, before, at and after the PARTITION byte, each
    # after a good packet of another partition
    for sop_lane in (2, 6):
        for size in range(0, KEEP_BYTES - sop_lane + 1):
            add_packet("normal", part=CUT_PARTITION - 7)
            add_packet("cut", part=CUT_PARTITION, sop_lane=sop_lane, cut_at=size)
        add_packet("normal", part=CUT_PARTITION - 7)
        add_packet("cut", part=CUT_PARTITION, sop_lane=sop_lane, cut_at=1, part_byte=0x9D)

    # Frames cut at every byte from the packet header to the end of message 1, so
    # that messages end, begin and are cut in the frame's last beat
    for sop_lane in (2, 6):
        for size in range(12, 16 + 20 + 24):
            add_packet("normal", part=CUT_PARTITION - 7)
            add_packet("cut", part=CUT_PARTITION, sop_lane=sop_lane, cut_at=size,
                       lengths=[20, 24])

    stim.append("L")
    for _ in range(6):
        add_packet("normal", latency=True)

    # Gap declarations queued behind faults of the framer. The last beat of
    # packet G is empty, so its token is the only item of that beat and leaves
    # in the cycle after the beat is taken, and the first beat of B, whose
    # PARTITION is out of range, follows at once. A gapped G and B give two
    # fault cycles in a row. Each declaration is given by its cycle after the
    # one in which G's last beat is taken, and its partition.
    stim.append("W")
    own_start = len(model.own_gaps)
    declared_start = len(model.declared_gaps)
    cases = [
        (((0, 3), (2, 9)), 5, "gap"),
        (((0, 11), (1, 4), (2, 11)), 11, "gap"),
        (((1, 7), (2, 2)), 7, "normal"),
    ]

    def short():
        return [rng.randrange(16, 65) for _ in range(rng.randrange(1, 3))]

    for declarations, part_g, kind_g in cases:
        ids = [add_packet("normal", part=p, tight=True, lengths=short())
               for _, p in declarations]
        add_packet("normal", part=part_g, tight=True, lengths=short())
        arm = [(offset, p, i) for (offset, p), i in zip(declarations, ids)]
        add_packet(kind_g, part=part_g, tight=True, lengths=short(), pad=True, arm=arm)
        for _, p, i in arm:
            model.declare(p, i)
        add_packet("bad_partition", tight=True, lengths=short())
        touched = sorted({p for _, p in declarations} | {part_g})
        for follow in (False, True):
            if follow:
                for p in touched:
                    add_packet("normal", part=p, tight=True, lengths=short())
            stim.append("W")
            for p in touched:
                stim.append("E %d %016x %d %08x %d" % (p, model.expected[p], model.synced[p],
                                                      model.epoch[p], model.counts["GAPS"]))
    stim.append("X %d" % len(cases))

    missing = [(lane, length) for lane in range(8) for length in range(16, 65)
               if (lane, length) not in cover]
    if missing:
        sys.exit("lane and length pairs not covered: %d" % len(missing))

    with open(out / "stim.txt", "w") as f:
        f.write("\n".join(stim) + "\n")
    write_items(out / "expect.txt", expect)
    with open(out / "faults.txt", "w") as f:
        for index, fault_pkt in model.faults:
            f.write("F %04x %08x\n" % (index, fault_pkt))
    with open(out / "gaps.txt", "w") as f:
        for part, gap_pkt in model.own_gaps[own_start:]:
            f.write("O %04x %08x\n" % (part, gap_pkt))
        for part, gap_pkt in model.declared_gaps[declared_start:]:
            f.write("D %04x %08x\n" % (part, gap_pkt))
    with open(out / "final.txt", "w") as f:
        for name, idx in CNT.items():
            f.write("C %d %d\n" % (idx, model.counts[name]))
        f.write("C 11 0\nC 12 0\n")
        for p in range(PARTITIONS):
            f.write("S %d %016x %d %08x\n" % (p, model.expected[p], model.synced[p],
                                               model.epoch[p]))
    print("packets 900, items %d, beats %d, kinds %s" % (len(expect), len(stim),
                                                         sorted(kinds_seen)))
    print("counters " + ", ".join("%s=%d" % kv for kv in model.counts.items()))


if __name__ == "__main__":
    main()
