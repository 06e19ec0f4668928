# =============================================================================
# frames.py : messages, packets and Ethernet frames built with scapy
# =============================================================================

import logging
import struct

logging.getLogger("scapy.runtime").setLevel(logging.ERROR)

from scapy.layers.inet import IP, UDP  # noqa: E402
from scapy.layers.l2 import Dot1Q, Ether  # noqa: E402
from scapy.packet import Raw  # noqa: E402

MIN_FRAME_BYTES = 60
MODE_LINE = 0
MODE_BURST = 1
MODE_FLOOD = 2  # one beat per cycle, above line rate

# -----------------------------------------------------------------------------
# Messages and packets (little-endian headers)
# -----------------------------------------------------------------------------


class Message:
    """Message bytes with their type; fields are placed by the caller."""

    def __init__(self, msg_type, length, filler=0):
        self.data = bytearray([filler & 0xFF] * length)
        struct.pack_into("<HBB", self.data, 0, length, msg_type & 0xFF, 0)

    def put(self, offset, size, value, big_endian=False):
        value &= (1 << (8 * size)) - 1
        self.data[offset:offset + size] = value.to_bytes(size, "big" if big_endian else "little")
        return self

    def set_length_field(self, length):
        struct.pack_into("<H", self.data, 0, length & 0xFFFF)
        return self

    def __bytes__(self):
        return bytes(self.data)


def packet_payload(partition, sequence, messages, count=None, reset=False, trailer=b""):
    """Packet header plus messages; count overrides the header's message count."""
    body = b"".join(bytes(m) for m in messages)
    if count is None:
        count = len(messages)
    header = struct.pack("<BBHIQ", partition & 0xFF, 1 if reset else 0, count & 0xFFFF,
                         0, sequence & (2**64 - 1))
    return header + body + trailer


# -----------------------------------------------------------------------------
# Frames
# -----------------------------------------------------------------------------


class Frame:
    """One frame as seen on s_axis, with the offsets the model needs."""

    def __init__(self, data, payload_offset, tuser=False, mode=MODE_LINE, idle=0, group=0):
        self.data = bytes(data)
        self.payload_offset = payload_offset
        self.tuser = tuser
        self.mode = mode
        self.idle = idle
        self.group = group
        self.index = None
        self.batch = None

    def beats(self):
        out = []
        for start in range(0, len(self.data), 8):
            chunk = self.data[start:start + 8]
            last = start + 8 >= len(self.data)
            out.append((int.from_bytes(chunk, "little"), (1 << len(chunk)) - 1, last,
                        self.tuser and last))
        return out


def build_frame(payload, dst="10.1.2.3", dport=5000, src="10.0.0.1", sport=4000,
                vlan=None, ethertype=None, ip_version=None, ihl=None, chksum=None,
                flags=0, frag=0, proto=17, total_length=None, udp_length=None,
                truncate=None, tuser=False, mode=MODE_LINE, idle=0, group=0, ip_id=1):
    """Builds one frame; every keyword that differs from its default corrupts a header."""
    ip_args = dict(dst=dst, src=src, flags=flags, frag=frag, proto=proto, ttl=64, id=ip_id)
    if ip_version is not None:
        ip_args["version"] = ip_version
    if ihl is not None:
        ip_args["ihl"] = ihl
    if total_length is not None:
        ip_args["len"] = total_length
    udp_args = dict(sport=sport, dport=dport)
    if udp_length is not None:
        udp_args["len"] = udp_length

    ether = Ether(dst="01:00:5e:01:02:03", src="02:00:00:00:00:01")
    if vlan is not None:
        layer2 = ether / Dot1Q(vlan=vlan)
        header_bytes = 18
    else:
        layer2 = ether
        header_bytes = 14
    packet = layer2 / IP(**ip_args) / UDP(**udp_args) / Raw(payload)
    data = bytearray(bytes(packet))

    # header corruptions applied after scapy filled in lengths and checksums
    if ethertype is not None:
        data[header_bytes - 2:header_bytes] = ethertype.to_bytes(2, "big")
    if chksum is not None:
        data[header_bytes + 10:header_bytes + 12] = chksum.to_bytes(2, "big")

    if truncate is not None:
        data = data[:truncate]
    if len(data) < MIN_FRAME_BYTES and truncate is None:
        data += bytes(MIN_FRAME_BYTES - len(data))
    return Frame(data, header_bytes + 28, tuser=tuser, mode=mode, idle=idle, group=group)
