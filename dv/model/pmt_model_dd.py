# =============================================================================
# pmt_model_dd.py : ring epochs and two-stage dedispersion model
# =============================================================================

import dataclasses
from typing import Dict, List, Optional, Tuple

import numpy as np

from pmt_arith import serial

FLAG = -128
SUBBAND_CHANNELS = 32
TILE_SUBBANDS = 4
MAX_COARSE_TRIALS = 128
TILE_HISTORY_LIMIT = 160
INVALID_COUNT = 63
TABLE_START = 0xFFF0
TABLE_SEAL = 0xFFF1
SUBBAND_HEADER = 0x40
ENTRY_BASE = 0x80


# ------------------------------------------------------------------------------
# Plan table
# ------------------------------------------------------------------------------
@dataclasses.dataclass
class Level:
    a: np.ndarray
    b: np.ndarray
    d: np.ndarray
    r: np.ndarray


@dataclasses.dataclass
class Plan:
    histories: List[int]
    subbands: List[List[Level]]
    cost: int
    steps: Dict[int, tuple] = dataclasses.field(default_factory=dict, repr=False, compare=False)


def load_plan(words: List[Tuple[int, int]], num_channels: int, budget: int) -> Optional[Plan]:
    """Plan of one bank from its load words (start .. seal), None when the load fails."""
    tiles = num_channels // 128
    num_subbands = num_channels // SUBBAND_CHANNELS
    depth = 12 * num_channels
    table: Dict[int, int] = {}
    loading = False
    error = False
    cost = 0
    level_entries = 0
    level_rows = 0
    for address, data in words:
        if address == TABLE_START:
            loading, error, cost, table = True, False, 0, {}
            level_entries = level_rows = 0
            continue
        if not loading:
            error = True
            continue
        if address == TABLE_SEAL:
            loading = False
            if cost > budget:
                error = True
            break
        if address < tiles:
            if data & 0xFF > TILE_HISTORY_LIMIT:
                error = True
        elif SUBBAND_HEADER <= address < SUBBAND_HEADER + num_subbands:
            levels = (data >> 16) & 0x7
            first = data & 0xFFFF
            if levels == 0 or levels > 5 or first < ENTRY_BASE or first >= depth:
                error = True
            cost += 8 * levels + 8
        elif ENTRY_BASE <= address < depth:
            rows = (data >> 23) & 0xF
            if rows < 2:
                error = True
            cost += rows
            level_entries += 1
            level_rows += rows
            if level_entries > 256 or level_rows > 512:
                error = True
            if (data >> 27) & 1:
                level_entries = level_rows = 0
        else:
            error = True
        table[address] = data
    if error or loading:
        return None

    histories = [table.get(t, 0) & 0xFF for t in range(tiles)]
    subbands = []
    for s in range(num_subbands):
        header = table.get(SUBBAND_HEADER + s, 0)
        address = header & 0xFFFF
        levels = []
        for _ in range((header >> 16) & 0x7):
            fields = []
            while True:
                word = table.get(address, 0)
                address += 1
                fields.append((word & 0xFF, (word >> 8) & 0xFF, (word >> 16) & 0x7F, (word >> 23) & 0xF))
                if (word >> 27) & 1:
                    break
            array = np.array(fields, dtype=np.int64)
            levels.append(Level(array[:, 0], array[:, 1], array[:, 2], array[:, 3]))
        subbands.append(levels)
    return Plan(histories, subbands, cost)


# ------------------------------------------------------------------------------
# Delay table
# ------------------------------------------------------------------------------
@dataclasses.dataclass
class DelayTable:
    coarse: np.ndarray    # [group, subband]
    offset: np.ndarray    # [trial, subband]
    base: np.ndarray      # [group, subband]


def load_delays(words: List[Tuple[int, int]], num_trials: int, num_subbands: int,
                max_delay_blocks: int) -> Optional[DelayTable]:
    groups = num_trials // 8
    depth = 2 * groups * num_subbands
    table: Dict[int, int] = {}
    loading = False
    error = False
    for address, data in words:
        if address == TABLE_START:
            loading, error, table = True, False, {}
            continue
        if not loading:
            error = True
            continue
        if address == TABLE_SEAL:
            loading = False
            break
        if address >= depth:
            error = True
        elif address % 2 == 0 and ((data >> 16) & 0x7FF) + 15 > 32 * max_delay_blocks:
            error = True
        table[address] = data
    if error or loading:
        return None
    coarse = np.zeros((groups, num_subbands), dtype=np.int64)
    offset = np.zeros((num_trials, num_subbands), dtype=np.int64)
    bases = np.zeros((groups, num_subbands), dtype=np.int64)
    for g in range(groups):
        for s in range(num_subbands):
            first = table.get(2 * (g * num_subbands + s), 0)
            second = table.get(2 * (g * num_subbands + s) + 1, 0)
            coarse[g, s] = first & 0x7F
            base = (first >> 16) & 0x7FF
            bases[g, s] = base
            for i in range(8):
                offset[8 * g + i, s] = base + ((second >> (4 * i)) & 0xF)
    return DelayTable(coarse, offset, bases)


