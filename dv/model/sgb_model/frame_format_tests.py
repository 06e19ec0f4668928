# =============================================================================
# frame_format_tests.py : frame checks, last beats and header fields
# =============================================================================

import random

from . import profile as pf
from . import regs
from .end_stall_tests import cut, pad, tuser_on
from .error_tests import IRQ_ERRORS, check_irq, drain_faults
from .frames import MODE_BURST, MODE_FLOOD, MODE_LINE
from .tests import ALWAYS_HIGH, NEVER, same_partition, test, thresholds

# -----------------------------------------------------------------------------
# Header rewrites
# -----------------------------------------------------------------------------

ALL_ONES_TCI = 0xFFFF


def ones_sum(data):
    total = sum(int.from_bytes(data[i:i + 2], "big") for i in range(0, len(data), 2))
    while total >> 16:
        total = (total & 0xFFFF) + (total >> 16)
    return total


def wrapped_sum(data):
    return sum(int.from_bytes(data[i:i + 2], "big") for i in range(0, len(data), 2)) & 0xFFFF


def rewrite_ip(frame, changes, checksum=None):
    """changes maps an IPv4 header offset to its new bytes. The checksum is made right
    again unless checksum gives it, as a value or as a function of the header."""
    l2 = frame.payload_offset - 28
    data = bytearray(frame.data)
    for offset, value in changes.items():
        data[l2 + offset:l2 + offset + len(value)] = value
    data[l2 + 10:l2 + 12] = bytes(2)
    header = bytes(data[l2:l2 + 20])
    if checksum is None:
        value = ~ones_sum(header) & 0xFFFF
    elif callable(checksum):
        value = checksum(header)
    else:
        value = checksum
    data[l2 + 10:l2 + 12] = value.to_bytes(2, "big")
    frame.data = bytes(data)
    return frame


def bad_checksum(frame):
    return rewrite_ip(frame, {}, checksum=lambda header: ~ones_sum(header) & 0xFFFF ^ 0x0100)


def with_options(frame, ihl=6):
    """A real IPv4 header of ihl words, NOP options and a checksum over all of it."""
    l2 = frame.payload_offset - 28
    extra = 4 * (ihl - 5)
    data = bytearray(frame.data[:l2 + 20] + bytes([1] * extra) + frame.data[l2 + 20:])
    data[l2] = 0x40 | ihl
    total = int.from_bytes(data[l2 + 2:l2 + 4], "big") + extra
    data[l2 + 2:l2 + 4] = total.to_bytes(2, "big")
    data[l2 + 10:l2 + 12] = bytes(2)
    data[l2 + 10:l2 + 12] = (~ones_sum(data[l2:l2 + 20 + extra]) & 0xFFFF).to_bytes(2, "big")
    frame.data = bytes(data)
    return frame


def tag_control(frame, tci):
    data = bytearray(frame.data)
    data[14:16] = tci.to_bytes(2, "big")
    frame.data = bytes(data)
    return frame


def outer_tag(frame, tpid):
    """A second tag in front of the one that build_frame placed."""
    frame.data = frame.data[:12] + tpid.to_bytes(2, "big") + bytes([0x00, 0x21]) + frame.data[12:]
    frame.payload_offset += 4
    return frame


def put_payload(frame, offset, value):
    data = bytearray(frame.data)
    start = frame.payload_offset + offset
    data[start:start + len(value)] = value
    frame.data = bytes(data)
    return frame


def close_checks(sc, items, partitions):
    sc.wait_records()
    sc.set_enable(False)
    sc.check_counters("end")
    sc.check_sequence(partitions)
    check_irq(sc, "end")
    drain_faults(sc, "end")
    check_irq(sc, "end, queue read")
    for item in items:
        sc.check_state(item.symbol, f"state of symbol {item.symbol}", settle=0)
    sc.finish()


def settled_counters(sc, label):
    """Counts of a packet are complete once the input has been idle for 2,000 cycles."""
    sc.wait_records()
    sc.idle(2000)
    sc.check_counters(label)


def read_group_faults(sc, label):
    sc.wait_records()
    sc.set_enable(False)
    sc.check_counters(label)
    check_irq(sc, label)
    drain_faults(sc, label)
    sc.set_enable(True)


# -----------------------------------------------------------------------------
# Dropped frames back to back with packets
# -----------------------------------------------------------------------------


