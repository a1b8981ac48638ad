# =============================================================================
# pmt_model_mem.py : DRAM rings, bad slots and error responses
# =============================================================================
"""Ring slots, read classification and DRAM error responses of pmt_mem.

A fault names the unit of work whose DRAM burst gets an error response, in
the terms of the Interface Specification (DRAM layout and ring protocol):

==========  ==================================================================
client      fields
==========  ==================================================================
input       beam, block, spectrum: the input-ring write of that spectrum
series      beam, block, subband, trial: the subband-ring write of a series
tile        beam, block, spectrum, tile: the tile read of that spectrum made
            for stage-1 block ``block`` (the spectrum may lie in history)
window      beam, block, group, subband: the first DRAM burst of that window
            request of stage-2 block ``block``
==========  ==================================================================

``block`` counts blocks from the block of the first spectrum, ``spectrum``
counts from the first spectrum of that block (negative for history), and
``resp`` is SLVERR or DECERR. Each fault is turned into a line of the LPDDR5
model's fault file: the byte address of the burst and how many bursts of its
ID cover that address up to and including the one that fails.

Any fault may instead have ``resp`` LATE (its response comes ``delay``
cycles late, after the response timeout) or DROP (it never comes). A write
fault may be HOLD: the LPDDR5 model keeps WREADY low for the last beat of the
burst for ``delay`` cycles, which must lie between the response timeout and
twice the timeout less the write latency, so the ID times out while the burst
is still on the write channel and the next spectrum waits for it. Every burst
outstanding on the ID at the timeout fails. The LPDDR5 model answers an ID in
order, so these are the failing burst and the ``outstanding`` - 1 bursts of
the ID issued after it, which a fault early in a tile, a window group or a
block's series writes keeps inside that beam-block. A failed write marks its
slot bad. A late response is counted in and the ID recovers. A dropped one
leads to the second timeout, which is fatal: from then on the model treats
every tile and group as invalid, which holds only for the records released
before the fatal state in the design, so such a case is compared as a prefix.

A tile fault may also be SLOW: its response comes ``delay`` cycles late but
within the response timeout, so no data is lost. Responses of one ID come in
order, so the tiles read after it wait as well. On the last tile of a block,
with a delay of at least two block periods, the compute of that beam-block
overruns (dedispersion section 3.6): the burst is issued after the reads of
tile 0, and tile 0 is loaded and has its first row within one block period,
so the compute spans more than one block period. A delay that stays below one
block period by the plan cost and SLOW_MARGIN cycles cannot make the compute
overrun, so it only holds the reads back. Any other SLOW fault has an outcome
that depends on timing and is refused.

A stray response is a response beat that the LPDDR5 model sends for an ID
with nothing outstanding, while the pipeline is drained (``stray``).

A fault spec may name several beams (``beams``) and a run of ``spectra``
consecutive spectra from ``spectrum``, which stands for one fault per beam
and spectrum, as in a window of time in which the subordinate fails every
write.

INVALID_READS of pmt_sb1 and pmt_sb2 count the response beats with
rsp_invalid on the beam of the request: four for every tile request answered
invalid or failed, and for a window request every beat of a segment outside
the guard or in a bad slot and every beat of a failed burst. They are kept
apart (``read_counts``) and compared in the cases with DRAM faults.
"""

import dataclasses
from typing import Dict, List, Optional, Set, Tuple

from pmt_arith import serial