# ------------------------------------------------------------------------------
# Stage 1
# ------------------------------------------------------------------------------
SPAN = TILE_HISTORY_LIMIT + 32      # times -160 .. 31 at index t + 160


def fdmt_steps(plan: Plan, subband: int):
    """Sources, columns and masks of every level of one subband, which depend on the plan alone."""
    if subband not in plan.steps:
        times = np.arange(SPAN) - TILE_HISTORY_LIMIT
        previous_first = np.concatenate([np.full(32, -TILE_HISTORY_LIMIT), [1 << 20]])
        size = 32
        steps = []
        for level in plan.subbands[subband]:
            a = np.where(level.a < size, level.a, size)
            b = np.where(level.b < size, level.b, size)

            # First source at t
            valid_a = times[None, :] >= previous_first[a][:, None]

            # Second source at t - d
            source_time = times[None, :] - level.d[:, None]
            column = source_time + TILE_HISTORY_LIMIT
            inside = column >= 0
            column = np.clip(column, 0, SPAN - 1)
            valid_b = inside & (source_time >= previous_first[b][:, None])

            # Rows computed
            first = 32 - 16 * level.r
            own = times[None, :] >= first[:, None]
            steps.append((a, valid_a, b[:, None], column, valid_b, own))
            previous_first = np.concatenate([np.maximum(first, -TILE_HISTORY_LIMIT), [1 << 20]])
            size = len(level.a)
        plan.steps[subband] = (steps, min(size, MAX_COARSE_TRIALS))
    return plan.steps[subband]


def fdmt_subband(plan: Plan, subband: int, channel_sum: np.ndarray, channel_count: np.ndarray):
    """Coarse (sum, count) [N(s), 32] of one subband from level-0 arrays [32, SPAN]."""
    steps, top = fdmt_steps(plan, subband)

    # Sums and counts side by side, each with a zero row for a missing source
    previous = np.zeros((2, channel_sum.shape[0] + 1, SPAN), dtype=np.int64)
    previous[0, :-1] = channel_sum
    previous[1, :-1] = channel_count
    for a, valid_a, b, column, valid_b, own in steps:
        pair = np.where(valid_a, previous[:, a], 0) + np.where(valid_b, previous[:, b, column], 0)
        previous = np.zeros((2, len(a) + 1, SPAN), dtype=np.int64)
        previous[:, :-1] = np.where(own, pair, 0)
    total = previous[0, :top, TILE_HISTORY_LIMIT:]
    count = previous[1, :top, TILE_HISTORY_LIMIT:]
    coarse_sum = np.clip((total + 4) >> 3, -512, 511)
    return coarse_sum, count