def back_to_back(sc, rng, feed, a, b, partition):
    """Frames at one beat per cycle with no idle cycle between them. Each drop reason
    and each abort cause sits between two packets that commit, and one-beat runts
    follow a last beat at once. Only every third packet evaluates, so that the
    evaluation queue never fills."""
    sc.spacing = False
    count = [0]

    def good(vlan):
        count[0] += 1
        first = pf.quote(a, rng) if count[0] % 3 == 0 else pf.status(a, rng)
        return feed.frame(partition, [first, pf.status(b, rng)], vlan=vlan, mode=MODE_FLOOD)

    def bad(vlan, **args):
        return feed.frame(partition, [pf.status(a, rng), pf.trade(b, rng)], vlan=vlan,
                          advance=False, mode=MODE_FLOOD, **args)

    for vlan in (None, 4001):
        tag = "tagged" if vlan else "untagged"
        sc.comment(f"{tag}: each drop reason between two packets, back to back")
        reasons = [
            bad(vlan, truncate=8),
            bad(vlan, truncate=30, tuser=True),
            bad(vlan, ethertype=0x0806),
            bad(vlan, ip_version=6),
            bad_checksum(bad(vlan)),
            bad(vlan, flags=1),
            bad(vlan, proto=6),
            bad(vlan, udp_length=60),
            bad(vlan, dport=5002),
            bad(vlan, truncate=1),
        ]
        frames = [good(vlan)]
        for frame in reasons:
            frames += [frame, good(vlan)]
        sc.send(frames)
        settled_counters(sc, f"{tag} drops back to back")

        sc.comment(f"{tag}: each abort cause between two packets, back to back")
        # built in order, so that each failing packet carries the sequence then expected
        causes = [
            lambda: bad(vlan, tuser=True),
            lambda: cut(bad(vlan), 16 + 16 + 5),
            lambda: bad(vlan, trailer=bytes(3)),
            lambda: bad(vlan, count=3),
            lambda: put_payload(bad(vlan), 0, b"\x12"),
        ]
        frames = [good(vlan)]
        for cause in causes:
            frames += [cause(), bad(vlan, truncate=8), good(vlan)]
        sc.send(frames)
        read_group_faults(sc, f"{tag} aborts back to back")
    sc.spacing = True


# -----------------------------------------------------------------------------
# Frame checks alone and in pairs
# -----------------------------------------------------------------------------


