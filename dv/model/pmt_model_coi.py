# =============================================================================
# pmt_model_coi.py : coincidence veto and trigger messages
# =============================================================================

import dataclasses
from typing import Dict, List, Optional, Tuple

BLOCK_MASK = (1 << 27) - 1
MAP_SLOTS = 4
TIME_BINS = 8
TRIAL_BINS = 64
REACH_LIMIT = 15
MESSAGE_QUEUE = 4
MESSAGE_FORMAT = 0x01

FLAG_CONTINUATION = 1 << 0
FLAG_VETOED = 1 << 1
FLAG_TRIGGERED = 1 << 2
FLAG_COUNT_UNKNOWN = 1 << 6

# Counter ids of unit 9
RECORDS_VETOED, TRIGGERS_SENT, TRIGGERS_HELD_OFF, TRIGGERS_DROPPED = 0, 1, 2, 3
MAP_ERRORS, MAP_STALE, RECORDS_LOST = 4, 5, 6
BLOCKS_FORCED, CHAIN_ERRORS, CHAINS_MISSING = 9, 10, 11
FOLLOWED_COUNTERS = (0, 1, 2, 3, 4, 5, 6, 10, 11)

# Log codes of unit 9
MAP_READ, MAP_MARK, RECORD_LOST, CHAIN_READ = 0x01, 0x02, 0x03, 0x04

CHAIN_ENTRIES = 64
MAX_BOX_WIDTH = 64


def block_serial(a: int, b: int) -> int:
    """d(a, b) over 27-bit block numbers."""
    difference = (a - b) & BLOCK_MASK
    return difference - (1 << 27) if difference & (1 << 26) else difference


@dataclasses.dataclass
class CoincidenceSettings:
    veto_beams: int = 2
    decide_deadline: int = 0x10000
    trigger_holdoff: int = 16
    time_shift: int = 0
    trial_shift: int = 4


@dataclasses.dataclass
class MapWord:
    block: int
    mask: int
    damaged: bool = False


@dataclasses.dataclass
class ChainEntry:
    tag: int
    settled: bool
    snr: int
    end_seq: int


@dataclasses.dataclass
class BeamBlock:
    beam: int
    block: int
    records: List[dict]
    damaged: bool = False


