# =============================================================================
# pmt_frames.py : beamformer frames and MAC beat files
# =============================================================================
"""Beamformer frames written with scapy, and the MAC beat file.

MAC beat file (``mac_beats.txt``)
---------------------------------
One AXI4-Stream beat of the MAC stream per line, five fields separated by one
space, all lower-case hexadecimal except the first::

    <idle> <tdata> <tkeep> <tlast> <tuser>
    3 450008004d5c0000 ff 0 0

======  ==========================================================================
Field   Meaning
======  ==========================================================================
idle    decimal count of mac_clk cycles with TVALID low before this beat
tdata   16 hex digits, the 64-bit TDATA value; frame byte 8k+i is TDATA[8i+7:8i],
        so the first byte on the wire is the last two digits
tkeep   2 hex digits, contiguous from bit 0 (ff except on a short last beat)
tlast   0 or 1
tuser   0 or 1, TUSER[0] (FCS error), only ever 1 on a last beat
======  ==========================================================================

The file holds no comments and no blank lines, so a testbench reads it with
``$fscanf(fd, "%d %h %h %h %h\\n", ...)`` until end of file. A beat is held
until TREADY, and the idle count runs from the cycle after the previous beat
was accepted. Frames are given without FCS.
"""

import dataclasses
import random
import struct
from typing import Iterable, List, Optional, Sequence, Tuple

from scapy.layers.inet import IP, UDP
from scapy.layers.l2 import Dot1Q, Ether
from scapy.packet import Raw

# ------------------------------------------------------------------------------
# Formats
# ------------------------------------------------------------------------------
MAGIC = 0x5046
VERSION = 1
HEADER_BYTES = 16
CHANNELS_PER_PACKET = 256
UNTAGGED_BYTES = 314
TAGGED_BYTES = 318

FAULTS = (
    "fcs",              # TUSER[0] set on the last beat
    "ip_checksum",      # header checksum off by one
    "dst_mac",          # another station
    "ethertype",        # 0x86dd
    "ip_version",       # version 6 in an IPv4 header
    "ihl",              # IHL 6, length and checksum kept consistent otherwise
    "total_length",     # 301
    "fragment_mf",      # more-fragments set
    "fragment_offset",  # offset 8
    "protocol",         # TCP
    "dst_ip",           # another address
    "udp_port",         # port + 1
    "udp_length",       # 281
    "magic",            # 0x5047
    "version",          # 2
    "beam_range",       # beam = number of beams
    "block_range",      # block = number of channel blocks
    "channel_count",    # 255
    "truncate",         # frame cut 8 bytes short
    "extend",           # 8 bytes appended
    "vid_reserved",     # tagged with VID 4095
    "vid_unbound",      # tagged with a VID no binding uses
    "src_unbound",      # source MAC no binding uses
)


