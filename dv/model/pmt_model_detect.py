# =============================================================================
# pmt_model_detect.py : boxcar, S/N and clustering model
# =============================================================================

import dataclasses
import functools
from typing import Dict, List, Optional, Set

import numpy as np

from pmt_arith import clamp, inv_sqrt_array, serial

NUM_WIDTHS = 7
OPEN_CLUSTERS = 16
FREE, OPEN, CLOSED = 0, 1, 2


@dataclasses.dataclass
class DetectSettings:
    candidate_threshold: int = 0x0380
    trigger_threshold: int = 0x0500
    min_valid_fraction: int = 128
    baseline_shift: int = 4
    cluster_trial_gap: int = 8
    cluster_time_gap: int = 8
    mean_reset: int = 0
    variance_reset: int = 1025
    hold_limit: int = 0


def _signed16(value: int) -> int:
    value &= 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


# ------------------------------------------------------------------------------
# Boxcars
# ------------------------------------------------------------------------------
@dataclasses.dataclass
class BoxResult:
    snr_valid: np.ndarray       # [trial, 32] bool
    width_index: np.ndarray
    snr: np.ndarray
    fraction: np.ndarray


class Boxcar:
    def __init__(self, num_beams: int, num_channels: int, num_trials: int):
        self.num_channels = num_channels
        self.log_channels = num_channels.bit_length() - 1
        self.num_trials = num_trials
        self.age: List[Optional[int]] = [None] * num_beams
        shape = (num_beams, num_trials, 64)
        self.history_sum = np.zeros(shape, dtype=np.int64)
        self.history_count = np.zeros(shape, dtype=np.int64)
        self.history_bad = np.zeros(shape, dtype=np.int64)
        self.mean = np.zeros((num_beams, num_trials), dtype=np.int64)
        self.variance = np.zeros((num_beams, num_trials), dtype=np.int64)
        self.held = np.zeros((num_beams, num_trials), dtype=np.int64)

        # Double-bit errors in every word: blocks left with an invalid history,
        # and beams whose next block starts from reset statistics
        self.history_faults: Dict[int, int] = {}
        self.statistics_faults: Set[int] = set()

        # Double-bit errors in one word: {(beam, trial): [reads left, lowest age that reads it]}
        # for the history, and (beam, trial) pairs whose next block starts from reset statistics
        self.history_word_faults: Dict[tuple, list] = {}
        self.statistics_word_faults: Set[tuple] = set()
        self.last_history_faults: List[int] = []
        self.last_history_word_faults: List[int] = []
        self.last_statistics_faults: List[int] = []

    def history_fault_trials(self, beam: int, age: int) -> np.ndarray:
        """Trials whose history read for this block finds a double-bit error."""
        faulted = np.zeros(self.num_trials, dtype=bool)
        if self.history_faults.get(beam, 0) > 0 and age >= 2:
            self.history_faults[beam] -= 1
            faulted[:] = True
        self.last_history_word_faults = []
        for (fault_beam, trial), fault in list(self.history_word_faults.items()):
            if fault_beam == beam and age >= fault[1]:
                faulted[trial] = True
                self.last_history_word_faults.append(trial)
                fault[0] -= 1
                if fault[0] == 0:
                    del self.history_word_faults[(fault_beam, trial)]
        self.last_history_faults = [int(trial) for trial in np.flatnonzero(faulted)]
        return faulted

    def block(self, beam: int, fine_sum, fine_count, fine_invalid, epoch_start: bool,
              settings: DetectSettings) -> BoxResult:
        trials = self.num_trials

        # Input triples
        bad = fine_invalid | (fine_count > self.num_channels)
        x_sum = np.where(bad, 0, fine_sum)
        x_count = np.where(bad, 0, fine_count)
        x_bad = bad.astype(np.int64)

        # Age and history
        age = 0 if (epoch_start or self.age[beam] is None) else self.age[beam]
        h_sum = self.history_sum[beam].copy()
        h_count = self.history_count[beam].copy()
        h_bad = self.history_bad[beam].copy()
        if age < 2:
            h_sum[:, :32] = 0
            h_count[:, :32] = 0
            h_bad[:, :32] = 0
        if age < 1:
            h_sum[:, 32:] = 0
            h_count[:, 32:] = 0
            h_bad[:, 32:] = 0
        # A history read with a double-bit error is invalid for this block only;
        # the stored samples stay as written
        stored = (np.concatenate([h_sum[:, 32:], x_sum], axis=1), np.concatenate([h_count[:, 32:], x_count], axis=1),
                  np.concatenate([h_bad[:, 32:], x_bad], axis=1))
        faulted = self.history_fault_trials(beam, age)
        h_sum[faulted, :] = 0
        h_count[faulted, :] = 0
        h_bad[faulted, :] = 1
        all_sum = np.concatenate([h_sum, x_sum], axis=1)
        all_count = np.concatenate([h_count, x_count], axis=1)
        all_bad = np.concatenate([h_bad, x_bad], axis=1)
        zero = np.zeros((trials, 1), dtype=np.int64)
        run_sum = np.concatenate([zero, np.cumsum(all_sum, axis=1)], axis=1)
        run_count = np.concatenate([zero, np.cumsum(all_count, axis=1)], axis=1)
        run_bad = np.concatenate([zero, np.cumsum(all_bad, axis=1)], axis=1)

        # Statistics used by this block
        mu = self.mean[beam].copy()
        v = self.variance[beam].copy()
        reset = np.zeros(trials, dtype=bool)
        self.last_statistics_faults = []
        if age == 0 or beam in self.statistics_faults:
            self.statistics_faults.discard(beam)
            reset[:] = True
        for fault_beam, trial in sorted(self.statistics_word_faults):
            if fault_beam == beam:
                self.statistics_word_faults.discard((fault_beam, trial))
                if age > 0:
                    reset[trial] = True
                    self.last_statistics_faults.append(trial)
        mu[reset] = _signed16(settings.mean_reset)
        v[reset] = clamp(settings.variance_reset & 0xFFFF, 16, 65535)
        held = self.held[beam].copy()
        held[reset] = 0

        # Boxes ending at samples 0..31 (index 64 + s in the concatenation)
        end = np.arange(64, 96) + 1
        best_valid = np.zeros((trials, 32), dtype=bool)
        best_snr = np.zeros((trials, 32), dtype=np.int64)
        best_index = np.zeros((trials, 32), dtype=np.int64)
        best_fraction = np.zeros((trials, 32), dtype=np.int64)
        for i in range(NUM_WIDTHS):
            width = 1 << i
            box_sum = run_sum[:, end] - run_sum[:, end - width]
            box_count = run_count[:, end] - run_count[:, end - width]
            box_bad = run_bad[:, end] - run_bad[:, end - width]
            shift = i + self.log_channels - 8
            fraction = np.minimum(255, box_count >> shift) if shift >= 0 else np.minimum(255, box_count << -shift)
            valid = (box_bad == 0) & (box_count >= 1) & \
                (256 * box_count >= settings.min_valid_fraction * width * self.num_channels)
            difference = box_sum * 2048 - mu[:, None] * box_count
            quantized = (difference + 256) >> 9
            product = v[:, None] * box_count
            mantissa, exponent = inv_sqrt_array(product)
            p = quantized * mantissa
            snr = np.right_shift(p + np.left_shift(np.int64(1), 5 + exponent), 6 + exponent)
            snr = np.clip(snr, -32768, 32767)
            better = valid & (~best_valid | (snr > best_snr))
            best_valid |= valid
            best_snr = np.where(better, snr, best_snr)
            best_index = np.where(better, i, best_index)
            best_fraction = np.where(better, fraction, best_fraction)

        # Statistics update from x(0..31)
        k = settings.baseline_shift
        r = x_sum * 2048 - mu[:, None] * x_count
        e = np.clip((r + 1024) >> 11, -32767, 32767)
        total_r = r.sum(axis=1)
        total_q = (e * e).sum(axis=1)
        total_c = x_count.sum(axis=1)
        shift = 5 + self.log_channels + k
        new_mu = np.clip(mu + ((total_r + (1 << (shift - 1))) >> shift), -32768, 32767)
        new_v = np.clip(v + ((total_q * 256 - v * total_c + (1 << (shift - 1))) >> shift), 16, 65535)

        # A trial with an event in this block keeps its statistics, for at
        # most hold_limit blocks in a row
        event = (best_valid & (best_snr >= _signed16(settings.candidate_threshold))).any(axis=1)
        hold = event & (held < (settings.hold_limit & 3))
        self.mean[beam] = np.where(hold, mu, new_mu)
        self.variance[beam] = np.where(hold, v, new_v)
        self.held[beam] = np.where(hold, held + 1, 0)

        # History for the next block
        self.history_sum[beam], self.history_count[beam], self.history_bad[beam] = stored
        self.age[beam] = min(age + 1, 2)
        self.last_age = age
        return BoxResult(best_valid, best_index, np.where(best_valid, best_snr, 0),
                         np.where(best_valid, best_fraction, 0))


