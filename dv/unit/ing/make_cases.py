#!/usr/bin/env python3
# =============================================================================
# make_cases.py : ingest test frames and expected results
# =============================================================================
"""Writes the MAC stimulus and the expected results of the ingest unit test.

Usage: make_cases.py OUTPUT_FOLDER [--seed N] [--random N] [--blocks N]

Frames are built with scapy. The expected packets, counter totals and log
events come from the small model below, written from the ingest
specification (checks in order of precedence, admission, source moves,
truncation by resets).

Files written (hexadecimal without prefix unless stated)
  config.txt     station_mac station_ip udp_port port_vid, then one line per
                 binding entry: valid vid source_mac beam_first beam_last
  stimulus.txt   one command per line:
                   B idle tdata tkeep tlast tuser   a MAC beat (idle decimal)
                   M cycles                         mac_reset for cycles (decimal)
                   C cycles                         core reset for cycles (decimal)
                   L ready                          log ready level from now on
                   W cycles                         wait (decimal core cycles)
  packets.txt    P beam block seq words good, followed for good packets by
                 32 lines "D word"
  counts.txt     id beam total (decimal)
  log.txt        code beam info
"""

import argparse
import os
import random
import struct
import sys

from scapy.layers.inet import IP, UDP
from scapy.layers.l2 import Dot1Q, Ether
from scapy.packet import Raw

# ------------------------------------------------------------------------------
# Sizes and settings (reduced build)
# ------------------------------------------------------------------------------
NUM_BEAMS = 4
CHANNEL_BLOCKS = 1
BINDING_ENTRIES = 16

STATION_MAC = 0x02005E100001
STATION_IP = 0x0A000001
UDP_PORT = 4660
PORT_VID = 10
MAC_A = 0x02005E200000
MAC_B = 0x02005E200001
MAC_C = 0x02005E200002
SOURCE_IP = 0x0A000064

BINDINGS = [
    (1, PORT_VID, MAC_A, 0, 1),
    (1, 20, MAC_B, 2, 3),
    (1, PORT_VID, MAC_C, 0, 3),
    (0, 30, MAC_A, 0, 3),
] + [(0, 0, 0, 0, 0)] * (BINDING_ENTRIES - 4)

# Counter ids and log codes
ACCEPTED, TRUNCATED, FCS, LENGTH, DESTINATION_MAC, ETHERTYPE, VID_RESERVED, \
    IP_HEADER, IP_CHECKSUM, IP_DESTINATION, UDP_CHECK, BEAMFORMER_HEADER, \
    ADMISSION, SOURCE_MOVE, LOG_LOST = range(15)

LOG_DEPTH = 4


# ------------------------------------------------------------------------------
# Frame construction
# ------------------------------------------------------------------------------
def mac_text(value):
    return ":".join(f"{(value >> (8 * (5 - i))) & 0xFF:02x}" for i in range(6))


def ip_text(value):
    return ".".join(str((value >> (8 * (3 - i))) & 0xFF) for i in range(4))


def ip_checksum(header):
    total = 0
    for i in range(0, len(header), 2):
        total += (header[i] << 8) | header[i + 1]
    while total >> 16:
        total = (total & 0xFFFF) + (total >> 16)
    return (~total) & 0xFFFF


def make_frame(rng, beam=0, block=0, seq=0, source=MAC_A, vid=None, destination=STATION_MAC,
               magic=0x5046, version=1, count=256, proto=17, dst_ip=STATION_IP, dport=UDP_PORT,
               udp_length=None, flags=0, frag=0, patch=None, payload=None):
    """Frame bytes without FCS; patch(raw, ip_start) edits the bytes afterwards."""
    if payload is None:
        payload = bytes(rng.getrandbits(8) for _ in range(256))
    header = struct.pack(">HBBHHIHH", magic, version, 0, beam, block, seq & 0xFFFFFFFF, count, 0)
    frame = Ether(dst=mac_text(destination), src=mac_text(source))
    if vid is not None:
        frame = frame / Dot1Q(prio=3, vlan=vid)
    udp_len = 8 + len(header) + len(payload) if udp_length is None else udp_length
    frame = frame / IP(src=ip_text(SOURCE_IP), dst=ip_text(dst_ip), ttl=64, id=0, proto=proto,
                       flags=flags, frag=frag) \
        / UDP(sport=5000, dport=dport, len=udp_len, chksum=0) / Raw(header + payload)
    raw = bytearray(bytes(frame))
    if patch is not None:
        patch(raw, 18 if vid is not None else 14)
    return bytes(raw), payload