class Coincidence:
    """Event map, per-block decision, veto and trigger messages of one run.

    Beam-blocks enter in the order in which clustering finishes them. The
    decision waits for every beam to reach the block; a beam-block that can
    never complete (a silent beam at the end of a run) is decided by finish(),
    as the deadline would. The message queue is either drained at once or
    never drained (stalled) while records are decided.

    damaged names the beam-blocks, as (beam, block), whose descriptor is
    read from the beam-block queue RAM with a double-bit error. Rule 4 for
    a full queue is not modelled, so blocks_forced is followed only where a
    case damages a descriptor. corrupt holds the map addresses whose word
    has a double-bit error until a mark rewrites it, and lost_records the
    (beam, block) of beam-blocks whose last record is read from the record
    queue with a double-bit error. reports counts the double-bit errors
    that reads find, each reported once on the scrub port.

    chains holds the chain table by (beam, entry), and chain_faults the
    entries whose word has a double-bit error until it is rewritten.
    log_dropped counts the log entries that are never offered (a chain_read
    entry beside a map_read entry). Entries dropped on a full log queue
    depend on timing and are not modelled.
    """

    def __init__(self, num_beams: int, num_trials: int, settings: CoincidenceSettings, stalled: bool = False):
        self.num_beams = num_beams
        self.settings = settings
        self.trial_shift = max(settings.trial_shift, num_trials.bit_length() - 1 - 6)
        self.stalled = stalled
        self.map: Dict[int, MapWord] = {}
        self.last_done: List[Optional[int]] = [None] * num_beams
        self.decided_block: Optional[int] = None
        self.pending: List[BeamBlock] = []
        self.last_peak: List[Optional[int]] = [None] * num_beams
        self.message_sequence = 0
        self.queued = 0
        self.records: List[List[dict]] = [[] for _ in range(num_beams)]
        self.messages: List[dict] = []
        self.counts: Dict[Tuple[int, int], int] = {}
        self.damaged: set = set()
        self.corrupt: set = set()
        self.lost_records: set = set()
        self.reports = 0
        self.chains: Dict[Tuple[int, int], ChainEntry] = {}
        self.chain_faults: set = set()
        self.log_dropped = 0
        self.log: List[Tuple[int, int, int]] = []

    def count(self, counter: int, beam: int):
        self.counts[(counter, beam)] = self.counts.get((counter, beam), 0) + 1

    # Cell address
    def address(self, seq: int, trial: int) -> int:
        slot = (seq >> 5) % MAP_SLOTS
        time_bin = (seq & 31) >> (self.settings.time_shift + 2)
        trial_bin = (trial >> self.trial_shift) % TRIAL_BINS
        return 512 * slot + 64 * time_bin + trial_bin

    # Event marks
    def mark(self, beam: int, seq: int, trial: int):
        block = (seq >> 5) & BLOCK_MASK
        address = self.address(seq, trial)
        word = self.map.get(address)
        if address in self.corrupt:
            self.corrupt.discard(address)
            self.map[address] = MapWord(block, 1 << beam, damaged=True)
            self.reports += 1
            self.log.append((MAP_MARK, beam, address << 16 | block & 0xFFFF))
        elif word is None or block_serial(block, word.block) > 0:
            self.map[address] = MapWord(block, 1 << beam)
        elif word.block == block:
            word.mask |= 1 << beam

    # Beam-blocks
    def beam_block(self, beam: int, block: int, records: List[dict], marks: List[Tuple[int, int]]):
        for seq, trial in marks:
            self.mark(beam, seq, trial)
        block &= BLOCK_MASK
        self.last_done[beam] = block
        self.pending.append(BeamBlock(beam, block, records, (beam, block) in self.damaged))
        self._decide_ready()

    def _reached(self, beam: int, block: int) -> bool:
        last = self.last_done[beam]
        return last is not None and 0 <= block_serial(last, block) <= REACH_LIMIT

    def _late(self, block: int) -> bool:
        decided = self.decided_block
        return decided is not None and 0 <= block_serial(decided, block) <= REACH_LIMIT

    def _decide_ready(self):
        while self.pending:
            head = self.pending[0]
            if head.damaged:
                self._force(self.pending.pop(0))
                continue
            complete = all(self._reached(beam, head.block) for beam in range(self.num_beams))
            if not complete and not self._late(head.block):
                return
            self._decide(self.pending.pop(0), complete)

    def finish(self):
        """Decides what still waits, as the deadline does at the end of a run."""
        while self.pending:
            head = self.pending.pop(0)
            if head.damaged:
                self._force(head)
            else:
                self._decide(head, True)

    def _decide(self, beam_block: BeamBlock, counts_as_decided: bool):
        if counts_as_decided:
            self.decided_block = beam_block.block
        lost = (beam_block.beam, beam_block.block) in self.lost_records
        for index, record in enumerate(beam_block.records):
            if lost and index == len(beam_block.records) - 1:
                self._lose(beam_block.beam, beam_block.block)
                continue
            self.records[beam_block.beam].append(self._record(dict(record), beam_block.block))

    # Record read from the record queue with a double-bit error
    def _lose(self, beam: int, block: int):
        self.reports += 1
        self.count(RECORDS_LOST, beam)
        self.log.append((RECORD_LOST, beam, block & 0xFFFF))

    # Descriptor with a double-bit error
    def _force(self, beam_block: BeamBlock):
        """Rule 4 at once: the decided block stays, and every record is lost with block 0 in its log entry."""
        self.reports += 1
        self.count(BLOCKS_FORCED, beam_block.beam)
        for _ in beam_block.records:
            self.count(RECORDS_LOST, beam_block.beam)
            self.log.append((RECORD_LOST, beam_block.beam, 0))

    def _record(self, record: dict, decided_block: int) -> dict:
        beam = record["beam"]
        peak_block = (record["peak_seq"] >> 5) & BLOCK_MASK
        address = self.address(record["peak_seq"], record["peak_trial"])
        word = self.map.get(address)
        unknown = False
        count = 0
        map_error = address in self.corrupt
        if map_error:
            unknown = True
            self.reports += 1
            self.count(MAP_ERRORS, beam)
            self.log.append((MAP_READ, beam, address << 16 | peak_block & 0xFFFF))
        elif word is not None and word.block == peak_block and word.damaged:
            # Logged again, though not reported, after the map_mark entry of the damage
            map_error = True
            unknown = True
            self.count(MAP_ERRORS, beam)
            self.log.append((MAP_READ, beam, address << 16 | peak_block & 0xFFFF))
        elif word is not None and block_serial(word.block, peak_block) > 0:
            unknown = True
            self.count(MAP_STALE, beam)
        elif word is not None and word.block == peak_block:
            count = bin(word.mask).count("1")
        vetoed = not unknown and count > self.settings.veto_beams
        candidate = bool(record["flags"] & FLAG_TRIGGERED)
        flags = record["flags"] & ~(FLAG_VETOED | FLAG_TRIGGERED | FLAG_COUNT_UNKNOWN)
        if vetoed:
            flags |= FLAG_VETOED
            self.count(RECORDS_VETOED, beam)
        if unknown:
            flags |= FLAG_COUNT_UNKNOWN
        record["coincidence_count"] = count
        record["flags"] = flags

        # Chain entry of the record
        n = record.get("chain", 0) if record["flags"] & FLAG_CONTINUATION else record["record_sequence"]
        n &= 0xFFFF
        key = (beam, n % CHAIN_ENTRIES)
        error = key in self.chain_faults
        entry = self.chains.get(key)
        if error:
            self.reports += 1
        if not record["flags"] & FLAG_CONTINUATION:
            judged = True
        elif error:
            judged = False
            self.count(CHAIN_ERRORS, beam)
            if map_error:
                self.log_dropped += 1
            else:
                self.log.append((CHAIN_READ, beam, n << 16 | peak_block & 0xFFFF))
            self._write_chain(key, n, True, record)
        elif entry is None or entry.tag != n >> 6:
            judged = True
            self.count(CHAINS_MISSING, beam)
        elif entry.settled and _serial32(record["peak_seq"], entry.end_seq) <= MAX_BOX_WIDTH \
                and _signed16(record["snr"]) <= entry.snr:
            judged = False
            entry.end_seq = record["end_seq"] & 0xFFFFFFFF
            if candidate:
                self.count(TRIGGERS_HELD_OFF, beam)
        else:
            judged = True

        # Trigger steps of a record judged on its own
        if judged:
            settled = vetoed or unknown
            if candidate and not vetoed and not unknown:
                peak = record["peak_seq"]
                last = self.last_peak[beam]
                if last is not None and 0 <= _serial32(peak, last) < self.settings.trigger_holdoff:
                    settled = True
                    self.count(TRIGGERS_HELD_OFF, beam)
                else:
                    sequence = self.message_sequence & 0xFFFF
                    self.message_sequence += 1
                    if self.stalled and self.queued >= MESSAGE_QUEUE:
                        self.count(TRIGGERS_DROPPED, beam)
                    else:
                        settled = True
                        self.queued += 1
                        self.last_peak[beam] = peak
                        record["flags"] |= FLAG_TRIGGERED
                        self.count(TRIGGERS_SENT, beam)
                        self.messages.append(dict(beam=beam, block=decided_block, sequence=sequence,
                                                  beats=message_beats(record, sequence)))
            self._write_chain(key, n, settled, record)
        return record

    def _write_chain(self, key: Tuple[int, int], n: int, settled: bool, record: dict):
        self.chain_faults.discard(key)
        self.chains[key] = ChainEntry(n >> 6, settled, _signed16(record["snr"]), record["end_seq"] & 0xFFFFFFFF)

    def message_lines(self) -> List[str]:
        """triggers.txt: beam, exact, sequence and the four beats per message.

        Messages of one block from several beams leave in the order in which
        the beams finish that block, so their sequence numbers are exact only
        where one beam has messages in the block.
        """
        beams_per_block: Dict[int, set] = {}
        for message in self.messages:
            beams_per_block.setdefault(message["block"], set()).add(message["beam"])
        lines = []
        for message in self.messages:
            exact = int(len(beams_per_block[message["block"]]) == 1)
            beats = " ".join(f"{beat:016x}" for beat in message["beats"])
            lines.append(f"{message['beam']} {exact} {message['sequence']} {beats}")
        return lines

    def counter_values(self) -> Dict[Tuple[int, int], int]:
        """Every followed counter of every beam, zeros included."""
        counters = list(FOLLOWED_COUNTERS) + ([BLOCKS_FORCED] if self.damaged else [])
        return {(counter, beam): self.counts.get((counter, beam), 0)
                for counter in counters for beam in range(self.num_beams)}