UNIT_MEM, UNIT_SB1, UNIT_SB2 = 4, 5, 6
INVALID_SPECTRA = 1
INPUT_WRITE_ERROR, SERIES_WRITE_ERROR, TILE_READ_ERROR, WINDOW_READ_ERROR = 3, 4, 6, 7
TILE_BAD_SLOT, WINDOW_BAD_SLOT, TILE_GUARD, WINDOW_GUARD = 10, 11, 12, 13
SERIES_REJECTED = 5
INVALID_UNITS = 1
INVALID_UNIT_CODE = 0x06
RESPONSES = {"SLVERR": 2, "DECERR": 3, "LATE": 0, "DROP": 0, "SLOW": 0, "HOLD": 0}
TIMEOUTS = ("LATE", "DROP", "HOLD")
TIMEOUT_ID0, LATE_ID0, FATAL = 14, 18, 24
RECOVERED_ID0 = 18
IDS = {"input": 0, "series": 1, "tile": 2, "window": 3}
INPUT_RING_BLOCKS = 8
INPUT_HISTORY_BLOCKS = 5
SLOT_BYTES = 64
TILE_BYTES = 128
BLOCK_MASK = 0x7FFFFFF
UNEXPECTED_RESPONSE = 22
SB1_OVERRUNS, SB1_OVERRUN_CODE = 2, 0x01
SLOW_MARGIN = 2000
INVALID_READS = 8
TILE_BEATS = 4
WRITE_LATENCY = 40


@dataclasses.dataclass
class Fault:
    client: str
    beam: int
    block: int
    resp: int
    kind: str = ""
    delay: int = 0
    outstanding: int = 16
    spectrum: int = 0
    tile: int = 0
    subband: int = 0
    trial: int = 0
    group: int = 0
    address: Optional[int] = None
    occurrence: Optional[int] = None


@dataclasses.dataclass
class LogEntry:
    unit: int
    code: int
    beam: int
    info: int
    mask: int = 0xFFFFFFFF
    subset: bool = False


