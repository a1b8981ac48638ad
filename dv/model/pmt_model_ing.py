# =============================================================================
# pmt_model_ing.py : frame parsing and admission model
# =============================================================================

import dataclasses
import struct
from typing import Dict, List, Optional, Tuple

# ------------------------------------------------------------------------------
# Drop reasons
# ------------------------------------------------------------------------------
# Checked in this order; the first that applies is the one counted.
REASONS = (
    "fcs",
    "length",
    "destination_mac",
    "ethertype",
    "vid_reserved",
    "ip_header",
    "ip_checksum",
    "ip_destination",
    "udp",
    "beamformer_header",
    "admission",
)


COUNTER_IDS = {reason: index + 2 for index, reason in enumerate(REASONS)}


@dataclasses.dataclass
class Binding:
    valid: bool
    vid: int
    source_mac: int
    beam_first: int
    beam_last: int


@dataclasses.dataclass
class Admitted:
    beam: int
    block: int
    seq: int
    data: bytes
    vid: int
    source_mac: int
    binding: int


def checksum_ok(header: bytes) -> bool:
    total = 0
    for i in range(0, len(header), 2):
        total += (header[i] << 8) | header[i + 1]
    while total >> 16:
        total = (total & 0xFFFF) + (total >> 16)
    return total == 0xFFFF


class Ingest:
    """Parses frames, applies admission and tracks each beam's binding."""

    def __init__(self, num_beams: int, channel_blocks: int, station_mac: int, station_ip: int,
                 udp_port: int, port_vid: int, bindings: List[Binding]):
        self.num_beams = num_beams
        self.channel_blocks = channel_blocks
        self.station_mac = station_mac
        self.station_ip = station_ip
        self.udp_port = udp_port
        self.port_vid = port_vid
        self.bindings = bindings
        self.learned: Dict[int, int] = {}
        self.drops = {reason: 0 for reason in REASONS}
        self.accepted = 0
        self.source_moves = 0
        self.log: List[Tuple[str, int, int]] = []
        self.counts: Dict[Tuple[int, int], int] = {}
        self.admission_beam = 0
        self.admission_info = 0
        # Error-log events as (code, beam, info); DESTINATION_MAC drops are not logged
        self.entries: List[Tuple[int, int, int]] = []

    def classify(self, frame: bytes, tuser: int) -> Tuple[Optional[str], Optional[Admitted]]:
        if tuser:
            return "fcs", None
        tagged = frame[12:14] == b"\x81\x00"
        if len(frame) != (318 if tagged else 314):
            return "length", None
        return self.header_checks(frame)

    def started(self, frame: bytes) -> Optional[int]:
        """Beam of a frame that pmt_rob sees start although it fails FCS or length."""
        if len(frame) < 64:
            return None
        reason, admitted = self.header_checks(frame)
        return admitted.beam if reason is None else None

    def header_checks(self, frame: bytes) -> Tuple[Optional[str], Optional[Admitted]]:
        """Checks 3 to 11 on a frame of at least 64 bytes."""
        tagged = frame[12:14] == b"\x81\x00"
        if int.from_bytes(frame[0:6], "big") != self.station_mac:
            return "destination_mac", None
        source_mac = int.from_bytes(frame[6:12], "big")
        offset = 12
        vid = self.port_vid
        if tagged:
            tci = int.from_bytes(frame[14:16], "big")
            tag_vid = tci & 0xFFF
            offset = 16
            if tag_vid != 0:
                vid = tag_vid
        if frame[offset:offset + 2] != b"\x08\x00":
            return "ethertype", None
        if vid == 4095:
            return "vid_reserved", None

        # IPv4
        ip = frame[offset + 2:offset + 22]
        total_length = int.from_bytes(ip[2:4], "big")
        flags_fragment = int.from_bytes(ip[6:8], "big")
        if ip[0] != 0x45 or total_length != 300 or (flags_fragment & 0x3FFF) != 0 or ip[9] != 17:
            return "ip_header", None
        if not checksum_ok(ip):
            return "ip_checksum", None
        if int.from_bytes(ip[16:20], "big") != self.station_ip:
            return "ip_destination", None

        # UDP
        udp = frame[offset + 22:offset + 30]
        port, length = struct.unpack(">HH", udp[2:6])
        if port != self.udp_port or length != 280:
            return "udp", None

        # Beamformer header
        header = frame[offset + 30:offset + 46]
        magic, version, _, beam, block, seq, count, _ = struct.unpack(">HBBHHIHH", header)
        if magic != 0x5046 or version != 1 or beam >= self.num_beams or block >= self.channel_blocks \
                or count != 256:
            return "beamformer_header", None

        # Admission
        for index, binding in enumerate(self.bindings):
            if binding.valid and binding.vid == vid and binding.source_mac == source_mac \
                    and binding.beam_first <= beam <= binding.beam_last:
                data = frame[offset + 46:offset + 46 + 256]
                return None, Admitted(beam, block, seq, data, vid, source_mac, index)
        self.admission_beam = beam
        self.admission_info = vid << 16 | source_mac & 0xFFFF
        return "admission", None

    def receive(self, frame: bytes, tuser: int) -> Optional[Admitted]:
        reason, admitted = self.classify(frame, tuser)
        if reason is not None:
            self.drops[reason] += 1
            beam = self.admission_beam if reason == "admission" else 0
            self._count(COUNTER_IDS[reason], beam)
            if reason == "admission":
                self.entries.append((COUNTER_IDS[reason], beam, self.admission_info))
            elif reason != "destination_mac":
                self.entries.append((COUNTER_IDS[reason], 0, min(len(frame), 0xFFFF)))
            return None
        previous = self.learned.get(admitted.beam)
        if previous is not None and previous != admitted.binding:
            self.source_moves += 1
            self._count(13, admitted.beam)
            self.log.append(("source_move", admitted.beam, admitted.binding))
            self.entries.append((13, admitted.beam,
                                 previous << 24 | admitted.binding << 16 | admitted.source_mac & 0xFFFF))
        self.learned[admitted.beam] = admitted.binding
        self.accepted += 1
        self._count(0, admitted.beam)
        return admitted

    def _count(self, counter: int, beam: int):
        self.counts[(counter, beam)] = self.counts.get((counter, beam), 0) + 1