@test
def test_frame_check_pairs(sc):
    """Each check of the frame fails alone, then two fail in one frame and only the
    earlier reason counts. Frames that pass every check have headers that carry
    through the checksum and bits that no check reads. Then the largest packets, and
    every reason and abort cause between packets at one beat per cycle."""
    rng = random.Random(460)
    items = same_partition(sc, 2)
    a, b = items
    feed = pf.Feed()
    sc.write(regs.IRQ_ENABLE, IRQ_ERRORS)
    pf.bring_up(sc, items, enable=False)
    thresholds(sc, a, ALWAYS_HIGH)
    thresholds(sc, b, NEVER)

    def frame(vlan=None, **args):
        return feed.frame(0, [pf.quote(a, rng), pf.trade(b, rng)], advance=False, vlan=vlan,
                          **args)

    def good(vlan=None, **args):
        return feed.frame(0, [pf.quote(a, rng), pf.trade(b, rng)], vlan=vlan, **args)

    # payload of a quote and a trade, so total length 20 + 8 + 16 + 56
    total = 100

    sc.comment("disabled: a runt, a bad checksum, a filter miss, a tagged and a tuser frame")
    sc.send([frame(truncate=20), bad_checksum(frame()), frame(dport=5001), frame(vlan=3),
             frame(tuser=True, vlan=8)])
    sc.set_enable(True)
    settled_counters(sc, "disabled")

    for vlan in (None, 4095):
        tag = "tagged" if vlan else "untagged"
        l2 = 18 if vlan else 14

        def tagged(frame):
            return tag_control(frame, ALL_ONES_TCI) if vlan else frame

        sc.comment(f"{tag}: every check failing alone")
        sc.send([
            tagged(frame(vlan, truncate=l2 + 27)),
            tagged(frame(vlan, ethertype=0x0806)),
            tagged(frame(vlan, ip_version=6)),
            tagged(rewrite_ip(frame(vlan), {0: b"\x44"})),
            tagged(rewrite_ip(frame(vlan), {0: b"\x4f"})),
            tagged(with_options(frame(vlan))),
            tagged(bad_checksum(frame(vlan))),
            tagged(frame(vlan, flags=1)),
            tagged(frame(vlan, frag=1)),
            tagged(frame(vlan, frag=0x1000)),
            tagged(frame(vlan, flags=3)),
            tagged(frame(vlan, proto=6)),
            tagged(frame(vlan, proto=0x91)),
            tagged(frame(vlan, proto=0x10)),
            tagged(frame(vlan, total_length=43, udp_length=23)),
            tagged(frame(vlan, total_length=1501, udp_length=1481)),
            tagged(frame(vlan, udp_length=total - 21)),
            tagged(frame(vlan, udp_length=total - 19)),
            tagged(frame(vlan, udp_length=0)),
            tagged(frame(vlan, dst="10.1.2.2")),
            tagged(frame(vlan, dport=4999)),
            tagged(frame(vlan, dport=6000)),
            tagged(frame(vlan, dst="239.1.1.1", dport=5000)),
            tagged(good(vlan)),
        ])
        settled_counters(sc, f"{tag} single reasons")

        sc.comment(f"{tag}: two checks failing in one frame")
        sc.send([
            tagged(frame(vlan, truncate=l2 + 20, ethertype=0x86DD)),
            tagged(frame(vlan, truncate=l2 + 27, dport=1)),
            tagged(frame(vlan, ethertype=0x86DD, ip_version=6)),
            tagged(frame(vlan, ethertype=0x0801, dst="10.9.9.9")),
            tagged(bad_checksum(frame(vlan, ip_version=5))),
            tagged(bad_checksum(with_options(frame(vlan)))),
            tagged(bad_checksum(frame(vlan, flags=1))),
            tagged(bad_checksum(frame(vlan, dport=77))),
            tagged(frame(vlan, frag=8, proto=6)),
            tagged(frame(vlan, flags=1, total_length=1600, udp_length=1580)),
            tagged(frame(vlan, proto=1, udp_length=total - 21)),
            tagged(frame(vlan, proto=6, dst="10.1.2.4")),
            tagged(frame(vlan, total_length=43, udp_length=23, dst="10.1.2.4")),
            tagged(frame(vlan, udp_length=total - 19, dport=6000)),
            tagged(frame(vlan, ihl=6, udp_length=3, tuser=True)),
            tagged(frame(vlan, frag=0x1FFF, tuser=True)),
            tagged(good(vlan)),
        ])
        settled_counters(sc, f"{tag} reason pairs")

        sc.comment(f"{tag}: headers that carry through the checksum, bits no check reads")
        high = {1: b"\xff", 4: b"\xff\xff", 8: b"\xff", 12: b"\xff\xff\xff\xfe"}
        carried = rewrite_ip(good(vlan), high)
        l2 = carried.payload_offset - 28
        if wrapped_sum(carried.data[l2:l2 + 20]) == 0xFFFF:
            raise AssertionError(f"{sc.name}: the header sum takes no end-around carry")
        sc.send([
            tagged(carried),
            tagged(rewrite_ip(frame(vlan), high, checksum=lambda h: ~wrapped_sum(h) & 0xFFFF)),
            tagged(rewrite_ip(good(vlan), {1: b"\xfc", 6: b"\xc0\x00", 8: b"\x00"})),
            tagged(good(vlan, flags=2)),
            tagged(good(vlan, src="255.255.255.255", sport=0, ip_id=0xFFFF)),
        ])
        settled_counters(sc, f"{tag} headers that pass")

    sc.comment("a checksum of 0xFFFF where 0x0000 is computed, both sums are 0xFFFF")
    for vlan in (None, 12):
        probe = good(vlan)
        l2 = probe.payload_offset - 28
        header = bytearray(probe.data[l2:l2 + 20])
        header[4:6] = bytes(2)
        header[10:12] = bytes(2)
        ident = (0xFFFF - ones_sum(bytes(header))) & 0xFFFF
        computed = rewrite_ip(good(vlan), {4: ident.to_bytes(2, "big")})
        if computed.data[l2 + 10:l2 + 12] != bytes(2):
            raise AssertionError(f"{sc.name}: the identification gives no zero checksum")
        sc.send([rewrite_ip(probe, {4: ident.to_bytes(2, "big")}, checksum=0xFFFF), computed])
    settled_counters(sc, "checksum zero")

    sc.comment("double 802.1Q, 802.1ad and 0x9100 in front of 802.1Q, 0x0800 at bytes 16-17")
    sc.send([
        outer_tag(frame(7), 0x8100),
        outer_tag(frame(7), 0x88A8),
        outer_tag(frame(7), 0x9100),
        put_payload(frame(ethertype=0x0806), -26, b"\x08\x00"),
        frame(ethertype=0x8100),
        good(100),
    ])
    settled_counters(sc, "stacked tags")

    sc.comment("IPv4 total length 1,500 and 1,501, tagged and untagged, and padding to 3,500 bytes")
    for vlan in (None, 4094):
        def largest(**args):
            messages = [pf.status(b, rng, length=64) for _ in range(22)]
            return feed.frame(0, messages + [pf.quote(a, rng, length=48)], vlan=vlan, **args)

        frames = [largest()]
        frames.append(feed.frame(0, [pf.status(b, rng, length=64) for _ in range(22)]
                                 + [pf.quote(a, rng, length=49)], vlan=vlan, advance=False))
        frames.append(largest())
        pad(frames[-1], 3500 - len(frames[-1].data), rng)
        frames += [largest(tuser=True, advance=False), good(vlan)]
        sc.send(frames)
    settled_counters(sc, "largest packets")

    back_to_back(sc, rng, feed, a, b, 0)
    close_checks(sc, items, (0,))