@dataclasses.dataclass
class Network:
    """Station settings and the sender of each beam."""

    num_beams: int = 4
    station_mac: int = 0x02_00_5E_10_00_01
    station_ip: int = 0x0A_00_00_01
    udp_port: int = 4660
    port_vid: int = 1
    source_ip: int = 0x0A_00_00_64
    source_port: int = 5000
    # Per beam: source MAC and VID (None = untagged, classified by port_vid)
    beam_source_mac: Optional[List[int]] = None
    beam_vid: Optional[List[Optional[int]]] = None
    # Entries (vid, source MAC, first beam, last beam) bound after those of the beams
    extra_bindings: Optional[List[Tuple[int, int, int, int]]] = None

    def __post_init__(self):
        if self.beam_source_mac is None:
            self.beam_source_mac = [0x02_00_5E_20_00_00 + (beam // 2) for beam in range(self.num_beams)]
        if self.beam_vid is None:
            self.beam_vid = [None] * self.num_beams

    def bindings(self) -> List[Tuple[int, int, int, int]]:
        """(vid, source MAC, first beam, last beam) entries that admit every beam."""
        entries = {}
        for beam in range(self.num_beams):
            vid = self.beam_vid[beam]
            key = (self.port_vid if vid in (None, 0) else vid, self.beam_source_mac[beam])
            first, last = entries.get(key, (beam, beam))
            entries[key] = (min(first, beam), max(last, beam))
        return [(vid, mac, first, last) for (vid, mac), (first, last) in entries.items()] \
            + list(self.extra_bindings or [])


@dataclasses.dataclass
class Packet:
    """One beamformer packet, before or after channel effects."""

    beam: int
    block: int
    seq: int
    data: bytes
    fault: Optional[str] = None
    vid: Optional[int] = -1      # -1 = the beam's own setting
    priority: int = 0
    source_mac: Optional[int] = None
    tag: str = ""                # free label for the test, never on the wire


# ------------------------------------------------------------------------------
# Frame construction
# ------------------------------------------------------------------------------
def beamformer_header(beam: int, block: int, seq: int, count: int = CHANNELS_PER_PACKET,
                      magic: int = MAGIC, version: int = VERSION, flags: int = 0,
                      reserved: int = 0) -> bytes:
    return struct.pack(">HBBHHIHH", magic, version, flags, beam, block, seq & 0xFFFFFFFF, count, reserved)


def _mac_text(value: int) -> str:
    return ":".join(f"{(value >> (8 * (5 - i))) & 0xFF:02x}" for i in range(6))


def _ip_text(value: int) -> str:
    return ".".join(str((value >> (8 * (3 - i))) & 0xFF) for i in range(4))


_templates = {}


def build_frame(net: Network, packet: Packet, channel_blocks: int = 1) -> Tuple[bytes, int]:
    """Frame bytes (no FCS) and the TUSER bit of its last beat.

    A clean frame differs from the one scapy built for the same sender only in
    the beamformer header and channel bytes, so that frame is reused as a
    template to keep long cases fast.
    """
    if packet.fault is None:
        source_mac = packet.source_mac if packet.source_mac is not None else net.beam_source_mac[packet.beam]
        vid = net.beam_vid[packet.beam] if packet.vid == -1 else packet.vid
        key = (id(net), source_mac, vid, packet.priority)
        template = _templates.get(key)
        if template is None:
            template = _build_frame(net, dataclasses.replace(packet, data=bytes(CHANNELS_PER_PACKET), seq=0),
                                    channel_blocks)[0]
            _templates[key] = template
        start = len(template) - CHANNELS_PER_PACKET - HEADER_BYTES
        payload = beamformer_header(packet.beam, packet.block, packet.seq) + bytes(packet.data)
        return template[:start] + payload, 0
    return _build_frame(net, packet, channel_blocks)


def _build_frame(net: Network, packet: Packet, channel_blocks: int) -> Tuple[bytes, int]:
    fault = packet.fault
    beam = packet.beam

    # Beamformer payload
    header_beam = net.num_beams if fault == "beam_range" else beam
    header_block = channel_blocks if fault == "block_range" else packet.block
    payload = beamformer_header(
        header_beam, header_block, packet.seq,
        count=255 if fault == "channel_count" else CHANNELS_PER_PACKET,
        magic=MAGIC + 1 if fault == "magic" else MAGIC,
        version=2 if fault == "version" else VERSION) + bytes(packet.data)

    # Ethernet and VLAN
    source_mac = packet.source_mac if packet.source_mac is not None else net.beam_source_mac[beam]
    if fault == "src_unbound":
        source_mac ^= 0x00_00_00_00_80_00
    destination = net.station_mac ^ 0x01_00 if fault == "dst_mac" else net.station_mac
    vid = net.beam_vid[beam] if packet.vid == -1 else packet.vid
    if fault == "vid_reserved":
        vid = 4095
    elif fault == "vid_unbound":
        vid = 4000
    ether = Ether(dst=_mac_text(destination), src=_mac_text(source_mac))
    if vid is not None:
        frame = ether / Dot1Q(prio=packet.priority, vlan=vid)
    else:
        frame = ether

    # IPv4 and UDP
    ip = IP(src=_ip_text(net.source_ip),
            dst=_ip_text(net.station_ip ^ 0x100 if fault == "dst_ip" else net.station_ip),
            ttl=64, id=0,
            proto=6 if fault == "protocol" else 17,
            flags="MF" if fault == "fragment_mf" else 0,
            frag=1 if fault == "fragment_offset" else 0)
    udp = UDP(sport=net.source_port,
              dport=net.udp_port + 1 if fault == "udp_port" else net.udp_port,
              len=281 if fault == "udp_length" else 8 + len(payload),
              chksum=0)
    frame = frame / ip / udp / Raw(payload)
    raw = bytearray(bytes(frame))

    # Header faults patched after scapy fixed the checksum
    ip_start = 18 if vid is not None else 14
    ethertype_at = ip_start - 2
    patched = False
    if fault == "ethertype":
        raw[ethertype_at:ethertype_at + 2] = b"\x86\xdd"
    if fault == "ip_version":
        raw[ip_start] = 0x65
        patched = True
    if fault == "ihl":
        raw[ip_start] = 0x46
        patched = True
    if fault == "total_length":
        raw[ip_start + 2:ip_start + 4] = struct.pack(">H", 301)
        patched = True
    if patched:
        raw[ip_start + 10:ip_start + 12] = b"\x00\x00"
        raw[ip_start + 10:ip_start + 12] = struct.pack(">H", ipv4_checksum(raw[ip_start:ip_start + 20]))
    if fault == "ip_checksum":
        checksum = struct.unpack(">H", raw[ip_start + 10:ip_start + 12])[0]
        raw[ip_start + 10:ip_start + 12] = struct.pack(">H", checksum ^ 0x0001)
    if fault == "truncate":
        raw = raw[:-8]
    if fault == "extend":
        raw += bytes(8)
    return bytes(raw), 1 if fault == "fcs" else 0


def ipv4_checksum(header: bytes) -> int:
    total = 0
    for i in range(0, len(header), 2):
        total += (header[i] << 8) | header[i + 1]
    while total >> 16:
        total = (total & 0xFFFF) + (total >> 16)
    return (~total) & 0xFFFF


# ------------------------------------------------------------------------------
# Packets from spectra
# ------------------------------------------------------------------------------
def spectra_packets(spectra, first_seq: int) -> List[Packet]:
    """Packets of spectra[spectrum, beam, channel] (uint8) in wire order.

    Spectrum after spectrum, beam after beam, channel block after channel block.
    """
    num_spectra, num_beams, num_channels = spectra.shape
    blocks = num_channels // CHANNELS_PER_PACKET
    packets = []
    for index in range(num_spectra):
        seq = (first_seq + index) & 0xFFFFFFFF
        for beam in range(num_beams):
            row = spectra[index, beam]
            for block in range(blocks):
                data = row[block * CHANNELS_PER_PACKET:(block + 1) * CHANNELS_PER_PACKET].tobytes()
                packets.append(Packet(beam, block, seq, data))
    return packets


# ------------------------------------------------------------------------------
# Channel effects
# ------------------------------------------------------------------------------
def drop_random(packets: Sequence[Packet], probability: float, rng: random.Random) -> List[Packet]:
    return [packet for packet in packets if rng.random() >= probability]


def drop_burst(packets: Sequence[Packet], first_seq: int, length: int,
               beams: Optional[Iterable[int]] = None) -> List[Packet]:
    """Drop every packet of the given beams (all when None) with seq in [first, first+length)."""
    beam_set = None if beams is None else set(beams)
    kept = []
    for packet in packets:
        offset = (packet.seq - first_seq) & 0xFFFFFFFF
        if offset < length and (beam_set is None or packet.beam in beam_set):
            continue
        kept.append(packet)
    return kept


def reorder(packets: Sequence[Packet], probability: float, max_distance: int,
            rng: random.Random) -> List[Packet]:
    """Move each packet, with the given probability, up to max_distance places later."""
    out = list(packets)
    index = len(out) - 1
    while index >= 0:
        if rng.random() < probability:
            target = min(len(out) - 1, index + rng.randint(1, max_distance))
            out.insert(target, out.pop(index))
        index -= 1
    return out


def duplicate(packets: Sequence[Packet], probability: float, max_distance: int,
              rng: random.Random) -> List[Packet]:
    """Repeat each packet, with the given probability, up to max_distance places later."""
    out = list(packets)
    inserts = []
    for index, packet in enumerate(out):
        if rng.random() < probability:
            inserts.append((index + rng.randint(1, max_distance), dataclasses.replace(packet, tag="duplicate")))
    for position, packet in sorted(inserts, key=lambda item: -item[0]):
        out.insert(min(position, len(out)), packet)
    return out


def inject_faults(packets: Sequence[Packet], probability: float, rng: random.Random,
                  faults: Sequence[str] = FAULTS) -> List[Packet]:
    out = []
    for packet in packets:
        if rng.random() < probability:
            packet = dataclasses.replace(packet, fault=rng.choice(list(faults)))
        out.append(packet)
    return out


# ------------------------------------------------------------------------------
# MAC beats
# ------------------------------------------------------------------------------
def frame_beats(frame: bytes, tuser: int) -> List[Tuple[int, int, int, int]]:
    """(tdata, tkeep, tlast, tuser) per 64-bit beat."""
    beats = []
    for start in range(0, len(frame), 8):
        chunk = frame[start:start + 8]
        last = start + 8 >= len(frame)
        beats.append((int.from_bytes(chunk, "little"), (1 << len(chunk)) - 1,
                      1 if last else 0, tuser if last else 0))
    return beats


def beats_frame(beats: Sequence[Tuple[int, int, int, int]]) -> Tuple[bytes, int]:
    """Inverse of frame_beats for one frame."""
    data = bytearray()
    for tdata, tkeep, _, _ in beats:
        count = bin(tkeep).count("1")
        data += tdata.to_bytes(8, "little")[:count]
    return bytes(data), beats[-1][3]


def write_beat_file(path: str, frames: Sequence[Tuple[bytes, int]], frame_gap: int = 3,
                    beat_gap_probability: float = 0.0, rng: Optional[random.Random] = None) -> int:
    """Write frames to a beat file; returns the number of beats written."""
    count = 0
    with open(path, "w") as handle:
        for frame, tuser in frames:
            for index, (tdata, tkeep, tlast, user) in enumerate(frame_beats(frame, tuser)):
                idle = frame_gap if index == 0 else 0
                if index and rng is not None and rng.random() < beat_gap_probability:
                    idle = rng.randint(1, 3)
                handle.write(f"{idle} {tdata:016x} {tkeep:02x} {tlast} {user}\n")
                count += 1
    return count


def frame_times(frames: Sequence[Tuple[bytes, int]], frame_gap: int, scale: float = 1.0) -> List[float]:
    """Cycle of each frame's last beat when the stream is never held, times scale."""
    times = []
    cycle = 0
    for frame, _ in frames:
        cycle += frame_gap + (len(frame) + 7) // 8
        times.append(cycle * scale)
    return times


def read_beat_times(path: str, scale: float = 1.0) -> List[float]:
    """Cycle of each frame's last beat in a beat file, times scale."""
    times = []
    cycle = 0
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            cycle += int(fields[0]) + 1
            if int(fields[3]):
                times.append(cycle * scale)
    return times


def read_beat_file(path: str) -> List[Tuple[bytes, int]]:
    """Frames (bytes, tuser) from a beat file."""
    frames = []
    current = []
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            beat = (int(fields[1], 16), int(fields[2], 16), int(fields[3]), int(fields[4]))
            current.append(beat)
            if beat[2]:
                frames.append(beats_frame(current))
                current = []
    return frames
