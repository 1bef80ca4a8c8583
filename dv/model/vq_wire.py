"""Wire formats of the order-event feed: messages, frames and frame files."""

from dataclasses import dataclass, replace
import struct

from scapy.compat import raw
from scapy.layers.inet import IP, UDP, IPOption
from scapy.layers.l2 import Dot1Q, Ether
from scapy.packet import Raw
from scapy.utils import wrpcap

MSG_BYTES = 32
BEAT_BYTES = 8
MAX_PAYLOAD = 1472
MAX_MESSAGES = MAX_PAYLOAD // MSG_BYTES

ADD = 1
CANCEL = 2
PARTIAL = 3
REPLACE = 4
EXECUTE = 5
HEARTBEAT = 6

BID = 0
ASK = 1

ETHERTYPE_IPV4 = 0x0800
ETHERTYPE_VLAN = 0x8100
PROTO_UDP = 17

# preamble, start delimiter, FCS and the minimum inter-frame gap, in bytes
LINE_OVERHEAD = 8 + 4 + 12


def _crc_table():
    table = []
    for byte in range(256):
        crc = byte << 8
        for _ in range(8):
            crc = ((crc << 1) ^ 0x1021) if crc & 0x8000 else (crc << 1)
        table.append(crc & 0xFFFF)
    return table


_CRC_TABLE = _crc_table()


def crc16(data):
    """CRC-16/CCITT-FALSE."""
    crc = 0xFFFF
    for byte in data:
        crc = ((crc << 8) & 0xFFFF) ^ _CRC_TABLE[((crc >> 8) ^ byte) & 0xFF]
    return crc


assert crc16(b"123456789") == 0x29B1


@dataclass
class Msg:
    kind: int
    session: int
    seq: int
    participant: int = 0
    symbol: int = 0
    side: int = BID
    order_id: int = 0
    price: int = 0
    qty: int = 0
    timestamp: int = None
    retrans: bool = False
    spare: int = 0

    def pack(self, bad_crc=False):
        head = ((self.kind & 0xF) << 4) | ((self.spare & 3) << 2) \
            | (int(self.retrans) << 1) | (self.side & 1)
        body = struct.pack(">BBHHIIIIQ", head, self.session & 0xFF,
                           self.participant & 0xFFFF, self.symbol & 0xFFFF,
                           self.seq & 0xFFFFFFFF, self.order_id & 0xFFFFFFFF,
                           self.price & 0xFFFFFFFF, self.qty & 0xFFFFFFFF,
                           (self.timestamp or 0) & 0xFFFFFFFFFFFFFFFF)
        crc = crc16(body)
        if bad_crc:
            crc ^= 0x0400
        return body + struct.pack(">H", crc)

    def copy(self, **changes):
        return replace(self, **changes)


@dataclass
class PortAddress:
    mac: str
    ip: str
    udp: int
    src_mac: str = "02:00:5e:10:00:07"
    src_ip: str = "198.51.100.7"
    src_udp: int = 31000


def mac_value(text):
    return int(text.replace(":", ""), 16)


def ip_value(text):
    value = 0
    for part in text.split("."):
        value = (value << 8) | int(part)
    return value


def _spoil_checksum(frame, offset):
    """Flips one bit of the 16-bit checksum at offset so that it no longer verifies."""
    value = struct.unpack_from(">H", frame, offset)[0]
    struct.pack_into(">H", frame, offset, value ^ 0x0100)


@dataclass
class Frame:
    """One Ethernet frame without FCS, as the MAC delivers it."""
    data: bytes
    tuser: int = 0
    # (offset of the message's first byte in the frame, session, seq)
    messages: tuple = ()