def refix_checksum(raw, ip_start):
    raw[ip_start + 10:ip_start + 12] = b"\x00\x00"
    raw[ip_start + 10:ip_start + 12] = struct.pack(">H", ip_checksum(raw[ip_start:ip_start + 20]))


def frame_beats(frame, tuser, keep_override=None):
    beats = []
    for index, start in enumerate(range(0, len(frame), 8)):
        chunk = frame[start:start + 8]
        last = start + 8 >= len(frame)
        keep = (1 << len(chunk)) - 1
        if keep_override and index in keep_override:
            keep = keep_override[index]
        beats.append([int.from_bytes(chunk.ljust(8, b"\x00"), "little"), keep,
                      1 if last else 0, tuser if last else 0])
    return beats


# ------------------------------------------------------------------------------
# Model of the specification
# ------------------------------------------------------------------------------
class Model:
    def __init__(self):
        self.learned = {}
        self.counts = {}
        self.log = []
        self.packets = []
        self.log_ready = True
        self.log_fill = 0

    def count(self, ident, beam=0):
        self.counts[(ident, beam)] = self.counts.get((ident, beam), 0) + 1

    def log_event(self, code, beam, info):
        # While the log port is held, the FIFO fills and later events are lost
        if not self.log_ready:
            if self.log_fill >= LOG_DEPTH:
                self.count(LOG_LOST)
                return
            self.log_fill += 1
        self.log.append((code, beam, info))

    def set_log_ready(self, ready):
        self.log_ready = ready
        if ready:
            self.log_fill = 0

    def core_reset(self):
        self.learned = {}

    @staticmethod
    def length_ok(frame, keeps, tagged):
        if any(keep != 0xFF for keep in keeps[:-1]):
            return False
        last = keeps[-1]
        if last == 0 or (last & (last + 1)) != 0:
            return False
        return len(frame) == (318 if tagged else 314)

    def header_check(self, frame):
        """First failing header check (3 to 11) and admission details."""
        b = frame + bytes(64)
        tagged = b[12:14] == b"\x81\x00"
        o = 4 if tagged else 0
        source = int.from_bytes(b[6:12], "big")
        vid = PORT_VID
        if tagged and (int.from_bytes(b[14:16], "big") & 0xFFF) != 0:
            vid = int.from_bytes(b[14:16], "big") & 0xFFF
        beam = int.from_bytes(b[46 + o:48 + o], "big")
        details = dict(source=source, vid=vid, beam=beam,
                       block=int.from_bytes(b[48 + o:50 + o], "big"),
                       seq=int.from_bytes(b[50 + o:54 + o], "big"), entry=None)
        if int.from_bytes(b[0:6], "big") != STATION_MAC:
            return DESTINATION_MAC, details
        if b[12 + o:14 + o] != b"\x08\x00":
            return ETHERTYPE, details
        if vid == 4095:
            return VID_RESERVED, details
        ip = b[14 + o:34 + o]
        if ip[0] != 0x45 or int.from_bytes(ip[2:4], "big") != 300 or \
                (int.from_bytes(ip[6:8], "big") & 0x3FFF) != 0 or ip[9] != 17:
            return IP_HEADER, details
        total = sum((ip[i] << 8) | ip[i + 1] for i in range(0, 20, 2))
        while total >> 16:
            total = (total & 0xFFFF) + (total >> 16)
        if total != 0xFFFF:
            return IP_CHECKSUM, details
        if int.from_bytes(ip[16:20], "big") != STATION_IP:
            return IP_DESTINATION, details
        if int.from_bytes(b[36 + o:38 + o], "big") != UDP_PORT or \
                int.from_bytes(b[38 + o:40 + o], "big") != 280:
            return UDP_CHECK, details
        if int.from_bytes(b[42 + o:44 + o], "big") != 0x5046 or b[44 + o] != 1 or \
                beam >= NUM_BEAMS or details["block"] >= CHANNEL_BLOCKS or \
                int.from_bytes(b[54 + o:56 + o], "big") != 256:
            return BEAMFORMER_HEADER, details
        for entry, (valid, bvid, bmac, first, last) in enumerate(BINDINGS):
            if valid and bvid == vid and bmac == source and first <= beam <= last:
                details["entry"] = entry
                return None, details
        return ADMISSION, details

    def frame(self, frame, beats):
        keeps = [beat[1] for beat in beats]
        tuser = beats[-1][3]
        tagged = frame[12:14] == b"\x81\x00"
        o = 4 if tagged else 0
        length = min(0xFFFF, 8 * (len(beats) - 1) + bin(keeps[-1]).count("1"))
        reason, details = self.header_check(frame)
        started = len(beats) > 8 and reason is None
        length_ok = self.length_ok(frame, keeps, tagged)
        if tuser:
            outcome = FCS
        elif not length_ok:
            outcome = LENGTH
        elif reason is not None:
            outcome = reason
        else:
            outcome = ACCEPTED
        if started:
            words = min(len(beats), 40) - 8
            data = []
            if outcome == ACCEPTED:
                payload = frame[58 + o:58 + o + 256]
                data = [int.from_bytes(payload[8 * j:8 * j + 8], "little") for j in range(32)]
            self.packets.append((details["beam"] % NUM_BEAMS, details["block"] % CHANNEL_BLOCKS,
                                 details["seq"], words, outcome == ACCEPTED, data))
        beam = details["beam"]
        if outcome == ACCEPTED:
            self.count(ACCEPTED, beam)
            previous = self.learned.get(beam)
            if previous is not None and previous != details["entry"]:
                self.count(SOURCE_MOVE, beam)
                self.log_event(SOURCE_MOVE, beam,
                               (previous << 24) | (details["entry"] << 16) | (details["source"] & 0xFFFF))
            self.learned[beam] = details["entry"]
        elif outcome == ADMISSION:
            self.count(ADMISSION, beam)
            self.log_event(ADMISSION, beam, (details["vid"] << 16) | (details["source"] & 0xFFFF))
        else:
            self.count(outcome)
            if outcome != DESTINATION_MAC:
                self.log_event(outcome, 0, length)
        return outcome

    def truncated(self, cut, started_header=None):
        self.count(TRUNCATED)
        self.log_event(TRUNCATED, 0, 1 if cut else 0)
        if started_header is not None:
            beam, block, seq = started_header
            self.packets.append((beam, block, seq, None, False, []))