# -----------------------------------------------------------------------------
# Last beat widths
# -----------------------------------------------------------------------------


@test
def test_frame_last_beat_widths(sc):
    """Every width of the last beat ends a packet at its IPv4 total length, before
    padding, one byte short of it, and after payload bytes left over. tuser is driven
    on every beat but the last of the packets that commit."""
    rng = random.Random(461)
    items = same_partition(sc, 2, partition=1)
    a, b = items
    feed = pf.Feed()
    sc.write(regs.IRQ_ENABLE, IRQ_ERRORS)
    pf.bring_up(sc, items)
    thresholds(sc, a, ALWAYS_HIGH)
    thresholds(sc, b, NEVER)

    for vlan in (None, 2):
        tag = "tagged" if vlan else "untagged"
        base = (46 if vlan else 42) + 16 + 16
        sc.comment(f"{tag}: each width of the last beat")
        frames = []
        for width in range(1, 9):
            length = 32 + (width - base - 32) % 8

            def packet(**args):
                return feed.frame(1, [pf.status(b, rng), pf.quote(a, rng, length=length)],
                                  vlan=vlan, **args)

            first = packet()
            if len(first.data) % 8 != width % 8:
                raise AssertionError(f"{sc.name}: the last beat is not {width} bytes wide")
            frames.append(tuser_on(first))
            frames.append(pad(packet(), width, rng))
            frames.append(tuser_on(pad(packet(), 8 - width + 1, rng), [-2]))
            shortened = packet(advance=False)
            frames.append(cut(shortened, len(shortened.data) - shortened.payload_offset - 1))
            frames.append(feed.frame(1, [pf.quote(a, rng), pf.status(b, rng, length=16 + width)],
                                     vlan=vlan, count=2, advance=False,
                                     trailer=bytes(rng.randint(0, 255) for _ in range(width))))
            frames.append(feed.frame(1, [pf.status(b, rng, length=length - 16),
                                         pf.quote(a, rng)],
                                     vlan=vlan, advance=False, tuser=True))
        sc.send(frames)
        read_group_faults(sc, f"{tag} widths")

    sc.comment("one quote per frame at one beat per cycle, each width of the last beat")
    frames = []
    for width in range(1, 9):
        length = 32 + (width - 58 - 32) % 8
        frames.append(feed.frame(1, [pf.quote(a, rng, length=length)], mode=MODE_BURST))
    sc.send(frames)
    close_checks(sc, items, (1,))


# -----------------------------------------------------------------------------
# Header fields at every lane
# -----------------------------------------------------------------------------

BAD_LENGTHS = [15, 65, 0x0110, 0x4010, 0xFF20, 0x0100, 0x8040, 0]


