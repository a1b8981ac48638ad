# =============================================================================
# pmt_model_rob.py : reorder window model
# =============================================================================
"""Reorder window at transaction level.

Every packet is decided at once, so tokens leave in the order the window
releases them. The lost-beam timeout is followed when every packet comes with
its arrival time in core cycles; a gap within TIMEOUT_MARGIN cycles of the
limit is reported as ambiguous, because the declaration also depends on the
pipeline and on the order in which beams are checked. Other beams are
declared lost at a packet once their silence is past the limit by the margin.
A time base step or resynchronization is decided once with the beams inside
the margin live and once with each set of them lost, and is reported as
ambiguous when the outcomes differ. A rejoining beam whose last accepted
packet lies within the margin of the timeout is treated the same way, once
returning and once not. The wait for a beam that is still finishing an
earlier epoch before a resynchronization is left out.

A slot is taken as sent when it leaves the window, which frees its epoch
mark at once. Both marks of a beam can then be in use only with the first
start after a resynchronization held at an empty head and a rejoin slot not
yet reached, so the model never sees the case of a rejoin refused for want
of a mark that stalled slot tokens give pmt_rob. It refuses the rejoin when
it does, as pmt_rob would.

A commit takes effect when it is written (commit). While it is pending,
tokens of its block and later carry the new bank, but a beam that is inside a
block when the commit is written keeps the current bank to the end of that
block, so a beam changes bank only at a block boundary. The commit passes once
every beam's next slot lies after the first slot of its block and outside a
block begun under the old bank. A block already passed therefore takes effect
at the next block boundary, and with NEW_EPOCH that beam-block starts an epoch.

The buffer pool is followed for overruns. A buffer is held from its packet
until its token leaves the window, and pmt_nrm is taken to return it at
once. With pool_timing set, a packet is reported as ambiguous where pmt_nrm,
taking NRM_TOKEN_CYCLES per channel block of a token, would still hold enough
buffers to change whether the packet finds one, so a case that relies on
overruns must leave pmt_nrm time to drain between packets.

A data queue entry read with a double-bit error is dropped and its slot leaves
flagged. With the queue copy readable its buffer is released at once. An entry
lost in both copies keeps its buffer until the queue has drained past it,
which the model takes to happen before any later packet needs the buffer.

While consumer_stalled is set, pmt_nrm takes no token with a buffer, so every
buffer that leaves the window stays held in the data queue until the stall
ends. A case stalls the input ring only after a run of flagged slots, which
pmt_nrm takes before it stops.
"""

import dataclasses
import itertools
from typing import Callable, Dict, List, Optional

from pmt_arith import serial

WINDOW = 16
BLOCK = 32
MASK = 0xFFFFFFFF
TIMEOUT_MARGIN = 256
EPOCH_MARKS = 2
POOL_PER_BEAM = 17
NRM_TOKEN_CYCLES = 160

# Counter ids
WRITTEN = 0
DUPLICATE = 1
LATE = 2
AHEAD = 3
OUTSIDE = 4
OVERRUN = 5
REJOIN_DROP = 6
ABORTED = 7
SLOT_FLAGGED = 8
BEAM_LOST = 9
STREAM_RESYNC = 10
LOG_DROPPED = 12
QUEUE_ERROR = 13
COUNTER_NAMES = {WRITTEN: "WRITTEN", DUPLICATE: "DUPLICATE", LATE: "LATE", AHEAD: "AHEAD", OUTSIDE: "OUTSIDE",
                 OVERRUN: "OVERRUN", REJOIN_DROP: "REJOIN_DROP", ABORTED: "ABORTED", SLOT_FLAGGED: "SLOT_FLAGGED",
                 BEAM_LOST: "BEAM_LOST", STREAM_RESYNC: "STREAM_RESYNC", LOG_DROPPED: "LOG_DROPPED",
                 QUEUE_ERROR: "QUEUE_ERROR"}

# Log codes of the queue errors, and QUEUE_ERROR info
LOG_QUEUE_ERROR = 6
LOG_BUFFER_RECOVERED = 7
FROM_COPY, BOTH_LOST = 1, 2


@dataclasses.dataclass
class SlotToken:
    beam: int
    seq: int
    epoch_start: bool
    bank: int
    has_buffer: bool
    present: int
    data: List[Optional[bytes]]