def _signed16(value: int) -> int:
    value &= 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


def _serial32(a: int, b: int) -> int:
    difference = (a - b) & 0xFFFFFFFF
    return difference - (1 << 32) if difference & (1 << 31) else difference


# ------------------------------------------------------------------------------
# Trigger message
# ------------------------------------------------------------------------------
def message_beats(record: dict, sequence: int) -> List[int]:
    """The four 64-bit beats of the message for a record as it leaves."""
    beat0 = (sequence & 0xFFFF) | (record["beam"] & 0xFF) << 16 | MESSAGE_FORMAT << 24 \
        | (record["peak_seq"] & 0xFFFFFFFF) << 32
    beat1 = (record["peak_trial"] & 0xFFFF) | (record["snr"] & 0xFFFF) << 16 | (record["width_index"] & 0xFF) << 32 \
        | (record["flags"] & 0xFF) << 40 | (record["coincidence_count"] & 0xFFFF) << 48
    beat2 = (record["start_seq"] & 0xFFFFFFFF) | (record["end_seq"] & 0xFFFFFFFF) << 32
    dump_start = (record["start_seq"] - 2 * record["trial_last"]) & 0xFFFFFFFF
    sweep = (2 * record["peak_trial"]) & 0xFFFF
    beat3 = dump_start | sweep << 32 | (record["record_sequence"] & 0xFFFF) << 48
    return [beat0, beat1, beat2, beat3]
