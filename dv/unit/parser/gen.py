#!/usr/bin/env python3
# =============================================================================
# gen.py : parser frames from scapy and expected payload beats
# =============================================================================

import random
import sys
from pathlib import Path

from scapy.layers.inet import IP, UDP, TCP
from scapy.layers.l2 import ARP, Dot1Q, Ether
from scapy.packet import Raw

SEED = 20261221
FILTERS = 16

# Counter ids (counter_e)
COUNTERS = ["FRAMES", "PACKETS", "DROP_NOT_READY", "DROP_RUNT", "DROP_ETHERTYPE",
            "DROP_IP_HEADER", "DROP_IP_CHECKSUM", "DROP_FRAGMENT", "DROP_PROTOCOL",
            "DROP_LENGTH", "DROP_FILTER"]

# Fault codes and arrays
FAULT_ECC_CORRECTED = 0x06
FAULT_TABLE_CORRUPT = 0x0A
ARR_FILTER = 0


# =============================================================================
# Reference model of frame acceptance
# =============================================================================

def ones_complement_sum(data):
    total = 0
    for i in range(0, len(data), 2):
        total += (data[i] << 8) | data[i + 1]
    while total > 0xFFFF:
        total = (total & 0xFFFF) + (total >> 16)
    return total


class ParserModel:
    def __init__(self):
        self.counts = {name: 0 for name in COUNTERS}
        self.next_id = 0
        self.filters = {}

    def reset(self):
        self.next_id = 0
        self.filters = {}

    def frame(self, data, tuser, ready, slot, complete=True):
        """Reason and payload beats for one frame (complete: it reaches its last beat)."""
        if complete:
            self.counts["FRAMES"] += 1
        size = len(data)
        tagged = size >= 14 and data[12:14] == b"\x81\x00"
        ip = 18 if tagged else 14
        udp = ip + 20
        if not ready:
            reason = "DROP_NOT_READY"
        elif size < udp + 8:
            reason = "DROP_RUNT"
        elif data[ip - 2:ip] != b"\x08\x00":
            reason = "DROP_ETHERTYPE"
        elif data[ip] != 0x45:
            reason = "DROP_IP_HEADER"
        elif ones_complement_sum(data[ip:ip + 20]) != 0xFFFF:
            reason = "DROP_IP_CHECKSUM"
        elif int.from_bytes(data[ip + 6:ip + 8], "big") & 0x3FFF:
            reason = "DROP_FRAGMENT"
        elif data[ip + 9] != 17:
            reason = "DROP_PROTOCOL"
        else:
            total = int.from_bytes(data[ip + 2:ip + 4], "big")
            udp_len = int.from_bytes(data[udp + 4:udp + 6], "big")
            dest = int.from_bytes(data[ip + 16:ip + 20], "big")
            port = int.from_bytes(data[udp + 2:udp + 4], "big")
            if total < 44 or total > 1500 or udp_len != total - 20:
                reason = "DROP_LENGTH"
            elif (dest, port) not in self.filters.values():
                reason = "DROP_FILTER"
            else:
                reason = None
        decided = size >= 48 or complete
        if reason is None:
            return self.accept(data, ip, udp, tuser, slot, complete)
        if decided:
            self.counts[reason] += 1
        return []

    def accept(self, data, ip, udp, tuser, slot, complete):
        self.counts["PACKETS"] += 1
        pkt_id = self.next_id
        self.next_id = (self.next_id + 1) & 0xFFFFFFFF
        total = int.from_bytes(data[ip + 2:ip + 4], "big")
        length = int.from_bytes(data[udp + 4:udp + 6], "big") - 8
        start = udp + 8
        end = ip + total
        nbeats = (len(data) + 7) // 8
        beats = []
        for k in range(5, nbeats):
            keep = 0
            word = 0
            for i in range(8):
                pos = 8 * k + i
                if pos < len(data):
                    word |= data[pos] << (8 * i)
                    if start <= pos < end:
                        keep |= 1 << i
            last = complete and k == nbeats - 1
            if keep or last or k == 5:
                beats.append(dict(data=word, keep=keep, sop=int(k == 5), eop=int(last),
                                  pkt_id=pkt_id, slot=slot, length=length,
                                  tuser=int(last and tuser),
                                  lenerr=int(last and len(data) < end)))
        return beats