@test
def test_format_header_lanes(sc):
    """A message header starts in every byte lane, at both alignments of the payload.
    Its LENGTH is out of range, also where the low byte alone would be legal, its TYPE
    is an unknown type whose low four bits name an enabled one, or it is the last
    message and runs one byte past the payload. COUNT values whose low byte matches the
    messages present must fail as well, also in partial duplicates."""
    rng = random.Random(462)
    partition = 5
    a = pf.Instrument(4101, 17, partition)
    b = pf.Instrument(4102, 171, partition)
    items = [a, b]
    feed = pf.Feed()
    sc.write(regs.IRQ_ENABLE, IRQ_ERRORS)
    pf.bring_up(sc, items)
    thresholds(sc, a, ALWAYS_HIGH)
    thresholds(sc, b, NEVER)
    sc.send([feed.frame(partition, [pf.quote(a, rng)])])

    def lead(shift):
        return pf.status(b, rng, length=16 + shift)

    for vlan in (None, 6):
        tag = "tagged" if vlan else "untagged"
        sc.comment(f"{tag}: LENGTH out of range in every lane")
        frames = []
        for shift in range(8):
            for k in range(2):
                value = BAD_LENGTHS[(shift + k * 4 + (vlan or 0)) % len(BAD_LENGTHS)]
                bad = pf.quote(a, rng).set_length_field(value)
                frames.append(feed.frame(partition, [lead(shift), bad, pf.quote(a, rng)],
                                         vlan=vlan, advance=False))
            frames.append(feed.frame(partition, [lead(shift), pf.quote(a, rng)], vlan=vlan))
        sc.send(frames)
        read_group_faults(sc, f"{tag} LENGTH")

        sc.comment(f"{tag}: unknown TYPE aliasing an enabled type in every lane")
        frames = []
        for shift in range(8):
            alias = retyped(pf.quote(a, rng), [0x11, 0x41, 0xF1, 0x81][shift % 4])
            flagged = pf.quote(a, rng)
            flagged.data[3] = 0xFF
            frames.append(feed.frame(partition, [lead(shift), alias, flagged], vlan=vlan))
        sc.send(frames)
        settled_counters(sc, f"{tag} TYPE aliases")

        sc.comment(f"{tag}: the last message runs one byte past the payload in every lane")
        frames = []
        for shift in range(8):
            last = pf.quote(a, rng)
            last.set_length_field(33)
            frames.append(feed.frame(partition, [lead(shift), pf.quote(a, rng), last],
                                     vlan=vlan, advance=False))
        sc.send(frames)
        read_group_faults(sc, f"{tag} past the payload")

    sc.comment("COUNT whose low byte matches the messages present")
    expected = feed.next[partition]
    sc.send([
        feed.frame(partition, [], count=0x0100, advance=False),
        feed.frame(partition, [pf.quote(a, rng)], count=0x0101, advance=False, vlan=3),
        feed.frame(partition, [pf.quote(a, rng), pf.trade(b, rng)], count=0x8002, advance=False),
        feed.frame(partition, [pf.quote(a, rng)], count=0xFF01, advance=False),
    ])
    sc.comment("partial duplicates that only a 16-bit COUNT makes partial")
    sc.send([
        feed.frame(partition, [], count=0x0100, sequence=expected - 1, advance=False),
        feed.frame(partition, [pf.quote(a, rng)], count=0x0101, sequence=expected - 2,
                   advance=False),
        feed.frame(partition, [pf.quote(a, rng), pf.quote(a, rng)], count=0x0102,
                   sequence=expected - 3, advance=False, vlan=9),
        feed.frame(partition, [pf.quote(a, rng)]),
    ])
    read_group_faults(sc, "COUNT")
    close_checks(sc, items, (partition,))


# -----------------------------------------------------------------------------
# Message outcome order
# -----------------------------------------------------------------------------

SYMBOL_ALIASES = [1 << 14, 1 << 16, 1 << 31, 0xFFFFC000]


def shortened(message, length):
    """The message with its LENGTH and bytes cut to length."""
    message.set_length_field(length)
    message.data = message.data[:length]
    return message


def retyped(message, msg_type):
    message.data[2] = msg_type
    return message


