#!/usr/bin/env python3
# =============================================================================
# gen.py : ingress buffer beats, stalls, overruns and ECC errors
# =============================================================================

import random
import sys
from pathlib import Path

SEED = 20261222
CAPACITY = 256 + 2          # RAM entries plus the two-beat output stage

# Bit positions in the stored entry (low bits first)
ENTRY_DATA0 = 0
ENTRY_OVERRUN = 64
ENTRY_LENGTH_ERROR = 65
ENTRY_TUSER_ERROR = 66
ENTRY_EOP = 79
ENTRY_SOP = 80
ENTRY_EOP_COPY0 = 93

FAULT_OVERRUN = 0x03
FAULT_ECC_CORRECTED = 0x06
FAULT_ECC_UNCORRECTED = 0x07
CNT_PKT_OVERRUN = 15
CNT_PKT_BUFFER_ECC = 35


def packet_beats(rng, pkt_id, nbeats):
    slot = rng.randrange(2)
    length = rng.randrange(16, 1473)
    tuser = int(rng.random() < 0.1)
    lenerr = int(rng.random() < 0.1)
    beats = []
    for k in range(nbeats):
        last = k == nbeats - 1
        keep = 0xFF
        if k == 0:
            keep = 0xFF & ~((1 << rng.choice([2, 6, 0])) - 1)
        if last and nbeats > 1:
            keep = rng.choice([0x00, 0x01, 0x0F, 0x7F, 0xFF])
        beats.append(dict(data=rng.randrange(1 << 64), keep=keep, sop=int(k == 0),
                          eop=int(last), pkt_id=pkt_id, slot=slot, length=length,
                          tuser=tuser if last else 0, lenerr=lenerr if last else 0,
                          overrun=0, ecc=0, ue=0, mode=1, inj=0, bit_a=0, bit_b=0, gap=0))
    return beats