def build_frame(payload, address, *, vlan=None, ip_options=b"", ip_id=0, fault=None,
                padding=0, dst_mac=None, dst_ip=None, dst_udp=None):
    """Builds a frame with scapy and applies at most one header fault.

    Faults: ip_checksum, udp_checksum, udp_zero_checksum, ethertype, ip_version,
    ihl, protocol, more_fragments, fragment_offset, runt, truncate:N (keep N bytes),
    udp_length_short, udp_length_long, frame_error.
    Returns (frame bytes, tuser, offset of the UDP payload).
    """
    ether = Ether(dst=dst_mac or address.mac, src=address.src_mac)
    ip_fields = dict(src=address.src_ip, dst=dst_ip or address.ip, ttl=16, id=ip_id & 0xFFFF)
    if ip_options:
        ip_fields["options"] = [IPOption(ip_options)]
    if fault == "more_fragments":
        ip_fields["flags"] = "MF"
    if fault == "fragment_offset":
        ip_fields["frag"] = 185
    if fault == "protocol":
        ip_fields["proto"] = 6
    udp_fields = dict(sport=address.src_udp, dport=dst_udp or address.udp)
    if fault == "udp_zero_checksum":
        udp_fields["chksum"] = 0
    if fault == "udp_length_short":
        udp_fields["len"] = 6
        udp_fields["chksum"] = 0
    if fault == "udp_length_long":
        udp_fields["len"] = 8 + len(payload) + 64
        udp_fields["chksum"] = 0

    if fault == "protocol":
        packet = IP(**ip_fields) / Raw(raw(UDP(**udp_fields) / Raw(payload)))
    else:
        packet = IP(**ip_fields) / UDP(**udp_fields) / Raw(payload)
    if vlan is not None:
        frame = ether / Dot1Q(vlan=vlan) / packet
    else:
        frame = ether / packet
    data = bytearray(raw(frame))

    eth_len = 18 if vlan is not None else 14
    ihl = data[eth_len] & 0x0F
    udp_at = eth_len + 4 * ihl
    payload_at = udp_at + 8

    if fault == "ip_checksum":
        _spoil_checksum(data, eth_len + 10)
    elif fault == "udp_checksum":
        _spoil_checksum(data, udp_at + 6)
        if struct.unpack_from(">H", data, udp_at + 6)[0] == 0:
            struct.pack_into(">H", data, udp_at + 6, 0x0100)
    elif fault == "ethertype":
        struct.pack_into(">H", data, eth_len - 2, 0x86DD)
    elif fault == "ip_version":
        data[eth_len] = 0x60 | ihl
    elif fault == "ihl":
        data[eth_len] = 0x44
    elif fault == "runt":
        data = data[:udp_at + 5]
    elif fault is not None and fault.startswith("truncate:"):
        data = data[:int(fault.split(":")[1])]

    data = bytes(data) + bytes(padding)
    tuser = 1 if fault == "frame_error" else 0
    return data, tuser, payload_at


def beats(data):
    """Splits a frame into (tdata, tkeep, tlast) beats, byte 0 in bits 7:0."""
    out = []
    for start in range(0, len(data), BEAT_BYTES):
        chunk = data[start:start + BEAT_BYTES]
        tdata = int.from_bytes(chunk.ljust(BEAT_BYTES, b"\0"), "little")
        tkeep = (1 << len(chunk)) - 1
        out.append((tdata, tkeep, int(start + BEAT_BYTES >= len(data))))
    return out


def frame_cycles(length):
    """MAC cycles that a frame of length bytes (no FCS) takes on the line."""
    return (length + LINE_OVERHEAD + BEAT_BYTES - 1) // BEAT_BYTES


def minimum_gap(length):
    return frame_cycles(length) - (length + BEAT_BYTES - 1) // BEAT_BYTES


def frame_lines(frame):
    """Frame file lines for one frame: B lines, and an M line after the beat
    that carries the last byte of each named message."""
    ends = {}
    for first, session, seq in frame.messages:
        last = first + MSG_BYTES - 1
        if last < len(frame.data):
            ends.setdefault(last // BEAT_BYTES, []).append((session, seq))
    lines = []
    for index, (tdata, tkeep, tlast) in enumerate(beats(frame.data)):
        tuser = frame.tuser if tlast else 0
        lines.append(f"B {tdata:016x} {tkeep:02x} {tlast} {tuser}")
        for session, seq in ends.get(index, ()):
            lines.append(f"M {session} {seq}")
    return lines


def gap_line(cycles):
    return f"G {cycles:x}"


def write_pcap(path, frames):
    wrpcap(path, [Ether(frame.data) for frame in frames])