# =============================================================================
# Frames
# =============================================================================

def rand_mac(rng):
    return ":".join("%02x" % rng.randrange(256) for _ in range(6))


def rand_ip(rng):
    return ".".join(str(rng.randrange(1, 255)) for _ in range(4))


def ip_to_int(addr):
    return int.from_bytes(bytes(int(x) for x in addr.split(".")), "big")


def build(rng, kind, filters):
    entry = rng.choice(list(filters.values()))
    dest = ".".join(str(b) for b in entry[0].to_bytes(4, "big"))
    port = entry[1]
    paylen = rng.choice([16, 17, 18, 20, 24, 31, 32, 40, 64, 100, rng.randrange(16, 1473),
                         1472])
    payload = bytes(rng.randrange(256) for _ in range(paylen))
    eth = Ether(dst=rand_mac(rng), src=rand_mac(rng))
    if rng.random() < 0.4:
        eth = eth / Dot1Q(vlan=rng.randrange(4096), prio=rng.randrange(8))
    ip_fields = dict(src=rand_ip(rng), dst=dest, ttl=rng.randrange(1, 256),
                     id=rng.randrange(65536), flags=rng.choice([0, 2]))
    udp_fields = dict(sport=rng.randrange(65536), dport=port)
    cut = None
    tuser = 0
    if kind == "filter_addr":
        ip_fields["dst"] = rand_ip(rng)
    elif kind == "filter_port":
        udp_fields["dport"] = (port + rng.randrange(1, 65536)) & 0xFFFF
    elif kind == "fragment":
        if rng.random() < 0.5:
            ip_fields["flags"] = 1
        else:
            ip_fields["frag"] = rng.randrange(1, 8192)
    if kind == "protocol":
        frame = eth / IP(**ip_fields) / TCP() / Raw(payload)
    elif kind == "ethertype":
        frame = eth / ARP() if rng.random() < 0.5 else eth / Raw(b"\x86\xdd" + payload)
    else:
        frame = eth / IP(**ip_fields) / UDP(**udp_fields) / Raw(payload)
    data = bytearray(bytes(frame))
    tagged = data[12:14] == b"\x81\x00"
    ip = 18 if tagged else 14

    def fix_checksum():
        data[ip + 10:ip + 12] = b"\x00\x00"
        csum = 0xFFFF - ones_complement_sum(bytes(data[ip:ip + 20]))
        data[ip + 10:ip + 12] = csum.to_bytes(2, "big")

    if kind == "version":
        data[ip] = rng.choice([0x44, 0x46, 0x65, 0x4F])
        fix_checksum()
    elif kind == "checksum":
        data[ip + 10] ^= 1 << rng.randrange(8)
    elif kind == "udp_length":
        udp_len = int.from_bytes(data[ip + 24:ip + 26], "big")
        data[ip + 24:ip + 26] = ((udp_len + rng.choice([-1, 1, 8])) & 0xFFFF).to_bytes(2, "big")
    elif kind == "total_small":
        data[ip + 2:ip + 4] = (43).to_bytes(2, "big")
        data[ip + 24:ip + 26] = (23).to_bytes(2, "big")
        fix_checksum()
    elif kind == "total_large":
        data += bytes(rng.randrange(256) for _ in range(8))
        data[ip + 2:ip + 4] = (1501).to_bytes(2, "big")
        data[ip + 24:ip + 26] = (1481).to_bytes(2, "big")
        fix_checksum()
    elif kind == "runt":
        data = data[:rng.randrange(1, ip + 28)]
    elif kind == "cut":
        cut = rng.randrange(ip + 28, len(data))
        data = data[:cut]
    elif kind == "tuser":
        tuser = 1
    elif kind == "padding":
        data += bytes(rng.randrange(256) for _ in range(rng.randrange(1, 30)))
    if len(data) < 60 and kind not in ("runt", "cut"):
        data += bytes(60 - len(data))
    return bytes(data), tuser