@dataclasses.dataclass
class BeamState:
    head: int = 0
    reach: int = 0
    outside: Optional[int] = None
    marks: List[int] = dataclasses.field(default_factory=list)
    slots: Dict[int, Dict[int, bytes]] = dataclasses.field(default_factory=dict)
    lost: bool = False
    rejoin: Optional[int] = None
    last_accept: Optional[float] = None
    # Head still at N of the last resynchronization, so LATE packets keep the beam alive
    head_at_start: bool = False


@dataclasses.dataclass
class Commit:
    block: int
    bank: int
    # Beams still inside a block begun under the old bank
    finishing: set = dataclasses.field(default_factory=set)


@dataclasses.dataclass
class Counting:
    beams: List[int]
    quorum: int
    returning: List[int]
    carrying: int
    provisional: bool
    # Lost beams that are not returning, which outvote the carrying beams under the provisional rules
    group: List[int]


def block_ceiling(seq: int) -> int:
    return (seq + (-seq % BLOCK)) & MASK


class Reorder:
    """Window of 16 spectra per beam behind a time base reached by a quorum of counting beams."""

    def __init__(self, num_beams: int, channel_blocks: int, max_jump: int, resync_beams: int,
                 commit_block: int = 0, beam_timeout: int = 0):
        self.num_beams = num_beams
        self.channel_blocks = channel_blocks
        self.max_jump = max_jump
        self.quorum = min(max(resync_beams, 1), num_beams)
        self.uncertain: List[int] = []
        self.commit_block = commit_block
        self.synced = False
        self.time_base = 0
        self.provisional = False
        self.beams = [BeamState() for _ in range(num_beams)]
        self.counts: Dict[tuple, int] = {}
        self.beam_timeout = beam_timeout
        self.ambiguous: List[str] = []

        # Buffer pool
        self.pool_buffers = POOL_PER_BEAM * num_beams
        self.consumer_stalled = False
        self.queue_held = 0
        self.nrm_token_cycles = NRM_TOKEN_CYCLES * channel_blocks
        self.nrm_idle = 0.0
        self.returns: List[float] = []
        self.now: Optional[float] = None
        self.pool_timing = False
        # Queue entries read with a double-bit error, {(beam, seq): copies in error},
        # and their log events (code, beam, info)
        self.queue_errors: Dict[tuple, int] = {}
        self.queue_log: List[tuple] = []
        # Commit of the configuration before traffic passed at once with bank 1
        self.current_bank = 1
        self.commit_pending: Optional[Commit] = None
        # Frame being received, and the frames at which commits passed
        self.frame_index: Optional[int] = None
        self.passed_frames: List[Optional[int]] = []
        # Beams whose first beam-block of a NEW_EPOCH bank is still to leave, {beam: bank}
        self.epoch_due: Dict[int, int] = {}

    # ------------------------------------------------------------------------------
    # Bookkeeping
    # ------------------------------------------------------------------------------
    def _count(self, counter: int, beam: int):
        self.counts[(counter, beam)] = self.counts.get((counter, beam), 0) + 1

    def counter_summary(self):
        return {f"{COUNTER_NAMES[counter]}[{beam}]": value for (counter, beam), value in sorted(self.counts.items())}

    # ------------------------------------------------------------------------------
    # Commit
    # ------------------------------------------------------------------------------
    def commit(self, block: int, new_epoch: bool, bank: int):
        """COMMIT_CONTROL START written now with COMMIT_BLOCK block, for the inactive bank."""
        finishing = {beam for beam, state in enumerate(self.beams) if self.synced and state.head % BLOCK}
        self.commit_pending = Commit(block & 0x7FFFFFF, bank, finishing)
        if new_epoch:
            self.epoch_due = {beam: bank for beam in range(self.num_beams)}
        self._commit_check()

    def _commit_check(self):
        commit = self.commit_pending
        if commit is None:
            return
        first = (commit.block << 5) & MASK
        # Before the first resynchronization the commit passes at once
        if self.synced and (commit.finishing or any(serial(state.head, first) <= 0 for state in self.beams)):
            return
        self.current_bank = commit.bank
        self.commit_pending = None
        self.passed_frames.append(self.frame_index)

    def _bank(self, beam: int, seq: int) -> int:
        commit = self.commit_pending
        if commit is not None and beam not in commit.finishing and serial(seq >> 5, commit.block, 27) >= 0:
            return commit.bank
        return self.current_bank

    def _block_boundary(self, beam: int):
        """The beam's next slot starts a block, so a block begun under the old bank is over."""
        if self.commit_pending is not None:
            self.commit_pending.finishing.discard(beam)

    def aborted(self, beam: int):
        self._count(ABORTED, beam)

    def stall_consumer(self, stalled: bool):
        """Input ring stalled or running again, each time with the pipeline drained while the stream is held."""
        self.consumer_stalled = stalled
        self.queue_held = 0
        self.nrm_idle = 0.0
        self.returns = []

    # ------------------------------------------------------------------------------
    # Buffer pool
    # ------------------------------------------------------------------------------
    def _held(self) -> int:
        return sum(1 for state in self.beams for slot in state.slots.values() if slot)

    def _buffer_free(self, beam: int, seq: int) -> bool:
        """Whether a packet finds a buffer at its header."""
        free = self.pool_buffers - self._held() - self.queue_held
        if self.pool_timing and self.now is not None:
            draining = sum(1 for cycle in self.returns if cycle > self.now)
            self.returns = [cycle for cycle in self.returns if cycle > self.now]
            if (free > 0) != (free - draining > 0):
                self.ambiguous.append(f"beam {beam} seq {seq}: {free} buffers free, {draining} of them may "
                                      "still be in pmt_nrm")
        return free > 0

    # ------------------------------------------------------------------------------
    # Release
    # ------------------------------------------------------------------------------
    def _pass_head(self, beam: int, out: List[SlotToken]):
        state = self.beams[beam]
        seq = state.head
        slot = state.slots.pop(seq, None) or {}
        present = 0
        data: List[Optional[bytes]] = [None] * self.channel_blocks
        for block, payload in slot.items():
            present |= 1 << block
            data[block] = payload
        copies = self.queue_errors.pop((beam, seq), 0) if present else 0
        if copies:
            # The queue entry is dropped, so the slot leaves flagged and its buffer is released
            present = 0
            data = [None] * self.channel_blocks
            if copies == 1:
                self._count(QUEUE_ERROR, beam)
                self.queue_log.append((LOG_QUEUE_ERROR, beam, FROM_COPY))
            else:
                self._count(QUEUE_ERROR, 0)
                self.queue_log += [(LOG_QUEUE_ERROR, 0, BOTH_LOST), (LOG_BUFFER_RECOVERED, 0, 1)]
        if present and self.consumer_stalled:
            self.queue_held += 1
        elif self.pool_timing and self.now is not None:
            start = max(self.now, self.nrm_idle)
            self.nrm_idle = start + self.nrm_token_cycles
            if present:
                self.returns.append(self.nrm_idle)
        epoch = seq in state.marks
        state.marks = [mark for mark in state.marks if mark != seq]
        bank = self._bank(beam, seq)
        if self.epoch_due.get(beam) == bank and (epoch or seq & (BLOCK - 1) == 0):
            epoch = True
            del self.epoch_due[beam]
        out.append(SlotToken(beam, seq, epoch, bank, present != 0, present, data))
        if present != (1 << self.channel_blocks) - 1:
            self._count(SLOT_FLAGGED, beam)
        state.head = (seq + 1) & MASK
        state.head_at_start = False
        if state.head % BLOCK == 0:
            self._block_boundary(beam)
        if state.rejoin is not None and serial(state.head, state.rejoin) > 0:
            state.rejoin = None
        self._commit_check()

    def _advance(self, beam: int, target: int, out: List[SlotToken]):
        while serial(target, self.beams[beam].head) > 0:
            self._pass_head(beam, out)

    def _complete(self, beam: int) -> bool:
        state = self.beams[beam]
        return len(state.slots.get(state.head, ())) == self.channel_blocks

    def _settle(self, out: List[SlotToken]):
        for beam, state in enumerate(self.beams):
            while True:
                if self.synced and serial(self.time_base, state.head) >= WINDOW:
                    self._advance(beam, (self.time_base - WINDOW + 1) & MASK, out)
                    if serial((state.head - 1) & MASK, state.reach) > 0:
                        state.reach = (state.head - 1) & MASK
                elif self._complete(beam):
                    self._pass_head(beam, out)
                else:
                    break

    # ------------------------------------------------------------------------------
    # Resynchronization
    # ------------------------------------------------------------------------------
    def _resync_start(self, beam: int, seq: int, counting: Counting) -> Optional[int]:
        """N when the beams consistent with the outside packet reach the number needed."""
        if counting.provisional and beam in counting.group:
            group, needed = counting.group, counting.carrying + 1
        elif beam in counting.beams:
            group, needed = counting.beams, counting.quorum
        else:
            return None
        consistent = [self.beams[index].outside for index in group if self.beams[index].outside is not None
                      and abs(serial(self.beams[index].outside, seq)) <= self.max_jump]
        if len(consistent) < needed:
            return None
        newest = consistent[0]
        for outside in consistent[1:]:
            if serial(outside, newest) > 0:
                newest = outside
        return block_ceiling(newest)

    def _outside(self, beam: int, seq: int, out: List[SlotToken], now: Optional[float] = None):
        self.beams[beam].outside = seq
        start = self._decide(f"resynchronization at beam {beam} seq {seq}",
                             lambda counting: self._resync_start(beam, seq, counting))
        if start is None:
            return
        for index, state in enumerate(self.beams):
            if self.synced:
                self._advance(index, (state.head + WINDOW) & MASK, out)
            state.head = start
            state.reach = (start - 1) & MASK
            state.outside = None
            state.marks = [start]
            state.slots = {}
            state.lost = False
            state.rejoin = None
            state.last_accept = now
            state.head_at_start = True
            self._block_boundary(index)
        self.synced = True
        self.provisional = False
        self.time_base = (start - 1) & MASK
        self._count(STREAM_RESYNC, beam)
        self._commit_check()

    # ------------------------------------------------------------------------------
    # Time base
    # ------------------------------------------------------------------------------
    def _time_base_step(self, seq: int, counting: Counting) -> Optional[int]:
        """v, the newest sequence from seq - WINDOW to seq that Qe counting beams reached, if after T."""
        quorum = counting.quorum
        distances = sorted(min(max(serial(seq, self.beams[index].reach), 0), WINDOW + 1)
                           for index in counting.beams)
        if len(distances) < quorum or distances[quorum - 1] > WINDOW:
            return None
        step = (seq - distances[quorum - 1]) & MASK
        return step if serial(step, self.time_base) > 0 else None

    # ------------------------------------------------------------------------------
    # Counting beams and quorum in force
    # ------------------------------------------------------------------------------
    def _live(self, beam: int) -> bool:
        state = self.beams[beam]
        return not state.lost and state.rejoin is None

    def _returning(self, beam: int) -> bool:
        """Rejoining with an accepted packet within the timeout; a beam inside the margin counts as returning."""
        state = self.beams[beam]
        if state.rejoin is None:
            return False
        if not self.beam_timeout or self.now is None or state.last_accept is None:
            return True
        return self.now - state.last_accept < self.beam_timeout + TIMEOUT_MARGIN

    def _counting(self, taken_lost=()) -> Counting:
        """Counting beams and Qe, with the beams of taken_lost lost or no longer returning."""
        live = [beam for beam in range(self.num_beams) if self._live(beam) and beam not in taken_lost]
        returning = [beam for beam in range(self.num_beams) if self._returning(beam) and beam not in taken_lost]
        if live:
            beams, level = live, len(live)
        else:
            beams, level = returning or list(range(self.num_beams)), len(returning)
        carrying = len(live) + len(returning)
        provisional = self.synced and (self.provisional or not live) and carrying < self.quorum
        group = [beam for beam in range(self.num_beams) if beam not in live and beam not in returning]
        return Counting(beams, max(1, min(self.quorum, level)), returning, carrying, provisional, group)

    def _decide(self, decision: str, rule: Callable[[Counting], Optional[int]]) -> Optional[int]:
        """The rule's outcome with the beams near their timeout live; ambiguous if any of them lost changes it."""
        outcome = rule(self._counting())
        for size in range(1, len(self.uncertain) + 1):
            for taken_lost in itertools.combinations(self.uncertain, size):
                other = rule(self._counting(taken_lost))
                if other != outcome:
                    self.ambiguous.append(f"{decision}: {outcome} with beams {self.uncertain} live, {other} "
                                          f"with beams {list(taken_lost)} lost, beams near their timeout")
                    return outcome
        return outcome

    def _sweep_timeouts(self, beam: int, now: Optional[float]):
        """Other beams silent past the limit by the margin are lost by now; those near it are uncertain."""
        self.uncertain = []
        if not self.beam_timeout or now is None:
            return
        for index, state in enumerate(self.beams):
            if state.lost or state.last_accept is None:
                continue
            silence = now - state.last_accept
            if state.rejoin is not None:
                # Returning or not, the packet's own beam included
                if abs(silence - self.beam_timeout) < TIMEOUT_MARGIN:
                    self.uncertain.append(index)
            elif index == beam:
                continue
            elif silence >= self.beam_timeout + TIMEOUT_MARGIN:
                state.lost = True
                self._count(BEAM_LOST, index)
            elif silence > self.beam_timeout - TIMEOUT_MARGIN:
                self.uncertain.append(index)

    # ------------------------------------------------------------------------------
    # Packets
    # ------------------------------------------------------------------------------
    def _check_timeout(self, beam: int, now: Optional[float]):
        state = self.beams[beam]
        # A lost or rejoining beam is not timed, so a loss is declared once
        if not self.beam_timeout or now is None or state.last_accept is None or state.lost:
            return
        if state.rejoin is not None:
            return
        silence = now - state.last_accept
        if abs(silence - self.beam_timeout) < TIMEOUT_MARGIN:
            self.ambiguous.append(f"beam {beam} silent for {silence:.0f} cycles against a timeout of "
                                  f"{self.beam_timeout}")
        if silence >= self.beam_timeout:
            state.lost = True
            self._count(BEAM_LOST, beam)

    def finish(self):
        """The stream has stopped: the core-clock timeout declares every live beam lost."""
        if not self.beam_timeout:
            return
        for beam, state in enumerate(self.beams):
            if state.last_accept is not None and not state.lost and state.rejoin is None:
                state.lost = True
                self._count(BEAM_LOST, beam)

    def receive(self, packet, now: Optional[float] = None) -> List[SlotToken]:
        """Tokens released by one good packet; now is its arrival in core cycles, if known."""
        beam, seq = packet.beam, packet.seq & MASK
        state = self.beams[beam]
        out: List[SlotToken] = []
        self.now = now
        self._check_timeout(beam, now)
        self._sweep_timeouts(beam, now)

        # The buffer is taken at the header, before the packet moves the window
        needs_buffer = self.synced and not state.slots.get(seq)
        buffer_free = not needs_buffer or self._buffer_free(beam, seq)

        # The time base is provisional from an outage of every beam until a lookup finds Q carrying beams
        if self.synced and not any(self._live(index) for index in range(self.num_beams)):
            self.provisional = True
        if self.provisional and self._decide(f"provisional end at beam {beam} seq {seq}",
                                             lambda counting: counting.carrying >= self.quorum):
            self.provisional = False

        # Outside packets, also a lost beam's packet behind its head or far ahead under the provisional rules
        outside = not self.synced or abs(serial(seq, self.time_base)) > self.max_jump
        behind = serial(seq, state.head) < 0
        ahead = serial(seq, self.time_base) > WINDOW
        if not outside and (behind or ahead):
            outside = self._decide(f"outside at beam {beam} seq {seq}",
                                   lambda counting: counting.provisional and beam in counting.group
                                   and (behind or counting.carrying > 0))
        if outside:
            self._count(OUTSIDE, beam)
            self._outside(beam, seq, out, now)
            self._settle(out)
            return out

        # Time base
        if serial(seq, state.reach) > 0:
            state.reach = seq
        step = self._decide(f"time base at beam {beam} seq {seq}",
                            lambda counting: self._time_base_step(seq, counting))
        if step is not None:
            self.time_base = step
            counting = self._counting()
            for index in counting.beams if counting.provisional else range(self.num_beams):
                self.beams[index].outside = None

        # Packet cases
        if serial(seq, self.time_base) > WINDOW:
            self._count(AHEAD, beam)
        elif serial(seq, state.head) < 0:
            self._count(LATE, beam)
            if state.head_at_start:
                state.last_accept = now
        else:
            state.last_accept = now
            if serial(seq, state.head) >= WINDOW:
                self._advance(beam, (seq - WINDOW + 1) & MASK, out)

            # Rejoin at the first block boundary at or after the packet, while a mark is free
            if state.lost and len(state.marks) < EPOCH_MARKS:
                state.lost = False
                state.rejoin = block_ceiling(seq)
                state.marks.append(state.rejoin)
            if state.lost or state.rejoin is not None and serial(seq, state.rejoin) < 0:
                self._count(REJOIN_DROP, beam)
            else:
                state.rejoin = None
                slot = state.slots.setdefault(seq, {})
                if packet.block in slot:
                    self._count(DUPLICATE, beam)
                elif not slot and not buffer_free:
                    self._count(OVERRUN, beam)
                else:
                    slot[packet.block] = packet.data
                    self._count(WRITTEN, beam)
        self._settle(out)
        return out