class Memory:
    """Slot positions, bad marks, DRAM access counts and error responses."""

    def __init__(self, config, first_block: int, faults: List[dict]):
        self.config = config
        self.num_subbands = config.channels // 32
        beams = config.beams
        self.input_bad: List[Set[int]] = [set() for _ in range(beams)]
        self.subband_bad: List[Set[int]] = [set() for _ in range(beams)]
        self.grants = [0] * beams
        self.accesses: Dict[Tuple[int, int], int] = {}
        self.faults = [Fault(client=spec["client"], beam=beam,
                             block=(first_block + spec["block"]) & BLOCK_MASK, resp=RESPONSES[spec["resp"]],
                             kind=spec["resp"], spectrum=spec.get("spectrum", 0) + offset,
                             **{key: spec[key] for key in ("tile", "subband", "trial", "group", "delay",
                                                           "outstanding") if key in spec})
                       for spec in faults for beam in spec.get("beams", [spec.get("beam")])
                       for offset in range(spec.get("spectra", 1))]
        # Bursts of each ID still to fail after a timeout
        self.failing = {identifier: 0 for identifier in IDS.values()}
        self.fatal = False
        self.touched: Set[int] = set()
        for fault in self.faults:
            if fault.client not in IDS:
                raise ValueError(f"unknown DRAM client {fault.client}")
            if fault.kind == "HOLD" and (fault.client not in ("input", "series") or not
                                         config.response_timeout < fault.delay
                                         < 2 * config.response_timeout - 2 * WRITE_LATENCY):
                raise ValueError("a HOLD fault needs a write and a delay between the response timeout and twice "
                                 "the timeout less the write latency")
        self.counts: Dict[Tuple[int, int, int], int] = {}
        self.read_counts: Dict[Tuple[int, int, int], int] = {}
        self.log: List[LogEntry] = []

        # K outside 2 to SUBBAND_RING_BLOCKS rejects every series write and
        # fails every window read on the guard
        self.ring_out_of_range = not 2 <= config.ring_blocks <= config.ring_blocks_limit

    # Bookkeeping
    def _count(self, unit: int, counter: int, beam: int, amount: int = 1):
        key = (unit, counter, beam)
        self.counts[key] = self.counts.get(key, 0) + amount

    def _invalid_reads(self, unit: int, beam: int, beats: int = 1):
        key = (unit, INVALID_READS, beam)
        self.read_counts[key] = self.read_counts.get(key, 0) + beats

    def _access(self, client: str, address: int) -> int:
        key = (IDS[client], address)
        self.accesses[key] = self.accesses.get(key, 0) + 1
        return self.accesses[key]

    def _fault(self, client: str, beam: int, block: int, **fields) -> Optional[Fault]:
        for fault in self.faults:
            if fault.client == client and fault.beam == beam and fault.block == block and fault.address is None \
                    and all(getattr(fault, key) == value for key, value in fields.items()):
                return fault
        return None

    def _hit(self, fault: Fault, address: int, occurrence: int):
        fault.address = address
        fault.occurrence = occurrence

    # Addresses
    def input_address(self, beam: int, slot: int, seq: int) -> int:
        spectrum = (beam * INPUT_RING_BLOCKS + slot) * 32 + (seq & 31)
        return self.config.input_ring_base + spectrum * self.config.channels

    def series_address(self, beam: int, subband: int, trial: int, slot: int) -> int:
        series = ((beam * self.num_subbands + subband) * 128 + trial) * self.config.ring_blocks + slot
        return self.config.subband_ring_base + series * SLOT_BYTES

    # Input ring
    def new_input_block(self, beam: int, slot: int):
        self.input_bad[beam].discard(slot)

    def input_write(self, beam: int, block: int, slot: int, seq: int):
        address = self.input_address(beam, slot, seq)
        occurrence = self._access("input", address)
        if self._cut("input", beam, block):
            self.input_bad[beam].add(slot)
            return
        fault = self._fault("input", beam, block, spectrum=(seq - 32 * block) & 0xFFFFFFFF)
        if fault is None:
            return
        self._hit(fault, address, occurrence)
        self.input_bad[beam].add(slot)
        if fault.kind in TIMEOUTS:
            self._timeout(fault, beam, block)
            return
        self.touched.add(beam)
        self._count(UNIT_MEM, INPUT_WRITE_ERROR, beam)
        self.log.append(LogEntry(UNIT_MEM, INPUT_WRITE_ERROR, beam, fault.resp << 30 | block))

    def invalid_spectrum(self, beam: int, slot: int):
        """A spectrum that arrived with invalid set spoils its input-ring slot."""
        self.input_bad[beam].add(slot)
        self._count(UNIT_MEM, INVALID_SPECTRA, beam)

    def tile_reads(self, beam: int, block: int, slot: int, histories: Optional[List[int]],
                   first_valid_seq: Optional[int], cost: int = 0) -> Set[int]:
        """Tiles of stage-1 block made invalid by a bad slot or an error response."""
        invalid = set()
        if histories is None:
            return invalid
        if self.fatal:
            return set(range(len(histories)))
        for tile, history in enumerate(histories):
            for t in range(-history, 32):
                seq = (32 * block + t) & 0xFFFFFFFF
                back = (block - (seq >> 5)) & BLOCK_MASK
                if back > INPUT_HISTORY_BLOCKS:
                    self._count(UNIT_MEM, TILE_GUARD, beam)
                    self.log.append(LogEntry(UNIT_MEM, TILE_GUARD, beam, seq >> 5))
                    self._invalid_reads(UNIT_SB1, beam, TILE_BEATS)
                    invalid.add(tile)
                    continue
                if first_valid_seq is not None and serial(seq, first_valid_seq) < 0:
                    continue
                read_slot = (slot - back) % INPUT_RING_BLOCKS
                if read_slot in self.input_bad[beam]:
                    self._count(UNIT_MEM, TILE_BAD_SLOT, beam)
                    self._invalid_reads(UNIT_SB1, beam, TILE_BEATS)
                    invalid.add(tile)
                    continue
                address = self.input_address(beam, read_slot, seq) + TILE_BYTES * tile
                occurrence = self._access("tile", address)
                if self._cut("tile", beam, seq >> 5):
                    self._invalid_reads(UNIT_SB1, beam, TILE_BEATS)
                    invalid.add(tile)
                    continue
                fault = self._fault("tile", beam, block, spectrum=t, tile=tile)
                if fault is not None and fault.kind == "SLOW":
                    self._hit(fault, address, occurrence)
                    self._slow_tile(fault, beam, block, tile == len(histories) - 1, cost)
                elif fault is not None and fault.kind in TIMEOUTS:
                    self._hit(fault, address, occurrence)
                    self._timeout(fault, beam, seq >> 5)
                    self._invalid_reads(UNIT_SB1, beam, TILE_BEATS)
                    invalid.add(tile)
                elif fault is not None:
                    self._hit(fault, address, occurrence)
                    self.touched.add(beam)
                    self._count(UNIT_MEM, TILE_READ_ERROR, beam)
                    self.log.append(LogEntry(UNIT_MEM, TILE_READ_ERROR, beam, fault.resp << 30 | (seq >> 5)))
                    self._invalid_reads(UNIT_SB1, beam, TILE_BEATS)
                    invalid.add(tile)
        return invalid

    def _slow_tile(self, fault: Fault, beam: int, block: int, last_tile: bool, cost: int):
        period = 256 * self.config.channels // 5
        if 0 < self.config.response_timeout <= fault.delay + 1000:
            raise ValueError("a SLOW tile fault must stay within the response timeout")
        if fault.delay + cost + SLOW_MARGIN < period:
            return
        if not last_tile or fault.delay < 2 * period:
            raise ValueError(f"a SLOW tile fault needs a delay under {period - cost - SLOW_MARGIN} cycles, or the "
                             f"last tile and a delay of at least {2 * period} cycles")
        self._count(UNIT_SB1, SB1_OVERRUNS, beam)
        self.log.append(LogEntry(UNIT_SB1, SB1_OVERRUN_CODE, beam, block & BLOCK_MASK))

    def stray(self, channel: str, identifier: int):
        """A response beat for an ID with nothing outstanding, dropped and counted on beam 0."""
        self._count(UNIT_MEM, UNEXPECTED_RESPONSE, 0)
        self.log.append(LogEntry(UNIT_MEM, UNEXPECTED_RESPONSE, 0, (4 if channel == "B" else 0) | identifier))

    def _timeout(self, fault: Fault, beam: int, block: int):
        identifier = IDS[fault.client]
        self.failing[identifier] = fault.outstanding
        self._cut(fault.client, beam, block, logged=fault.kind != "DROP")
        self._count(UNIT_MEM, TIMEOUT_ID0 + identifier, 0)
        self.log.append(LogEntry(UNIT_MEM, TIMEOUT_ID0 + identifier, 0, fault.outstanding, mask=0xFFFF))

        # In the fatal state every request fails, and only the records before it are compared
        if fault.kind == "DROP":
            self.fatal = True
            self.failing[identifier] = 0
            self._count(UNIT_MEM, FATAL, 0)
            self.log.append(LogEntry(UNIT_MEM, FATAL, 0, identifier, mask=0x3))
        else:
            self._count(UNIT_MEM, LATE_ID0 + identifier, 0, fault.outstanding)
            self.log.append(LogEntry(UNIT_MEM, RECOVERED_ID0 + identifier, 0, fault.outstanding, mask=0xFFFF))

    def _cut(self, client: str, beam: int, block: int, logged: bool = True) -> bool:
        """True when this burst is one of those cut by a timeout; counts and logs it."""
        identifier = IDS[client]
        if not self.failing[identifier]:
            return False
        self.failing[identifier] -= 1
        self.touched.add(beam)
        counter = (INPUT_WRITE_ERROR, SERIES_WRITE_ERROR, TILE_READ_ERROR, WINDOW_READ_ERROR)[identifier]
        self._count(UNIT_MEM, counter, beam)

        # Cut bursts are logged with response 0. The log queue of pmt_mem may
        # shed some of a run of them, so each entry is only allowed.
        if logged:
            self.log.append(LogEntry(UNIT_MEM, counter, beam, block & BLOCK_MASK, mask=0xC7FFFFFF, subset=True))
        return True

    # Subband ring
    def grant(self, beam: int) -> int:
        """Subband slot of the beam's next stage-1 block; its bad mark is cleared."""
        slot = self.grants[beam] % self.config.ring_blocks
        self.grants[beam] += 1
        self.subband_bad[beam].discard(slot)
        return slot

    def series_writes(self, beam: int, block: int, slot: int, series_keys):
        if self.ring_out_of_range:
            self._rejected_writes(beam, block, len(series_keys))
            return
        for subband, trial in sorted(series_keys):
            address = self.series_address(beam, subband, trial, slot)
            occurrence = self._access("series", address)
            if self._cut("series", beam, block):
                self.subband_bad[beam].add(slot)
                continue
            fault = self._fault("series", beam, block, subband=subband, trial=trial)
            if fault is not None and fault.kind in TIMEOUTS:
                self._hit(fault, address, occurrence)
                self.subband_bad[beam].add(slot)
                self._timeout(fault, beam, block)
            elif fault is not None:
                self._hit(fault, address, occurrence)
                self.touched.add(beam)
                self.subband_bad[beam].add(slot)
                self._count(UNIT_MEM, SERIES_WRITE_ERROR, beam)
                self.log.append(LogEntry(UNIT_MEM, SERIES_WRITE_ERROR, beam, fault.resp << 30 | block))

    def _rejected_writes(self, beam: int, block: int, writes: int):
        """Series writes rejected while K is out of range, each counted and logged.

        The log queue of pmt_mem sheds most of such a run, so only the first
        entry of the run, which finds the queue empty, is required.
        """
        for _ in range(writes):
            first = not any(entry.code == SERIES_REJECTED for entry in self.log)
            self._count(UNIT_MEM, SERIES_REJECTED, beam)
            self.log.append(LogEntry(UNIT_MEM, SERIES_REJECTED, beam, block & BLOCK_MASK, subset=not first))

    def _guard_window(self, beam: int, block: int, delays) -> Set[int]:
        """Every window request of the block fails the guard while K is out of range."""
        for group in range(delays.coarse.shape[0]):
            for subband in range(self.num_subbands):
                start = 32 * block - int(delays.base[group, subband]) - 15
                align = start % 16
                self._count(UNIT_MEM, WINDOW_GUARD, beam)
                self.log.append(LogEntry(UNIT_MEM, WINDOW_GUARD, beam, (start - align) >> 5 & BLOCK_MASK,
                                         subset=True))
                self._invalid_reads(UNIT_SB2, beam, 3 if align <= 1 else 4)
        return set(range(delays.coarse.shape[0]))

    def window_reads(self, beam: int, block: int, slot: int, delays, first_valid_block: Optional[int]) -> Set[int]:
        """Groups of stage-2 block made invalid by the guard, a bad slot or an error response."""
        invalid = set()
        if delays is None:
            return invalid
        if self.fatal:
            return set(range(delays.coarse.shape[0]))
        if self.ring_out_of_range:
            return self._guard_window(beam, block, delays)
        depth = self.config.max_delay_after_load or self.config.max_delay_blocks
        for group in range(delays.coarse.shape[0]):
            for subband in range(self.num_subbands):
                trial = int(delays.coarse[group, subband])
                start = 32 * block - int(delays.base[group, subband]) - 15
                align = start % 16
                beats = 3 if align <= 1 else 4
                first = start - align
                guard = bad = False
                guard_block = 0
                segments: List[Tuple[int, List[int]]] = []
                for beat in range(beats):
                    sample = first + 16 * beat
                    read_block = sample >> 5
                    back = (block - read_block) & BLOCK_MASK
                    read_slot = (slot - back) % self.config.ring_blocks
                    if back > depth:
                        if not guard:
                            guard_block = read_block & BLOCK_MASK
                        guard = True
                        self._invalid_reads(UNIT_SB2, beam)
                    elif first_valid_block is not None and serial(read_block & BLOCK_MASK, first_valid_block,
                                                                  27) < 0:
                        pass
                    elif read_slot in self.subband_bad[beam]:
                        bad = True
                        self._invalid_reads(UNIT_SB2, beam)
                    else:
                        address = self.series_address(beam, subband, trial, read_slot) + 32 * (sample >> 4 & 1)
                        if segments and segments[-1][0] == read_block:
                            segments[-1][1].append(address)
                        else:
                            segments.append((read_block, [address]))
                if guard:
                    self._count(UNIT_MEM, WINDOW_GUARD, beam)
                    self.log.append(LogEntry(UNIT_MEM, WINDOW_GUARD, beam, guard_block))
                    invalid.add(group)
                if bad:
                    self._count(UNIT_MEM, WINDOW_BAD_SLOT, beam)
                    invalid.add(group)

                # Neighbouring DRAM segments share a burst unless the second
                # starts at slot 0 of the ring or on a 4 KB page
                bursts: List[Tuple[int, List[int]]] = []
                previous_block = None
                for read_block, addresses in segments:
                    joined = previous_block is not None and read_block == previous_block + 1 \
                        and (addresses[0] - self.config.subband_ring_base) % (self.config.ring_blocks * SLOT_BYTES) \
                        and addresses[0] % 4096
                    if joined:
                        bursts[-1][1].extend(addresses)
                    else:
                        bursts.append((read_block & BLOCK_MASK, list(addresses)))
                    previous_block = read_block

                # A burst's log entry names the block of its first segment
                fault = self._fault("window", beam, block, group=group, subband=subband)
                for index, (read_block, burst) in enumerate(bursts):
                    occurrences = [self._access("window", address) for address in burst]
                    if self.fatal or self._cut("window", beam, read_block):
                        self._invalid_reads(UNIT_SB2, beam, len(burst))
                        invalid.add(group)
                    elif index == 0 and fault is not None and fault.kind in TIMEOUTS:
                        self._hit(fault, burst[0], occurrences[0])
                        self._timeout(fault, beam, read_block)
                        self._invalid_reads(UNIT_SB2, beam, len(burst))
                        invalid.add(group)
                    elif index == 0 and fault is not None:
                        self._hit(fault, burst[0], occurrences[0])
                        self.touched.add(beam)
                        self._count(UNIT_MEM, WINDOW_READ_ERROR, beam)
                        self.log.append(LogEntry(UNIT_MEM, WINDOW_READ_ERROR, beam, fault.resp << 30 | read_block))
                        self._invalid_reads(UNIT_SB2, beam, len(burst))
                        invalid.add(group)
        return invalid

    # Results
    def fault_lines(self) -> List[str]:
        lines = []
        for fault in self.faults:
            if fault.address is None:
                raise ValueError(f"fault {fault} names no DRAM burst of the run")
            channel = "W" if fault.client in ("input", "series") else "R"
            kind = "LATE" if fault.kind == "SLOW" else fault.kind
            lines.append(f"{channel} {IDS[fault.client]} {fault.address:x} {fault.occurrence} {kind} "
                         f"{fault.delay}")
        return lines

    def fault_beams(self) -> Set[int]:
        """Beams with a burst that failed, whether named by a fault or cut by a timeout."""
        return self.touched | {fault.beam for fault in self.faults if fault.kind != "SLOW"}

    def fatal_seq(self) -> Optional[int]:
        """First sequence of the block whose burst is dropped, None without a fatal fault."""
        blocks = [fault.block for fault in self.faults if fault.kind == "DROP"]
        return 32 * blocks[0] & 0xFFFFFFFF if blocks else None