@test
def test_message_outcome_order(sc):
    """Symbol values of 16,384 or more whose low 14 bits name a valid entry, each skip
    reason of the message outcome together with a later one, and messages cut by the
    frame end just after their header and one byte before its end."""
    rng = random.Random(463)
    partition = 3
    a = pf.Instrument(5001, 40, partition)
    b = pf.Instrument(5002, 41, partition)
    c = pf.Instrument(5003, 42, 4)
    zero = pf.Instrument(0, 43, partition)
    hidden = pf.Instrument(5004, 44, partition)
    items = [a, b, c, zero]
    feed = pf.Feed()
    sc.write(regs.IRQ_ENABLE, IRQ_ERRORS)
    pf.bring_up(sc, items)
    pf.map_symbol(sc, hidden.symbol, hidden.slot, hidden.partition, valid=False)
    for item in items:
        thresholds(sc, item, ALWAYS_HIGH)
    sc.send([feed.frame(partition, [pf.quote(a, rng), pf.quote(zero, rng)]),
             feed.frame(4, [pf.quote(c, rng)])])

    def alias(item, high):
        return pf.Instrument((item.symbol | high) & 0xFFFFFFFF, item.slot, item.partition)

    sc.comment("symbols of 16,384 or more that name a valid entry in their low bits")
    frames = []
    for k, high in enumerate(SYMBOL_ALIASES):
        messages = [pf.quote(alias(a, high), rng), pf.trade(alias(b, high), rng),
                    pf.tick(alias(zero, high), rng), pf.quote(alias(c, high), rng),
                    pf.quote(b, rng)]
        frames.append(feed.frame(partition, messages, vlan=(5 if k % 2 else None)))
    sc.send(frames)
    settled_counters(sc, "symbol aliases")

    sc.comment("two skip reasons in one message, the earlier one counted")
    messages = [
        retyped(pf.quote(a, rng), 0),
        retyped(pf.quote(a, rng), 0x11),
        retyped(shortened(pf.quote(a, rng), 24), 0x21),
        retyped(pf.quote(alias(a, 1 << 14), rng), 0),
        shortened(pf.quote(alias(a, 1 << 14), rng), 24),
        shortened(pf.quote(c, rng), 31),
        shortened(pf.quote(hidden, rng), 16),
        pf.quote(alias(c, 1 << 15), rng),
        pf.quote(hidden, rng),
        pf.quote(c, rng),
        pf.quote(zero, rng),
    ]
    sc.send([feed.frame(partition, messages),
             feed.frame(partition, messages[::-1], vlan=11)])
    settled_counters(sc, "skip reason pairs")

    sc.comment("frames that end 3 and 4 bytes into a skipped message, in several lanes")
    frames = []
    kinds = [
        lambda: retyped(pf.quote(a, rng), 0x31),
        lambda: shortened(pf.quote(a, rng), 24),
        lambda: pf.quote(alias(a, 1 << 14), rng),
        lambda: pf.quote(c, rng),
    ]
    for shift in range(4):
        vlan = 2 if shift % 2 else None
        for k, kind in enumerate(kinds):
            for kept in (3, 4):
                lead = pf.status(b, rng, length=16 + 2 * shift + k % 2)
                frame = feed.frame(partition, [pf.quote(a, rng), lead, kind()], vlan=vlan,
                                   advance=False)
                frames.append(cut(frame, 16 + 32 + len(lead.data) + kept))
        frames.append(feed.frame(partition, [pf.quote(a, rng)], vlan=vlan))
    sc.send(frames)
    read_group_faults(sc, "cut messages")
    close_checks(sc, items, (partition, 4))


# -----------------------------------------------------------------------------
# Header bytes rewritten at random
# -----------------------------------------------------------------------------

ODD_BYTES = [0x00, 0xFF, 0x81, 0x08, 0x45, 0x11, 0x10, 0x40, 0x0F, 0x80]


def header_fields(frame, lengths):
    """Byte ranges of the frame headers, the packet header and the message headers,
    with the offset of the IPv4 header."""
    l2 = frame.payload_offset - 28
    payload = frame.payload_offset
    ranges = [(12, 14)] + [(l2, l2 + 20)] * 8 + [(l2 + 20, l2 + 28)] * 3 \
        + [(payload, payload + 16)] * 5
    position = payload + 16
    for length in lengths:
        ranges += [(position, position + 4)] * 2
        position += length
    if l2 == 18:
        ranges.append((14, 18))
    return l2, ranges