class Stage1:
    """Input ring epochs and the FDMT of every beam-block."""

    def __init__(self, num_beams: int, num_channels: int):
        self.num_channels = num_channels
        self.num_subbands = num_channels // SUBBAND_CHANNELS
        self.spectra: List[Dict[int, np.ndarray]] = [dict() for _ in range(num_beams)]
        self.first_valid: List[Optional[int]] = [None] * num_beams

    def store(self, beam: int, seq: int, spectrum: np.ndarray):
        self.spectra[beam][seq] = spectrum

    def start(self, beam: int, epoch_start: bool, first_seq: int) -> Optional[int]:
        """First valid sequence of the beam's epoch, as the tile reads see it."""
        if epoch_start:
            self.first_valid[beam] = first_seq
        return self.first_valid[beam]

    def block(self, beam: int, block: int, epoch_start: bool, first_seq: int, plan: Optional[Plan],
              invalid_tiles=frozenset()):
        """Coarse series {(subband, trial): (sum[32], count[32])} of one beam-block."""
        self.start(beam, epoch_start, first_seq)
        result = {}
        if plan is None:
            for s in range(self.num_subbands):
                for k in range(MAX_COARSE_TRIALS):
                    result[(s, k)] = (np.zeros(32, dtype=np.int64), np.full(32, INVALID_COUNT, dtype=np.int64))
            return result
        base_seq = 32 * block
        store = self.spectra[beam]
        for tile in range(self.num_channels // 128):
            history = plan.histories[tile]
            samples = np.full((SPAN, 128), FLAG, dtype=np.int64)
            for t in range(-history, 32):
                seq = (base_seq + t) & 0xFFFFFFFF
                if self.first_valid[beam] is not None and serial(seq, self.first_valid[beam]) < 0:
                    continue
                spectrum = store.get(seq)
                if spectrum is None:
                    raise KeyError(f"beam {beam} spectrum {seq:#x} read by stage 1 was never written")
                samples[t + TILE_HISTORY_LIMIT] = spectrum[128 * tile:128 * tile + 128]
            for m in range(TILE_SUBBANDS):
                s = TILE_SUBBANDS * tile + m
                channels = samples[:, 32 * m:32 * m + 32].T
                valid = channels != FLAG
                channel_sum = np.where(valid, channels, 0)
                channel_count = valid.astype(np.int64)
                coarse_sum, coarse_count = fdmt_subband(plan, s, channel_sum, channel_count)
                if tile in invalid_tiles:
                    coarse_sum = np.zeros_like(coarse_sum)
                    coarse_count = np.full_like(coarse_count, INVALID_COUNT)
                for k in range(coarse_sum.shape[0]):
                    result[(s, k)] = (coarse_sum[k], coarse_count[k])

        # Spectra beyond the deepest history are never read again
        for seq in [seq for seq in store if serial(seq, base_seq) < -TILE_HISTORY_LIMIT - 32]:
            del store[seq]
        return result


# ------------------------------------------------------------------------------
# Stage 2
# ------------------------------------------------------------------------------
class Stage2:
    """Subband ring contents and the fine samples of every beam-block."""

    def __init__(self, num_beams: int, num_subbands: int, num_trials: int):
        self.num_subbands = num_subbands
        self.num_trials = num_trials
        self.series: List[Dict[int, dict]] = [dict() for _ in range(num_beams)]
        self.first_valid_block: List[Optional[int]] = [None] * num_beams

    def start(self, beam: int, block: int, epoch_start: bool) -> Optional[int]:
        """First valid block of the beam's epoch, as the window reads see it."""
        if epoch_start:
            self.first_valid_block[beam] = block & 0x7FFFFFF
        return self.first_valid_block[beam]

    def block(self, beam: int, block: int, epoch_start: bool, coarse: dict, delays: Optional[DelayTable],
              max_delay_blocks: int, invalid_groups=frozenset()):
        """(sum, count, invalid) arrays [trial, 32] of one beam-block."""
        block &= 0x7FFFFFF
        self.start(beam, block, epoch_start)
        ring = self.series[beam]
        ring[block] = coarse
        for old in [old for old in ring if serial(old, block, 27) < -(max_delay_blocks + 2)]:
            del ring[old]
        trials = self.num_trials
        if delays is None:
            return (np.zeros((trials, 32), dtype=np.int64), np.zeros((trials, 32), dtype=np.int64),
                    np.ones((trials, 32), dtype=bool))

        # Coarse samples of every used series over the guard span
        depth = max_delay_blocks + 1
        span = 32 * depth
        fine_sum = np.zeros((trials, 32), dtype=np.int64)
        fine_count = np.zeros((trials, 32), dtype=np.int64)
        bad = np.zeros(trials // 8, dtype=bool)
        t = np.arange(32)
        for s in range(self.num_subbands):
            used = sorted(set(int(k) for k in delays.coarse[:, s]))
            sums = np.zeros((MAX_COARSE_TRIALS, span), dtype=np.int64)
            counts = np.zeros((MAX_COARSE_TRIALS, span), dtype=np.int64)
            for back in range(depth):
                source = (block - back) & 0x7FFFFFF
                first = self.first_valid_block[beam]
                if first is not None and serial(source, first, 27) < 0:
                    continue
                series = ring.get(source)
                column = span - 32 * (back + 1)
                for k in used:
                    if series is None or (s, k) not in series:
                        raise KeyError(f"beam {beam} block {source:#x} series ({s}, {k}) read by stage 2 "
                                       "was never written")
                    sums[k, column:column + 32] = series[(s, k)][0]
                    counts[k, column:column + 32] = series[(s, k)][1]
            k = delays.coarse[np.arange(trials) // 8, s]
            column = span - 32 + t[None, :] - delays.offset[:, s][:, None]
            fine_sum += sums[k[:, None], column]
            used_count = counts[k[:, None], column]
            fine_count += used_count
            bad |= (used_count > 32).reshape(trials // 8, -1).any(axis=1)
        for group in invalid_groups:
            bad[group] = True
        invalid = np.repeat(bad, 8)[:, None] & np.ones((1, 32), dtype=bool)
        fine_sum = np.where(invalid, 0, fine_sum)
        fine_count = np.where(invalid, 0, fine_count)
        return fine_sum, fine_count, invalid