# ------------------------------------------------------------------------------
# Case list
# ------------------------------------------------------------------------------
class Writer:
    def __init__(self, model):
        self.model = model
        self.lines = []

    def beats(self, beats, gap=3, rng=None, beat_gap=0.0):
        for index, (tdata, tkeep, tlast, tuser) in enumerate(beats):
            idle = gap if index == 0 else 0
            if index and rng is not None and rng.random() < beat_gap:
                idle = rng.randint(1, 3)
            self.lines.append(f"B {idle} {tdata:016x} {tkeep:02x} {tlast} {tuser}")

    def frame(self, frame, tuser=0, gap=3, keep_override=None, rng=None, beat_gap=0.0):
        beats = frame_beats(frame, tuser, keep_override)
        self.beats(beats, gap, rng, beat_gap)
        return self.model.frame(frame, beats)

    def command(self, text):
        self.lines.append(text)


def build(out, seed, random_frames):
    rng = random.Random(seed)
    model = Model()
    w = Writer(model)
    seq = [100]

    def good(beam=0, **kwargs):
        seq[0] += 1
        source = {2: MAC_B, 3: MAC_B}.get(beam, MAC_A)
        vid = 20 if beam in (2, 3) else None
        args = dict(beam=beam, block=rng.randrange(CHANNEL_BLOCKS), seq=seq[0], source=source,
                    vid=vid)
        args.update(kwargs)
        return make_frame(rng, **args)[0]

    # Clean frames: untagged, tagged, priority-tagged
    w.frame(good(0))
    w.frame(good(2))
    w.frame(good(1, vid=0))
    w.frame(good(3), gap=0)
    w.frame(good(0), gap=0)

    # Every drop reason alone
    w.frame(good(0), tuser=1)
    w.frame(good(0)[:-8])
    w.frame(good(0) + bytes(8))
    w.frame(good(0)[:60])
    w.frame(good(0), keep_override={20: 0x7F})
    w.frame(good(0, destination=STATION_MAC ^ 0x100))
    w.frame(good(0, patch=lambda raw, ip: raw.__setitem__(slice(ip - 2, ip), b"\x86\xdd")))
    w.frame(good(1, vid=4095, source=MAC_A))
    w.frame(good(0, patch=lambda raw, ip: (raw.__setitem__(ip, 0x65), refix_checksum(raw, ip))))
    w.frame(good(0, patch=lambda raw, ip: (raw.__setitem__(ip, 0x46), refix_checksum(raw, ip))))
    w.frame(good(0, patch=lambda raw, ip: (raw.__setitem__(slice(ip + 2, ip + 4), b"\x01\x2d"),
                                           refix_checksum(raw, ip))))
    w.frame(good(0, flags="MF"))
    w.frame(good(0, frag=1))
    w.frame(good(0, flags="DF"))
    w.frame(good(0, proto=6))
    w.frame(good(0, patch=lambda raw, ip: raw.__setitem__(ip + 11, raw[ip + 11] ^ 1)))
    w.frame(good(0, dst_ip=STATION_IP ^ 0x100))
    w.frame(good(0, dport=UDP_PORT + 1))
    w.frame(good(0, udp_length=281))
    w.frame(good(0, magic=0x5047))
    w.frame(good(0, version=2))
    w.frame(good(NUM_BEAMS))
    w.frame(good(0, block=CHANNEL_BLOCKS))
    w.frame(good(0, count=255))
    w.frame(good(0, source=MAC_A ^ 0x8000))
    w.frame(good(2, vid=30))
    w.frame(good(3, source=MAC_A, vid=None))

    # Lengths at and past the 16-bit field: 65,536 bytes, then 65,537 and 65,543
    for extra in (0, 1, 7):
        base = good(0)
        w.frame(base + bytes(65536 + extra - len(base)))

    # Several faults in one frame: the first in precedence order counts
    w.frame(good(0, patch=lambda raw, ip: raw.__setitem__(ip + 11, raw[ip + 11] ^ 1)), tuser=1)
    w.frame(good(0, destination=STATION_MAC ^ 0x100)[:-8])
    w.frame(good(1, vid=4095, source=MAC_A,
                 patch=lambda raw, ip: raw.__setitem__(slice(ip - 2, ip), b"\x86\xdd")))
    w.frame(good(0, dst_ip=STATION_IP ^ 0x100,
                 patch=lambda raw, ip: raw.__setitem__(ip + 11, raw[ip + 11] ^ 1)))
    w.frame(good(NUM_BEAMS, dport=UDP_PORT + 1))
    w.frame(good(2, vid=30, count=255))

    # Source move and back (flapping), then a settled source
    w.frame(good(0, source=MAC_C))
    w.frame(good(0))
    w.frame(good(0))
    w.frame(good(3, source=MAC_C, vid=None))

    # Log port held: four events fit, the rest are lost
    w.command("W 200")
    w.command("L 0")
    model.set_log_ready(False)
    for _ in range(6):
        w.frame(good(0), tuser=1)
    w.command("W 200")
    w.command("L 1")
    model.set_log_ready(True)
    w.command("W 200")

    # mac_reset alone in mid-frame, then a frame offered at once
    frame = good(1, block=0)
    beats = frame_beats(frame, 0)
    w.beats(beats[:21])
    w.command("M 8")
    model.truncated(cut=True, started_header=(1, 0, seq[0]))
    w.frame(good(0), gap=0)
    w.frame(good(2))

    # core reset alone in mid-frame: the tail is discarded as one truncated frame
    frame = good(2)
    beats = frame_beats(frame, 0)
    w.beats(beats[:21])
    w.command("C 8")
    model.core_reset()
    w.beats(beats[21:], gap=0)
    model.truncated(cut=False)
    w.frame(good(0), gap=0)
    w.frame(good(2))
    w.frame(good(0, source=MAC_C))

    # mac_reset while idle, then core reset while idle, each with a frame at once
    w.command("W 50")
    w.command("M 4")
    w.frame(good(1), gap=0)
    w.command("W 50")
    w.command("C 4")
    model.core_reset()
    w.frame(good(3), gap=0)

    # Random traffic with beat gaps
    kinds = ["good", "good", "good", "fcs", "checksum", "short", "long", "admission", "move",
             "vid0", "vid4095", "dst"]
    for _ in range(random_frames):
        kind = rng.choice(kinds)
        beam = rng.randrange(NUM_BEAMS)
        gap = rng.randint(0, 6)
        if kind == "good":
            w.frame(good(beam), gap=gap, rng=rng, beat_gap=0.1)
        elif kind == "fcs":
            w.frame(good(beam), tuser=1, gap=gap, rng=rng, beat_gap=0.1)
        elif kind == "checksum":
            w.frame(good(beam, patch=lambda raw, ip: raw.__setitem__(ip + 10, raw[ip + 10] ^ 0x80)),
                    gap=gap)
        elif kind == "short":
            w.frame(good(beam)[:rng.randint(1, 313)], gap=gap, rng=rng, beat_gap=0.1)
        elif kind == "long":
            w.frame(good(beam) + bytes(rng.randint(1, 40)), gap=gap)
        elif kind == "admission":
            w.frame(good(beam, source=MAC_C ^ 1), gap=gap)
        elif kind == "move":
            w.frame(good(beam, source=MAC_C, vid=None), gap=gap)
        elif kind == "vid0":
            w.frame(good(beam % 2, vid=0), gap=gap)
        elif kind == "vid4095":
            w.frame(good(beam, vid=4095), gap=gap)
        else:
            w.frame(good(beam, destination=0xFFFFFFFFFFFF), gap=gap)
    w.command("W 300")

    # Output files
    os.makedirs(out, exist_ok=True)
    with open(os.path.join(out, "config.txt"), "w") as handle:
        handle.write(f"{STATION_MAC:012x} {STATION_IP:08x} {UDP_PORT:04x} {PORT_VID:03x}\n")
        for valid, vid, mac, first, last in BINDINGS:
            handle.write(f"{valid:x} {vid:03x} {mac:012x} {first:02x} {last:02x}\n")
    with open(os.path.join(out, "stimulus.txt"), "w") as handle:
        handle.write("\n".join(w.lines) + "\n")
    with open(os.path.join(out, "packets.txt"), "w") as handle:
        for beam, block, seq_value, words, is_good, data in model.packets:
            words_text = "ff" if words is None else f"{words:x}"
            handle.write(f"P {beam:x} {block:x} {seq_value:08x} {words_text} {1 if is_good else 0}\n")
            for word in data:
                handle.write(f"D {word:016x}\n")
    with open(os.path.join(out, "counts.txt"), "w") as handle:
        for (ident, beam), total in sorted(model.counts.items()):
            handle.write(f"{ident} {beam} {total}\n")
    with open(os.path.join(out, "log.txt"), "w") as handle:
        for code, beam, info in model.log:
            handle.write(f"{code:02x} {beam:02x} {info:08x}\n")
    print(f"{len(w.lines)} stimulus lines, {len(model.packets)} packets, "
          f"{sum(model.counts.values())} counts, {len(model.log)} log events")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--random", type=int, default=150)
    parser.add_argument("--blocks", type=int, default=1, help="CHANNEL_BLOCKS of the build")
    args = parser.parse_args()
    global CHANNEL_BLOCKS
    CHANNEL_BLOCKS = args.blocks
    build(args.out, args.seed, args.random)
    return 0


if __name__ == "__main__":
    sys.exit(main())