def scramble(frame, rng, lengths):
    """One or two header bytes take a new value. The IPv4 checksum is made right
    again after most IPv4 changes, so that the later checks are reached."""
    l2, ranges = header_fields(frame, lengths)
    data = bytearray(frame.data)
    touched_ip = False
    for _ in range(rng.choice([1, 1, 2])):
        low, high = rng.choice(ranges)
        position = rng.randrange(low, min(high, len(data)))
        if rng.random() < 0.5:
            data[position] = rng.choice(ODD_BYTES)
        else:
            data[position] ^= 1 << rng.randrange(8)
        touched_ip |= l2 <= position < l2 + 20 and position not in (l2 + 10, l2 + 11)
    frame.data = bytes(data)
    if touched_ip and rng.random() < 0.6:
        rewrite_ip(frame, {})
    return frame


def scramble_batches(sc, rng, feed, items, batches, size, mode, evaluate_every):
    """Scrambled packets of instruments a and b (partition 0) and c (partition 1),
    each frame in a batch of its own so that the feed follows a sequence that a
    scrambled packet has moved."""
    a, b, c = items
    sent = [0]

    def message(item):
        sent[0] += 1
        if sent[0] % evaluate_every:
            return pf.status(item, rng, length=rng.choice([16, 16, 21, 29]))
        return pf.evaluating(item, rng, rng.choice([pf.T_QUOTE, pf.T_TRADE, pf.T_TICK]))

    for batch in range(batches):
        sc.comment(f"scrambled batch {batch}")
        for k in range(size):
            partition = rng.choice([0, 0, 1])
            group = [a, b] if partition == 0 else [c]
            messages = [message(rng.choice(group)) for _ in range(rng.randint(1, 3))]
            vlan = rng.choice([None, None, rng.randrange(4096)])
            clean = rng.random() < 0.3
            args = dict(vlan=vlan, advance=clean, mode=mode)
            roll = rng.random()
            if not clean and roll < 0.15:
                args["trailer"] = bytes(rng.randrange(256) for _ in range(rng.randint(1, 9)))
            elif not clean and roll < 0.25:
                args["tuser"] = True
            frame = feed.frame(partition, messages, **args)
            if not clean:
                scramble(frame, rng, [len(m.data) for m in messages])
                roll = rng.random()
                if roll < 0.15:
                    frame.data = frame.data[:rng.randrange(1, len(frame.data))]
                elif roll < 0.3:
                    pad(frame, rng.randint(1, 20), rng)
            beats = (len(frame.data) + 7) // 8
            if beats > 1 and rng.random() < 0.3:
                tuser_on(frame, rng.sample(range(beats - 1), rng.randint(1, beats - 1)))
            last = sc.send([frame], wait=False)
            for p in (0, 1):
                if sc.engine.synced[p]:
                    feed.next[p] = sc.engine.expected[p]
        sc.wait_sent(last)
        read_group_faults(sc, f"scrambled batch {batch}")


@test
def test_frame_header_scramble(sc):
    """Packets whose frame, IPv4, UDP, packet or message header bytes are rewritten at
    random, some also cut short, padded, ended with tuser or left with bytes after the
    last message, and tuser driven on earlier beats. The model decides every outcome.
    The batches run at line rate, then at one beat per cycle with no idle cycle
    between frames, where few messages evaluate because the model does not follow a
    full evaluation queue."""
    rng = random.Random(464)
    a = pf.Instrument(6001, 50, 0)
    b = pf.Instrument(6002, 51, 0)
    c = pf.Instrument(6003, 52, 1)
    items = [a, b, c]
    feed = pf.Feed()
    sc.write(regs.IRQ_ENABLE, IRQ_ERRORS)
    pf.bring_up(sc, items)
    thresholds(sc, a, ALWAYS_HIGH)
    thresholds(sc, b, NEVER)
    thresholds(sc, c, ALWAYS_HIGH)
    scramble_batches(sc, rng, feed, items, 12, 25, MODE_LINE, 2)
    sc.spacing = False
    scramble_batches(sc, rng, feed, items, 10, 15, MODE_FLOOD, 6)
    sc.spacing = True
    close_checks(sc, items, (0, 1))


# -----------------------------------------------------------------------------
# Payloads composed at random
# -----------------------------------------------------------------------------