def main():
    out = Path(sys.argv[1])
    out.mkdir(parents=True, exist_ok=True)
    rng = random.Random(SEED)
    stim = []
    expect = []
    counts = {CNT_PKT_OVERRUN: 0, CNT_PKT_BUFFER_ECC: 0}
    faults = {FAULT_OVERRUN: 0, FAULT_ECC_CORRECTED: 0, FAULT_ECC_UNCORRECTED: 0}
    fault_packets = []
    pkt_id = 0

    def fault(code, packet):
        faults[code] += 1
        fault_packets.append((code, packet))

    def emit(beats):
        for b in beats:
            stim.append("B %d %016x %02x %d %d %08x %d %d %d %d %d %d %d %d" % (
                b["gap"], b["data"], b["keep"], b["sop"], b["eop"], b["pkt_id"], b["slot"],
                b["length"], b["tuser"], b["lenerr"], b["mode"], b["inj"], b["bit_a"],
                b["bit_b"]))

    def expect_beat(b, **over):
        e = dict(b)
        e.update(over)
        expect.append(e)

    def plain(npkts, first_gap=0):
        nonlocal pkt_id
        for n in range(npkts):
            beats = packet_beats(rng, pkt_id, rng.choice([1, 2, 3, rng.randrange(1, 186)]))
            for b in beats:
                b["gap"] = rng.choice([0, 0, 0, 1, 2, 5])
                expect_beat(b)
            if rng.random() < 0.5:
                beats[0]["gap"] = rng.randrange(0, 4)
            if n == 0:
                beats[0]["gap"] = max(beats[0]["gap"], first_gap)
            emit(beats)
            pkt_id += 1

    def armed(kind):
        """One packet whose first beat finds the buffer empty with an injection armed."""
        nonlocal pkt_id
        beats = packet_beats(rng, pkt_id, rng.randrange(2, 6))
        pkt_id += 1
        beats[0]["gap"] = 30
        beats[0]["inj"] = kind
        beats[0]["bit_a"] = ENTRY_DATA0 + 48
        beats[0]["bit_b"] = ENTRY_DATA0 + 49
        for k, b in enumerate(beats):
            if kind == 1:
                expect_beat(b)
            else:
                expect_beat(b, ecc=1, ue=int(k == 0))
        if kind == 1:
            fault(FAULT_ECC_CORRECTED, beats[0]["pkt_id"])
        else:
            fault(FAULT_ECC_UNCORRECTED, beats[0]["pkt_id"])
            counts[CNT_PKT_BUFFER_ECC] += 1
        emit(beats)

    def stalled(nbeats_total, overrun, injections):
        """A stall from the first beat of a packet over several packets."""
        nonlocal pkt_id
        packets = []
        total = 0
        while total < nbeats_total:
            n = min(rng.randrange(1, 186), nbeats_total - total)
            packets.append(packet_beats(rng, pkt_id, n))
            pkt_id += 1
            total += n
        flat = [b for p in packets for b in p]
        for i, b in enumerate(flat):
            b["mode"] = 0
            b["gap"] = rng.choice([0, 0, 1, 2])
        flat[0]["gap"] = 600
        # Kinds 3 to 5 flip two bits of the next free eop beat: its eop and an eop copy,
        # or two of its status bits, each of which must hold by majority
        status_pairs = {4: (ENTRY_LENGTH_ERROR, ENTRY_TUSER_ERROR),
                        5: (ENTRY_OVERRUN, ENTRY_LENGTH_ERROR)}
        for index, kind in injections:
            pair = status_pairs.get(kind)
            if kind >= 3:
                while not flat[index]["eop"] or flat[index].get("inj"):
                    index += 1
                kind = 2
            flat[index]["inj"] = kind
            if kind == 1:
                flat[index]["bit_a"] = rng.randrange(128)
            elif pair:
                flat[index]["bit_a"], flat[index]["bit_b"] = pair
            else:
                flat[index]["bit_a"] = ENTRY_EOP if flat[index]["eop"] else ENTRY_SOP
                flat[index]["bit_b"] = ENTRY_EOP_COPY0 if flat[index]["eop"] else ENTRY_DATA0
        position = 0
        for p in packets:
            ecc_sticky = False
            lost = False
            for b in p:
                if lost:
                    position += 1
                    continue
                if overrun and position >= CAPACITY:
                    lost = True
                    counts[CNT_PKT_OVERRUN] += 1
                    fault(FAULT_OVERRUN, b["pkt_id"])
                    last = p[-1]
                    expect_beat(b, data=0, keep=0, sop=b["sop"], eop=1, tuser=last["tuser"],
                                lenerr=last["lenerr"], overrun=1, ecc=int(ecc_sticky))
                    position += 1
                    continue
                if b["inj"] == 1:
                    fault(FAULT_ECC_CORRECTED, b["pkt_id"])
                    expect_beat(b, ecc=int(ecc_sticky))
                elif b["inj"] == 2:
                    fault(FAULT_ECC_UNCORRECTED, b["pkt_id"])
                    if not ecc_sticky:
                        counts[CNT_PKT_BUFFER_ECC] += 1
                    expect_beat(b, ecc=1, ue=1)
                    ecc_sticky = not b["eop"]
                else:
                    expect_beat(b, ecc=int(ecc_sticky))
                position += 1
            if lost:
                # Ready returns after the overrun packet, so its eop is stored at once
                p[-1]["mode"] = 1
                emit([b for q in packets[:packets.index(p) + 1] for b in q])
                # The parser numbers the packets it sends one by one, and the buffer
                # counts on it, so the packets not sent give their IDs back
                pkt_id = p[-1]["pkt_id"] + 1
                return
        flat[-1]["mode"] = 1
        emit(flat)

    plain(30)
    armed(2)
    plain(5, 30)
    armed(1)
    plain(5, 30)
    stalled(200, False, [(5, 1), (40, 2), (41, 1), (120, 2), (150, 3)])
    plain(20, 30)
    stalled(200, False, [(30, 4), (100, 5), (160, 4)])
    plain(20, 30)
    stalled(CAPACITY + 1 + rng.randrange(0, 50), True, [(10, 2)])
    plain(20, 30)
    stalled(CAPACITY, True, [])
    plain(10, 30)
    stalled(CAPACITY + 60, True, [(3, 1)])
    plain(20, 30)

    # Overrun on the first beat of a packet: the eop alone carries the sop
    nbeats = 0
    first_packets = []
    while nbeats < CAPACITY:
        n = min(rng.randrange(1, 186), CAPACITY - nbeats)
        first_packets.append(n)
        nbeats += n
    flat = []
    for n in first_packets:
        beats = packet_beats(rng, pkt_id, n)
        pkt_id += 1
        for b in beats:
            expect_beat(b)
        flat += beats
    victim = packet_beats(rng, pkt_id, 3)
    pkt_id += 1
    counts[CNT_PKT_OVERRUN] += 1
    fault(FAULT_OVERRUN, victim[0]["pkt_id"])
    expect_beat(victim[0], data=0, keep=0, sop=1, eop=1, tuser=victim[-1]["tuser"],
                lenerr=victim[-1]["lenerr"], overrun=1)
    flat += victim
    for b in flat:
        b["mode"] = 0
        b["gap"] = rng.choice([0, 1])
    flat[0]["gap"] = 600
    flat[-1]["mode"] = 1
    emit(flat)
    plain(20, 30)

    with open(out / "stim.txt", "w") as f:
        f.write("\n".join(stim) + "\n")
    with open(out / "expect.txt", "w") as f:
        for e in expect:
            f.write("E %016x %02x %d %d %08x %d %d %d %d %d %d %d\n" % (
                e["data"], e["keep"], e["sop"], e["eop"], e["pkt_id"], e["slot"], e["length"],
                e["tuser"], e["lenerr"], e["overrun"], e["ecc"], e["ue"]))
    with open(out / "final.txt", "w") as f:
        for idx, value in counts.items():
            f.write("C %d %d\n" % (idx, value))
        for code, value in faults.items():
            f.write("Q %d %d\n" % (code, value))
        for code, packet in fault_packets:
            f.write("F %d %d\n" % (code, packet))
    print("beats in %d, out %d, counters %s, faults %s" % (len(stim), len(expect), counts,
                                                          faults))


if __name__ == "__main__":
    main()