# ------------------------------------------------------------------------------
# Clustering
# ------------------------------------------------------------------------------
@dataclasses.dataclass
class Cluster:
    state: int = FREE
    continuation: bool = False
    start: int = 0
    end: int = 0
    trial_first: int = 0
    trial_last: int = 0
    peak_seq: int = 0
    peak_trial: int = 0
    peak_width: int = 0
    peak_snr: int = 0
    peak_fraction: int = 0
    member_count: int = 0
    min_fraction: int = 0
    chain: int = 0


class Clustering:
    def __init__(self, num_beams: int):
        self.tables = [[Cluster() for _ in range(OPEN_CLUSTERS)] for _ in range(num_beams)]
        self.table_full = [False] * num_beams
        self.record_sequence = [0] * num_beams
        self.events_dropped = [0] * num_beams
        self.clusters_opened = [0] * num_beams
        self.records: List[List[dict]] = [[] for _ in range(num_beams)]
        self.offers: List[List[dict]] = [[] for _ in range(num_beams)]
        self.marks: List[List[tuple]] = [[] for _ in range(num_beams)]

    def _release(self, beam: int, slots: List[int], settings: DetectSettings):
        table = self.tables[beam]
        for n in _sort_by_peak(table, slots):
            cluster = table[n]
            triggered = cluster.peak_snr >= _signed16(settings.trigger_threshold)
            flags = 0
            if cluster.continuation:
                flags |= 1 << 0
            if triggered:
                flags |= 1 << 2
                self.offers[beam].append(dict(beam=beam, peak_seq=cluster.peak_seq, peak_trial=cluster.peak_trial,
                                              width_index=cluster.peak_width, snr=cluster.peak_snr))
            if cluster.peak_snr == 32767:
                flags |= 1 << 3
            if self.table_full[beam]:
                flags |= 1 << 4
                self.table_full[beam] = False

            # A head starts its chain with its own record_sequence
            if not cluster.continuation:
                cluster.chain = self.record_sequence[beam] & 0xFFFF
            self.records[beam].append(dict(
                peak_seq=cluster.peak_seq, start_seq=cluster.start, end_seq=cluster.end,
                peak_trial=cluster.peak_trial, trial_first=cluster.trial_first, trial_last=cluster.trial_last,
                snr=cluster.peak_snr, beam=beam, width_index=cluster.peak_width,
                min_valid_fraction=cluster.min_fraction, flags=flags, coincidence_count=0, drop_count=0,
                member_count=cluster.member_count, record_sequence=self.record_sequence[beam] & 0xFFFF,
                chain=cluster.chain))
            self.record_sequence[beam] += 1
            cluster.state = CLOSED

    def lose_slots(self, beam: int, slots: List[int]):
        """Saved slots read back with a double-bit error: their clusters go without a record."""
        for n in slots:
            if self.tables[beam][n].state == FREE:
                raise ValueError(f"cluster slot {n} of beam {beam} is free, so its loss has no known effect")
            self.tables[beam][n].state = FREE

    def block(self, beam: int, block: int, epoch_start: bool, result: BoxResult, settings: DetectSettings):
        table = self.tables[beam]
        threshold = _signed16(settings.candidate_threshold)
        gap_s = settings.cluster_time_gap
        gap_t = settings.cluster_trial_gap

        # Epoch start closes everything first
        if epoch_start:
            self._release(beam, [n for n in range(OPEN_CLUSTERS) if table[n].state == OPEN], settings)
            for cluster in table:
                cluster.state = FREE

        # Events in arrival order: trial, then sample
        trials, samples = np.nonzero(result.snr_valid & (result.snr >= threshold))
        for trial, sample in zip(trials.tolist(), samples.tolist()):
            width_index = int(result.width_index[trial, sample])
            snr = int(result.snr[trial, sample])
            fraction = int(result.fraction[trial, sample])
            peak = (32 * block + sample) & 0xFFFFFFFF
            start = (peak - (1 << width_index) + 1) & 0xFFFFFFFF
            self.marks[beam].append((peak, trial))
            matched_open = None
            parent = None
            for n, cluster in enumerate(table):
                if cluster.state == FREE:
                    continue
                match = (serial(cluster.end, (start - gap_s) & 0xFFFFFFFF) >= 0
                         and serial((peak + gap_s) & 0xFFFFFFFF, cluster.start) >= 0
                         and trial - gap_t <= cluster.trial_last
                         and trial + gap_t >= cluster.trial_first)
                if not match:
                    continue
                if cluster.state == OPEN and matched_open is None:
                    matched_open = n
                elif cluster.state == CLOSED and parent is None:
                    parent = n
            if matched_open is not None:
                cluster = table[matched_open]
                if serial(start, cluster.start) < 0:
                    cluster.start = start
                if serial(peak, cluster.end) > 0:
                    cluster.end = peak
                cluster.trial_first = min(cluster.trial_first, trial)
                cluster.trial_last = max(cluster.trial_last, trial)
                cluster.member_count = min(cluster.member_count + 1, 65535)
                cluster.min_fraction = min(cluster.min_fraction, fraction)
                if snr > cluster.peak_snr:
                    cluster.peak_seq, cluster.peak_trial = peak, trial
                    cluster.peak_width, cluster.peak_snr, cluster.peak_fraction = width_index, snr, fraction
                continue
            free = [n for n in range(OPEN_CLUSTERS) if table[n].state == FREE]
            closed = [n for n in range(OPEN_CLUSTERS) if table[n].state == CLOSED]
            if not free and not closed:
                self.table_full[beam] = True
                self.events_dropped[beam] += 1
                continue
            n = free[0] if free else closed[0]
            self.clusters_opened[beam] += 1
            chain = 0 if parent is None else table[parent].chain
            table[n] = Cluster(OPEN, parent is not None, start, peak, trial, trial, peak, trial, width_index, snr,
                               fraction, 1, fraction, chain)

        # End of the beam-block
        for cluster in table:
            if cluster.state == CLOSED:
                cluster.state = FREE
        closing = [n for n in range(OPEN_CLUSTERS)
                   if table[n].state == OPEN and (table[n].peak_seq >> 5) != (block & 0x7FFFFFF)]
        self._release(beam, closing, settings)


def _sort_by_peak(table, slots):
    """Increasing peak time (serial order), then increasing peak trial."""

    def compare(a, b):
        difference = serial(table[a].peak_seq, table[b].peak_seq)
        if difference:
            return -1 if difference < 0 else 1
        return table[a].peak_trial - table[b].peak_trial

    return sorted(slots, key=functools.cmp_to_key(compare))