@test
def test_payload_compose_random(sc):
    """Packets of random messages: lengths of 16 to 64 bytes with the odd bad LENGTH,
    unknown and aliased types, symbols that are unknown, aliased, invalid or of another
    partition, COUNT off by one or by 256, and sequence numbers in order, gapped, and
    whole or partial duplicates. The model decides every outcome."""
    rng = random.Random(465)
    a = pf.Instrument(7001, 60, 0)
    b = pf.Instrument(7002, 61, 0)
    c = pf.Instrument(7003, 62, 1)
    hidden = pf.Instrument(7004, 63, 0)
    items = [a, b, c]
    feed = pf.Feed()
    sc.write(regs.IRQ_ENABLE, IRQ_ERRORS)
    pf.bring_up(sc, items)
    pf.map_symbol(sc, hidden.symbol, hidden.slot, hidden.partition, valid=False)
    thresholds(sc, a, ALWAYS_HIGH)
    thresholds(sc, b, NEVER)
    thresholds(sc, c, ALWAYS_HIGH)

    def target(partition):
        roll = rng.random()
        if roll < 0.08:
            return pf.Instrument(rng.choice([a, b, c]).symbol | rng.choice(SYMBOL_ALIASES),
                                 0, 0)
        if roll < 0.12:
            return hidden
        if roll < 0.16:
            return pf.Instrument(rng.randrange(16384), 0, 0)
        if roll < 0.22:
            return c if partition == 0 else a
        return rng.choice([a, b]) if partition == 0 else c

    def message(partition, evaluating):
        item = target(partition)
        roll = rng.random()
        # the reduced tree array issues one evaluation in 32 cycles, so a packet keeps
        # to three evaluating messages and the queue of four never fills
        if evaluating >= 3 and 0.35 <= roll < 0.7:
            roll = 0.0
        if roll < 0.35:
            msg = pf.status(item, rng, length=rng.randint(16, 64))
        elif roll < 0.5:
            msg = pf.quote(item, rng, length=rng.randint(32, 64))
        elif roll < 0.6:
            msg = pf.trade(item, rng, length=rng.randint(24, 64))
        elif roll < 0.7:
            msg = pf.tick(item, rng, length=rng.randint(16, 64))
        elif roll < 0.75:
            msg = shortened(pf.quote(item, rng), rng.randint(16, 31))
        elif roll < 0.8:
            msg = pf.snapshot(item, rng)
        else:
            msg = retyped(pf.status(item, rng, length=rng.randint(16, 64)),
                          rng.choice([0, 11, 15, 0x10, 0x15, 0x82, 0xFF]))
        if rng.random() < 0.03:
            msg.set_length_field(rng.choice([0, 15, 65, 0x0110, 0x0140, 0xFFFF]))
        return msg

    for batch in range(12):
        sc.comment(f"composed batch {batch}")
        for k in range(25):
            partition = rng.choice([0, 0, 1])
            messages = []
            for _ in range(rng.choice([0, 1, 2, 3, 5, 8])):
                evaluating = sum(m.data[2] in (pf.T_QUOTE, pf.T_TRADE, pf.T_TICK)
                                 for m in messages)
                messages.append(message(partition, evaluating))
            expected = feed.next[partition]
            roll = rng.random()
            if roll < 0.7:
                sequence = expected
            elif roll < 0.8:
                sequence = expected + rng.randint(1, 40)
            elif roll < 0.9:
                sequence = expected - rng.randint(1, max(1, len(messages)))
            else:
                sequence = expected - rng.randint(1, 300)
            count = len(messages)
            roll = rng.random()
            if roll < 0.05:
                count += 1
            elif roll < 0.1:
                count = max(0, count - 1)
            elif roll < 0.13:
                count += 256
            args = dict(vlan=rng.choice([None, rng.randrange(4096)]), sequence=sequence,
                        count=count, advance=False,
                        mode=rng.choice([MODE_LINE, MODE_LINE, MODE_BURST]),
                        reset=rng.random() < 0.03, tuser=rng.random() < 0.05)
            if rng.random() < 0.04:
                args["trailer"] = bytes(rng.randrange(256) for _ in range(rng.randint(1, 20)))
            frame = feed.frame(partition, messages, **args)
            roll = rng.random()
            if roll < 0.04:
                frame.data = frame.data[:rng.randrange(frame.payload_offset,
                                                       len(frame.data) + 1)]
            elif roll < 0.15:
                pad(frame, rng.randint(1, 30), rng)
            last = sc.send([frame], wait=False)
            for p in (0, 1):
                if sc.engine.synced[p]:
                    feed.next[p] = sc.engine.expected[p]
        sc.wait_sent(last)
        read_group_faults(sc, f"composed batch {batch}")
    close_checks(sc, items, (0, 1))