def beats_of(data):
    out = []
    for k in range(0, len(data), 8):
        chunk = data[k:k + 8]
        word = int.from_bytes(chunk, "little")
        out.append((word, (1 << len(chunk)) - 1, int(k + 8 >= len(data))))
    return out


# =============================================================================
# Scenario
# =============================================================================

def main():
    out = Path(sys.argv[1])
    out.mkdir(parents=True, exist_ok=True)
    rng = random.Random(SEED)
    model = ParserModel()
    stim = []
    expect = []
    faults = {FAULT_ECC_CORRECTED: 0, FAULT_TABLE_CORRUPT: 0}

    def program_filters():
        model.filters = {}
        for i in range(FILTERS):
            if rng.random() < 0.85:
                addr = rng.randrange(1, 1 << 32)
                port = rng.randrange(65536)
                model.filters[i] = (addr, port)
                stim.append("W %04x %08x 0" % (0x200 + 8 * i, addr))
                stim.append("W %04x %08x 0" % (0x204 + 8 * i, port | (1 << 31)))
            elif rng.random() < 0.5:
                stim.append("W %04x %08x 0" % (0x200 + 8 * i, rng.randrange(1 << 32)))
                stim.append("W %04x %08x 0" % (0x204 + 8 * i, rng.randrange(1 << 16)))
        for i in range(FILTERS):
            if i in model.filters:
                addr, port = model.filters[i]
                stim.append("R %04x %08x 0" % (0x200 + 8 * i, addr))
                stim.append("R %04x %08x 0" % (0x204 + 8 * i, port | (1 << 31)))
        stim.append("R 0280 00000000 0")
        stim.append("W 0280 00000001 1")
        stim.append("W 0202 00000001 1")

    def send(data, tuser=0, ready=True, overrun=False, slot=None, gap_choice=None,
             cut_at=None):
        slot = rng.randrange(2) if slot is None else slot
        beats = beats_of(data)
        complete = cut_at is None
        if cut_at is not None:
            beats = beats[:cut_at]
            data = data[:8 * cut_at]
        expect.extend(model.frame(data, tuser, ready and not overrun, slot, complete))
        for k, (word, keep, last) in enumerate(beats):
            gap = gap_choice if gap_choice is not None else rng.choice([0, 0, 1, 1, 2, 3])
            first = k == 0
            stim.append("F %d %016x %02x %d %d %d %d %d" % (
                gap if not first else rng.randrange(0, 6), word, keep,
                int(last and complete), int(last and tuser),
                int(ready) if first else rng.randrange(2),
                int(overrun) if first else rng.randrange(2), slot if first else 1 - slot))

    def send_to(entry, accepted=True, **options):
        """A good frame for the pair (address, port), which the filter must accept or
        drop as given. Returns the packet ID of an accepted frame."""
        packets = model.counts["PACKETS"]
        pkt_id = model.next_id
        data, tuser = build(rng, "good", {0: entry})
        send(data, tuser, **options)
        if (model.counts["PACKETS"] == packets + 1) != accepted:
            raise ValueError("frame for %08x:%d not %s" % (entry[0], entry[1],
                             "accepted" if accepted else "dropped"))
        return pkt_id

    kinds = (["good"] * 10 + ["padding"] * 3 + ["tuser", "cut", "runt", "ethertype", "version",
             "checksum", "fragment", "protocol", "udp_length", "total_small", "total_large",
             "filter_addr", "filter_port"])

    program_filters()
    for n in range(700):
        kind = rng.choice(kinds) if n >= 8 else "good"
        data, tuser = build(rng, kind, model.filters)
        ready = rng.random() > 0.05
        overrun = rng.random() < 0.03
        send(data, tuser, ready, overrun, gap_choice=0 if rng.random() < 0.3 else None)

    # Reset in the middle of an accepted frame, then the rest of that frame
    for cut_at in (3, 9):
        data, tuser = build(rng, "good", model.filters)
        while len(data) < 8 * (cut_at + 4):
            data, tuser = build(rng, "good", model.filters)
        send(data, tuser, cut_at=cut_at)
        stim.append("X 4")
        model.reset()
        rest = data[8 * (cut_at + 2):]
        expect.extend(model.frame(rest, 0, False, 0, True))
        for k, (word, keep, last) in enumerate(beats_of(rest)):
            stim.append("F 0 %016x %02x %d 0 0 0 0" % (word, keep, last))
        program_filters()
        for _ in range(20):
            data, tuser = build(rng, rng.choice(kinds), model.filters)
            send(data, tuser)

    # Runts around the end of the UDP header, plain and tagged
    for tagged in (False, True):
        base = 18 if tagged else 14
        for size in range(base + 24, base + 31):
            data, tuser = build(rng, "good", model.filters)
            while (data[12:14] == b"\x81\x00") != tagged:
                data, tuser = build(rng, "good", model.filters)
            send(data[:size], 0)

    # Single-bit error on an address word, found at use with the scrub off,
    # then another found by the scrub
    victim = sorted(model.filters)[0]
    addr, port = model.filters[victim]
    stim.append("C 0 0")
    stim.append("I %d 5 0 0" % ARR_FILTER)
    stim.append("W %04x %08x 0" % (0x200 + 8 * victim, addr))
    for _ in range(2):
        data, tuser = build(rng, "good", {0: (addr, port)})
        send(data, tuser)
    faults[FAULT_ECC_CORRECTED] += 1
    stim.append("S 40")
    stim.append("Q %d %d" % (FAULT_ECC_CORRECTED, faults[FAULT_ECC_CORRECTED]))
    stim.append("C 1 8")
    stim.append("S 400")
    stim.append("Q %d %d" % (FAULT_ECC_CORRECTED, faults[FAULT_ECC_CORRECTED]))
    stim.append("I %d 38 0 0" % ARR_FILTER)
    stim.append("W %04x %08x 0" % (0x200 + 8 * victim, addr))
    faults[FAULT_ECC_CORRECTED] += 1
    stim.append("S 400")
    stim.append("Q %d %d" % (FAULT_ECC_CORRECTED, faults[FAULT_ECC_CORRECTED]))
    stim.append("R %04x %08x 0" % (0x200 + 8 * victim, addr))
    for _ in range(4):
        data, tuser = build(rng, "good", {0: (addr, port)})
        send(data, tuser)

    # Double-bit error on a port word: the entry misses until it is rewritten
    stim.append("I %d 2 30 1" % ARR_FILTER)
    stim.append("W %04x %08x 0" % (0x204 + 8 * victim, port | (1 << 31)))
    faults[FAULT_TABLE_CORRUPT] += 1
    saved = model.filters.pop(victim)
    for _ in range(3):
        data, tuser = build(rng, "good", {0: saved})
        send(data, tuser)
    stim.append("S 400")
    stim.append("R %04x %08x 1" % (0x204 + 8 * victim, 0))
    stim.append("W %04x %08x 0" % (0x204 + 8 * victim, port | (1 << 31)))
    model.filters[victim] = saved
    stim.append("S 400")
    for _ in range(3):
        data, tuser = build(rng, "good", {0: saved})
        send(data, tuser)

    # A rewritten word reports a new uncorrectable error again
    stim.append("I %d 0 16 1" % ARR_FILTER)
    stim.append("W %04x %08x 0" % (0x204 + 8 * victim, port | (1 << 31)))
    faults[FAULT_TABLE_CORRUPT] += 1
    stim.append("S 400")
    stim.append("Q %d %d" % (FAULT_TABLE_CORRUPT, faults[FAULT_TABLE_CORRUPT]))
    stim.append("W %04x %08x 0" % (0x204 + 8 * victim, port | (1 << 31)))

    # Several words found in one lookup: each one counted, one fault entry,
    # every correctable word written back. Check bits only are flipped.
    stim.append("C 0 0")
    stim.append("S 100")
    stim.append("K")
    low, high = sorted(model.filters)[:2]
    for entry, bit in ((high, 33), (low, 34)):
        stim.append("I %d %d 0 0" % (ARR_FILTER, bit))
        stim.append("W %04x %08x 0" % (0x200 + 8 * entry, model.filters[entry][0]))
        # The injector rearms only after it has seen ARM low
        stim.append("S 4")
    pkt_id = send_to(model.filters[low])
    stim.append("S 50")
    faults[FAULT_ECC_CORRECTED] += 1
    stim.append("E 2 0")
    stim.append("L %d %d %d" % (FAULT_ECC_CORRECTED, low, pkt_id))
    data, tuser = build(rng, "good", {0: model.filters[high]})
    send(data, tuser)
    stim.append("S 50")
    stim.append("E 0 0")

    # An uncorrectable word takes the entry over a lower correctable one, and
    # a host read of the bad word counts again without a new entry
    stim.append("I %d %d %d 1" % (ARR_FILTER, 35, 37))
    stim.append("W %04x %08x 0" % (0x204 + 8 * high, model.filters[high][1] | (1 << 31)))
    stim.append("S 4")
    stim.append("I %d %d 0 0" % (ARR_FILTER, 36))
    stim.append("W %04x %08x 0" % (0x200 + 8 * low, model.filters[low][0]))
    saved = model.filters.pop(high)
    pkt_id = send_to(model.filters[low])
    stim.append("S 50")
    faults[FAULT_TABLE_CORRUPT] += 1
    stim.append("E 1 1")
    stim.append("L %d %d %d" % (FAULT_TABLE_CORRUPT, high, pkt_id))
    stim.append("R %04x %08x 1" % (0x204 + 8 * high, 0))
    stim.append("E 0 1")
    stim.append("Q %d %d" % (FAULT_TABLE_CORRUPT, faults[FAULT_TABLE_CORRUPT]))
    stim.append("W %04x %08x 0" % (0x204 + 8 * high, saved[1] | (1 << 31)))
    model.filters[high] = saved
    data, tuser = build(rng, "good", {0: saved})
    send(data, tuser)
    stim.append("S 50")
    stim.append("E 0 0")

    # Corrected write-backs that wait for a host write to another word, with the
    # scrub still off. Each waiting cycle is counted, and the host word and every
    # corrected word must hold their values afterwards.
    waits = 0
    v, w, o = sorted(model.filters)[:3]

    def word_value(word):
        entry, port_word = divmod(word, 2)
        return model.filters[entry][1] | 1 << 31 if port_word else model.filters[entry][0]

    def flip_on_write(word, bit):
        stim.append("I %d %d 0 0" % (ARR_FILTER, bit))
        stim.append("W %04x %08x 0" % (0x200 + 4 * word, word_value(word)))
        stim.append("S 4")

    def fresh(bits, used):
        value = rng.randrange(1, 1 << bits)
        while value in used:
            value = rng.randrange(1, 1 << bits)
        return value

    def write_in_lookup(beat, word, value, probe, corrected, found, **options):
        """The host writes value into a filter word in one beat of a frame for entry
        probe, whose lookup corrects some words and reports entry found. Returns the
        pair that the written entry held before."""
        nonlocal waits
        entry, port_word = divmod(word, 2)
        stim.append("H %d %04x %08x" % (beat, 0x200 + 4 * word, value))
        pkt_id = send_to(model.filters[probe], **options)
        old = model.filters[entry]
        model.filters[entry] = (old[0], value & 0xFFFF) if port_word else (value, old[1])
        waits += 1
        stim.append("S 50")
        faults[FAULT_ECC_CORRECTED] += 1
        stim.append("E %d 0" % corrected)
        stim.append("L %d %d %d" % (FAULT_ECC_CORRECTED, found, pkt_id))
        return old

    def read_words(*words):
        stim.append("S 20")
        stim.append("E 0 0")
        for word in words:
            stim.append("R %04x %08x 0" % (0x200 + 4 * word, word_value(word)))
        stim.append("E 0 0")

    # The lookup of beat 5 finds FILTER_ADDR[v] correctable while the host
    # writes a new port into entry o, so the write-back follows one cycle later
    stim.append("K")
    flip_on_write(2 * v, 3)
    new_port = fresh(16, {p for _, p in model.filters.values()})
    old_o = write_in_lookup(5, 2 * o + 1, new_port | 1 << 31, v, 1, v)
    stim.append("Q %d %d" % (FAULT_ECC_CORRECTED, faults[FAULT_ECC_CORRECTED]))
    send_to(model.filters[v])
    send_to(model.filters[o])
    send_to(old_o, accepted=False)
    read_words(2 * v, 2 * o + 1)

    # FILTER_ADDR[v] and the VALID bit of FILTER_PORT[w] are correctable. The
    # lower word is written back in the lookup cycle, and a host write of a new
    # address into entry o in the next cycle makes the other one wait.
    flip_on_write(2 * v, 7)
    flip_on_write(2 * w + 1, 16)
    new_addr = fresh(32, {a for a, _ in model.filters.values()})
    old_o = write_in_lookup(6, 2 * o, new_addr, w, 2, v, gap_choice=0)
    for entry in (v, w, o):
        send_to(model.filters[entry])
    send_to(old_o, accepted=False)
    read_words(2 * v, 2 * w + 1, 2 * o)

    # FILTER_ADDR[w] and FILTER_PORT[o] are correctable, and the host rewrites
    # FILTER_PORT[o] in the lookup cycle. The lower word waits one cycle, and the
    # write-back of the rewritten word is cancelled, so the host value stands.
    flip_on_write(2 * w, 30)
    flip_on_write(2 * o + 1, 35)
    new_port = fresh(16, {p for _, p in model.filters.values()})
    old_o = write_in_lookup(5, 2 * o + 1, new_port | 1 << 31, v, 2, w)
    stim.append("Q %d %d" % (FAULT_ECC_CORRECTED, faults[FAULT_ECC_CORRECTED]))
    for entry in (w, o):
        send_to(model.filters[entry])
    send_to(old_o, accepted=False)
    read_words(2 * w, 2 * o + 1)

    # An injection armed across a reset applies to the first initialization write
    stim.append("I %d %d 0 0" % (ARR_FILTER, 34))
    stim.append("X 4")
    model.reset()
    stim.append("R %04x %08x 0" % (0x200, 0))
    faults[FAULT_ECC_CORRECTED] += 1
    stim.append("S 10")
    stim.append("E 1 0")
    stim.append("L %d %d %d" % (FAULT_ECC_CORRECTED, 0, 0))
    stim.append("R %04x %08x 0" % (0x200, 0))
    stim.append("S 10")
    stim.append("E 0 0")

    with open(out / "stim.txt", "w") as f:
        f.write("\n".join(stim) + "\n")
    with open(out / "expect.txt", "w") as f:
        for b in expect:
            f.write("P %016x %02x %d %d %08x %d %d %d %d\n" % (
                b["data"], b["keep"], b["sop"], b["eop"], b["pkt_id"], b["slot"], b["length"],
                b["tuser"], b["lenerr"]))
    with open(out / "final.txt", "w") as f:
        for idx, name in enumerate(COUNTERS):
            f.write("C %d %d\n" % (idx, model.counts[name]))
        for code, count in faults.items():
            f.write("Q %d %d\n" % (code, count))
        f.write("B 0 %d\n" % waits)
    print("beats %d, counters %s" % (len(expect), model.counts))


if __name__ == "__main__":
    main()
