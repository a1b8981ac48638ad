#!/usr/bin/env python3
# =============================================================================
# pmt_sensitivity_full.py : sensitivity target at the full per-beam size
# =============================================================================
"""Sensitivity target at the full per-beam size, one beam per process.

Usage: pmt_sensitivity_full.py [--pulses 200] [--jobs 8] [--seed 1]
                               [--size throughput] [--config JSON]
                               [--warm-up 48] [--f-low MHZ] [--f-high MHZ]
                               [--exact] [--check-every N]
                               [--json FILE] [--from-json FILE]

Every process runs the whole model (frames, reorder window, normalization,
both dedispersion stages, boxcars and clustering) on one beam of the chosen
geometry with its own noise seed and its share of the pulses. The beams of
the model are independent, so a beam per process gives the result of a
multi-beam run. Pulses are drawn as in the reduced-size script (trial uniform
over the range, width one of the seven boxcars or uniform 1 to 64, S/N 10 to
25), sorted by falling trial and placed one after another on the beam,
--guard plus 0 to 63 samples apart at the low band edge. A pulse less
dispersed than the one before it lies after it in every channel, so no two
tracks cross, and with the default guard of 448 the earlier pulse reaches a
later brute-force window only at trials at least 144 away from its own,
smeared over 288 samples or more. At that spacing the running statistics
still carry the earlier pulse: the channel mean has a memory of about 1,024
spectra and the trial variance takes in the smeared power of neighbouring
pulses, so a guard of 3,072 is needed for pulses that do not interact. A
brute-force peak more than 16 trials from the injected trial is counted and
printed. The first pulse follows the warm-up blocks and its own sweep.

A pulse passes when a record of the beam whose time span and trial range
cover it reports at least 90 % of the floating-point brute-force S/N on the
same 8-bit data, as in pmt_sensitivity.py. For every pulse the loss is also
split into its causes:

==========  ===================================================================
Cause       Meaning
==========  ===================================================================
tree        dedispersion tree: brute-force S/N with the per-channel delays
            that the tables realize (FDMT plan plus stage-2 coarse trial and
            offset), over the brute-force S/N, with true noise and floating
            point, so only the dedispersion loss is left
mean        normalization: the normalized pulse (with-pulse minus noise-only
            run of the normalization model) summed over the pulse, over
            width times its first sample
stats       boxcar baseline and variance: model S/N of the best record over
            the S/N of the same box with the statistics of the block before
            the pulse
arithmetic  S/N arithmetic: model S/N of the best record over the same box
            and statistics in floating point
rest        whatever the four above leave (printed as "other"): model over
            the product of the reference and the four shares. It holds the
            noise of the running statistics and the normalization tail that
            earlier pulses leave, which the dense pulse train makes larger
            than a single pulse would see
model       record S/N over the brute-force S/N
==========  ===================================================================

The reference searches the 257 trials around the injected one (every
trial at the reduced size), and for the first pulse of every process also
every trial, and says whether the two agree. The tree column searches the
129 trials around the reference trial. With --json every process appends its
pulses to FILE as one JSON line when it ends, and --from-json reports such a
file (also a partial one) without running anything. The exit status is 0
when the target is met.
"""

import argparse
import json
import math
import multiprocessing
import os
import sys
import time

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, "..", "gen"))

import pmt_model  # noqa: E402
import pmt_model_dd  # noqa: E402
import pmt_model_detect  # noqa: E402
import pmt_pulses  # noqa: E402
import pmt_sensitivity  # noqa: E402
import pmt_tables  # noqa: E402
from pmt_arith import inv_sqrt  # noqa: E402
from pmt_model_nrm import Normalize  # noqa: E402

GUARD = 448
MARGIN = 96
TRIAL_CHUNK = 64
TREE_SPAN = 64
REFERENCE_SPAN = 128


# ------------------------------------------------------------------------------
# Pulses
# ------------------------------------------------------------------------------
def place_pulses(count, trials, first_sample, rng, snr_range, guard=GUARD):
    """Pulses on beam 0 in falling trial order, at least guard samples apart.

    Because every pulse is less dispersed than the one before it, its track
    lies after the earlier track in every channel, so no two tracks cross.
    """
    drawn = []
    for _ in range(count):
        trial = round(float(rng.uniform(0, trials - 1)), 3)
        width = int(rng.choice(pmt_pulses.WIDTHS)) if rng.random() < 0.5 else int(rng.integers(1, 65))
        snr = float(rng.uniform(*snr_range))
        drawn.append((trial, width, snr))
    drawn.sort(key=lambda pulse: -pulse[0])
    pulses = []
    arrival = first_sample + int(math.ceil(2 * drawn[0][0]))
    for trial, width, snr in drawn:
        arrival += guard + int(rng.integers(0, 64))
        pulses.append(pmt_pulses.Pulse(0, trial, width, arrival, snr))
        arrival += width
    return pulses


# ------------------------------------------------------------------------------
# Delays
# ------------------------------------------------------------------------------
def exact_leads(band, trials):
    return np.stack([band.lead(trial) for trial in range(trials)])


def tree_leads(tables, trials, channels):
    """Delay of every channel in every fine trial as the FDMT plan and stage-2 table add it."""
    subbands = channels // pmt_tables.SUBBAND_CHANNELS
    leads = np.zeros((trials, channels), dtype=np.int64)
    for s in range(subbands):
        # Level 0 is the 32 channels, each at delay 0 of its own channel
        previous = [{c: 0} for c in range(pmt_tables.SUBBAND_CHANNELS)]
        for level in tables["plans"][s]:
            current = []
            for entry in level:
                merged = dict(previous[entry.a])
                for c, delay in previous[entry.b].items():
                    merged[c] = delay + entry.offset
                current.append(merged)
            previous = current
        for j in range(trials):
            k = tables["coarse"][j // pmt_tables.TRIALS_PER_GROUP][s]
            series = previous[k]
            if len(series) != pmt_tables.SUBBAND_CHANNELS:
                raise ValueError(f"subband {s} coarse trial {k} covers {len(series)} channels")
            for c, delay in series.items():
                leads[j, 32 * s + c] = tables["offset"][j][s] + delay
    return leads


# ------------------------------------------------------------------------------
# Brute-force search
# ------------------------------------------------------------------------------
def search(spectra, noise_mean, noise_sigma, leads, pulse, trials=None, margin=MARGIN):
    """pmt_pulses.brute_force over the given trials (all by default), with a given delay matrix."""
    num_spectra, num_channels = spectra.shape
    if trials is None:
        trials = np.arange(leads.shape[0])
    first = max(pulse.arrival - margin, 0)
    last = min(pulse.arrival + pulse.width + margin, num_spectra)

    # Samples outside the data count as zero
    low = first - 64 - int(leads.max())
    length = last - low
    window = np.zeros((length, num_channels))
    start = max(low, 0)
    window[start - low:] = (spectra[start:last].astype(np.float64) - noise_mean) / noise_sigma
    flat = np.ascontiguousarray(window.T).ravel()
    times = np.arange(first - 64, last) - low
    base = (np.arange(num_channels) * length)[None, :] - leads[trials]
    series = np.empty((len(trials), len(times)))
    for chunk in range(0, len(trials), TRIAL_CHUNK):
        index = base[chunk:chunk + TRIAL_CHUNK, :, None] + times[None, None, :]
        series[chunk:chunk + TRIAL_CHUNK] = np.take(flat, index).sum(axis=1)

    running = np.concatenate([np.zeros((len(trials), 1)), np.cumsum(series, axis=1)], axis=1)
    best = (-math.inf, 0, 0, 0)
    for width in pmt_pulses.WIDTHS:
        box = running[:, 64:] - running[:, 64 - width:running.shape[1] - width]
        snr = box / math.sqrt(num_channels * width)
        trial, peak = np.unravel_index(int(np.argmax(snr)), snr.shape)
        if snr[trial, peak] > best[0]:
            best = (float(snr[trial, peak]), int(trials[trial]), width, first + int(peak) - 1)
    return best


# ------------------------------------------------------------------------------
# Dedispersion stages in a faster form
# ------------------------------------------------------------------------------
# Stage 1 as direct sums along the delays the plan adds up, and stage 2 from a
# dense ring. Both only change how the numbers are computed: every process
# also runs the model's own stages on the first blocks and on every
# CHECK_EVERY-th block and stops when a single value differs.
CHECK_EVERY = 50


def plan_delays(plan, subband):
    """Delay of each of the 32 channels in every top-level entry of one subband plan."""
    delays = np.zeros((32, 32), dtype=np.int64)
    covered = np.eye(32, dtype=bool)
    for level in plan.subbands[subband]:
        a = np.minimum(level.a, len(delays) - 1)
        b = np.minimum(level.b, len(delays) - 1)
        in_a = covered[a]
        in_b = covered[b]
        delays = np.where(in_a, delays[a], delays[b] + level.d[:, None])
        covered = in_a | in_b
    if not covered.all():
        raise ValueError(f"subband {subband}: a top-level entry misses a channel")
    return delays[:pmt_model_dd.MAX_COARSE_TRIALS]


class FastStage1(pmt_model_dd.Stage1):
    checks = 0

    def block(self, beam, block, epoch_start, first_seq, plan, invalid_tiles=frozenset()):
        if plan is None or invalid_tiles:
            return super().block(beam, block, epoch_start, first_seq, plan, invalid_tiles)
        if not hasattr(self, "delays"):
            self.delays = [plan_delays(plan, s) for s in range(self.num_subbands)]
        expected = None
        if block < 3 or block % CHECK_EVERY == 0:
            expected = super().block(beam, block, epoch_start, first_seq, plan)
        if epoch_start:
            self.first_valid[beam] = first_seq
        limit = pmt_model_dd.TILE_HISTORY_LIMIT
        base_seq = 32 * block
        store = self.spectra[beam]
        result = {}
        for tile in range(self.num_channels // 128):
            history = plan.histories[tile]
            samples = np.full((pmt_model_dd.SPAN, 128), pmt_model_dd.FLAG, dtype=np.int64)
            for t in range(-history, 32):
                seq = (base_seq + t) & 0xFFFFFFFF
                if self.first_valid[beam] is not None and pmt_model_dd.serial(seq, self.first_valid[beam]) < 0:
                    continue
                samples[t + limit] = store[seq][128 * tile:128 * tile + 128]
            valid = samples != pmt_model_dd.FLAG
            values = np.where(valid, samples, 0)
            for m in range(pmt_model_dd.TILE_SUBBANDS):
                s = pmt_model_dd.TILE_SUBBANDS * tile + m
                delays = self.delays[s]
                rows = limit + np.arange(32)[None, None, :] - delays[:, :, None]
                columns = 32 * m + np.arange(32)[None, :, None]
                total = values[rows, columns].sum(axis=1)
                count = valid[rows, columns].sum(axis=1)
                coarse_sum = np.clip((total + 4) >> 3, -512, 511)
                for k in range(len(delays)):
                    result[(s, k)] = (coarse_sum[k], count[k])
        for seq in [seq for seq in store if pmt_model_dd.serial(seq, base_seq) < -limit - 32]:
            del store[seq]
        if expected is not None:
            FastStage1.checks += 1
            if expected.keys() != result.keys() or any(
                    not (np.array_equal(expected[key][0], result[key][0])
                         and np.array_equal(expected[key][1], result[key][1])) for key in expected):
                raise AssertionError(f"fast stage 1 differs from the model in block {block}")
        return result


class FastStage2(pmt_model_dd.Stage2):
    checks = 0

    def block(self, beam, block, epoch_start, coarse, delays, max_delay_blocks, invalid_groups=frozenset()):
        if delays is None or invalid_groups:
            return super().block(beam, block, epoch_start, coarse, delays, max_delay_blocks, invalid_groups)
        block &= 0x7FFFFFF
        expected = None
        if block < 3 or block % CHECK_EVERY == 0:
            expected = super().block(beam, block, epoch_start, coarse, delays, max_delay_blocks)
        if epoch_start:
            self.first_valid_block[beam] = block
        ring = self.series[beam]
        ring[block] = coarse
        for old in [old for old in ring if pmt_model_dd.serial(old, block, 27) < -(max_delay_blocks + 2)]:
            del ring[old]

        # Dense ring of this beam, one slot per block
        depth = max_delay_blocks + 1
        subbands, trials = self.num_subbands, self.num_trials
        if not hasattr(self, "dense"):
            self.dense = {}
        if beam not in self.dense:
            shape = (depth, subbands, pmt_model_dd.MAX_COARSE_TRIALS, 32)
            self.dense[beam] = (np.zeros(shape, dtype=np.int64), np.zeros(shape, dtype=np.int64), [None] * depth)
        dense_sum, dense_count, owner = self.dense[beam]
        slot = block % depth
        dense_sum[slot] = 0
        dense_count[slot] = 0
        for (s, k), (values, counts) in coarse.items():
            dense_sum[slot, s, k] = values
            dense_count[slot, s, k] = counts
        owner[slot] = block

        # Gather every (trial, subband, sample)
        span = 32 * depth
        t = np.arange(32)
        k = delays.coarse[np.arange(trials) // 8][:, :, None]
        column = span - 32 + t[None, None, :] - delays.offset[:, :, None]
        back = depth - 1 - column // 32
        source = (block - back) & 0x7FFFFFF
        first = self.first_valid_block[beam]
        readable = np.ones(source.shape, dtype=bool) if first is None else \
            ((source - first) & 0x7FFFFFF) < (1 << 26)
        source_slot = source % depth
        for b in np.unique(source[readable]):
            if owner[int(b) % depth] != int(b):
                raise KeyError(f"beam {beam} block {int(b):#x} read by stage 2 was never written")
        s_index = np.arange(subbands)[None, :, None]
        sums = np.where(readable, dense_sum[source_slot, s_index, k, column % 32], 0)
        counts = np.where(readable, dense_count[source_slot, s_index, k, column % 32], 0)
        fine_sum = sums.sum(axis=1)
        fine_count = counts.sum(axis=1)
        bad = (counts > 32).any(axis=(1, 2)).reshape(trials // 8, 8).any(axis=1)
        invalid = np.repeat(bad, 8)[:, None] & np.ones((1, 32), dtype=bool)
        result = (np.where(invalid, 0, fine_sum), np.where(invalid, 0, fine_count), invalid)
        if expected is not None:
            FastStage2.checks += 1
            if not all(np.array_equal(a, b) for a, b in zip(expected, result)):
                raise AssertionError(f"fast stage 2 differs from the model in block {block}")
        return result


# ------------------------------------------------------------------------------
# Cause measurements
# ------------------------------------------------------------------------------
def normalization_kept(spectra, quiet, settings, pulses, band):
    """Share of each pulse that normalization keeps, from runs with and without the pulses."""
    num_spectra, num_channels = spectra.shape
    outputs = []
    for data in (spectra, quiet):
        unit = Normalize(1, num_channels)
        valid = np.ones(num_channels, dtype=bool)
        out = np.empty((num_spectra, num_channels), dtype=np.int16)
        for n in range(num_spectra):
            out[n] = unit.spectrum(0, data[n], valid, n == 0, settings)
        outputs.append(out)
    difference = outputs[0].astype(np.int32) - outputs[1]
    kept = []
    channel = np.arange(num_channels)
    for pulse in pulses:
        start = pulse.arrival - band.lead(pulse.trial)
        inside = [(start + n >= 0) & (start + n < num_spectra) for n in range(pulse.width)]
        first = np.where(inside[0], difference[np.clip(start, 0, num_spectra - 1), channel], 0).sum()
        total = sum(np.where(inside[n], difference[np.clip(start + n, 0, num_spectra - 1), channel], 0).sum()
                    for n in range(pulse.width))
        kept.append(float(total) / (pulse.width * float(first)) if first > 0 else float("nan"))
    return kept


class BoxcarRecorder:
    """Keeps the fine samples and the statistics each beam-block of the model's boxcars used."""

    def __init__(self, blocks_wanted):
        self.blocks_wanted = blocks_wanted
        self.used = {}
        self.fine = {}
        self.block_index = 0
        self.original = pmt_model_detect.Boxcar.block

    def install(self):
        recorder = self

        def block(self, beam, fine_sum, fine_count, fine_invalid, epoch_start, settings):
            index = recorder.block_index
            recorder.block_index += 1
            age = 0 if (epoch_start or self.age[beam] is None) else self.age[beam]
            if age == 0:
                trials = self.num_trials
                mu = np.full(trials, pmt_model_detect._signed16(settings.mean_reset), dtype=np.int64)
                v = np.full(trials, min(max(settings.variance_reset & 0xFFFF, 16), 65535), dtype=np.int64)
            else:
                mu = self.mean[beam].copy()
                v = self.variance[beam].copy()
            recorder.used[index] = (mu, v)
            if index in recorder.blocks_wanted:
                bad = fine_invalid | (fine_count > self.num_channels)
                recorder.fine[index] = (np.where(bad, 0, fine_sum), np.where(bad, 0, fine_count))
            return recorder.original(self, beam, fine_sum, fine_count, fine_invalid, epoch_start, settings)

        pmt_model_detect.Boxcar.block = block

    def box_snr(self, block, sample, trial, width_index, stats_block, exact=False):
        """S/N of one box ending at (block, sample) with the statistics stats_block used, None if not kept.

        With exact, the same box and statistics in floating point instead of the S/N arithmetic.
        """
        width = 1 << width_index
        parts = [self.fine.get(block - back) for back in (2, 1, 0)]
        if any(part is None for part in parts) or stats_block not in self.used:
            return None
        sums = np.concatenate([part[0][trial] for part in parts])
        counts = np.concatenate([part[1][trial] for part in parts])
        end = 64 + sample + 1
        total = int(sums[end - width:end].sum())
        count = int(counts[end - width:end].sum())
        mu, v = self.used[stats_block]
        if exact:
            return (total - int(mu[trial]) / 2048.0 * count) / math.sqrt(int(v[trial]) / 256.0 * count)
        difference = total * 2048 - int(mu[trial]) * count
        quantized = (difference + 256) >> 9
        mantissa, exponent = inv_sqrt(int(v[trial]) * count)
        snr = (quantized * mantissa + (1 << (5 + exponent))) >> (6 + exponent)
        return max(min(snr, 32767), -32768) / 128.0


def best_record(records, pulse, trial_margin=4, time_margin=8):
    """The record found_snr picks for the pulse."""
    best, value = None, None
    arrival, last = pulse.arrival, pulse.arrival + pulse.width - 1
    for record in records:
        if record["start_seq"] > last + time_margin or record["end_seq"] < arrival - time_margin:
            continue
        if record["trial_first"] - trial_margin > pulse.trial or record["trial_last"] + trial_margin < pulse.trial:
            continue
        snr = (record["snr"] - 0x10000 if record["snr"] & 0x8000 else record["snr"]) / 128.0
        if value is None or snr > value:
            best, value = record, snr
    return best, value


# ------------------------------------------------------------------------------
# One process
# ------------------------------------------------------------------------------
def run_job(job):
    started = time.time()
    size, seed, count, config, warm_up, f_low, f_high, snr_range = (
        job["size"], job["seed"], job["count"], job["config"], job["warm_up"], job["f_low"], job["f_high"],
        job["snr_range"])
    geometry = pmt_model.SIZES[size]
    trials, channels = geometry["trials"], geometry["channels"]
    pulse_rng = np.random.default_rng(seed + 7919)
    pulses = place_pulses(count, trials, 32 * warm_up, pulse_rng, snr_range, job["guard"])
    blocks = (pulses[-1].arrival + pulses[-1].width + MARGIN) // 32 + 4
    wanted = set()
    for pulse in pulses:
        for block in range(pulse.arrival // 32 - 3, (pulse.arrival + pulse.width + 40) // 32 + 3):
            wanted.add(block)
    recorder = BoxcarRecorder(wanted)
    recorder.install()
    global CHECK_EVERY
    CHECK_EVERY = job["check_every"]
    if not job["exact"]:
        pmt_model.Stage1 = FastStage1
        pmt_model.Stage2 = FastStage2

    case = dict(seed=seed, size=size, blocks=blocks, f_low=f_low, f_high=f_high,
                pulses=[dict(beam=p.beam, trial=p.trial, width=p.width, arrival=p.arrival, snr=p.snr)
                        for p in pulses],
                config=dict(config, beams=1))
    built = pmt_model.build_case(case, None, quiet=True)
    model_seconds = time.time() - started
    records = built["records"][0]
    spectra = built["spectra"][:, 0, :]
    noise = built["noise"]
    band = built["band"]

    # Noise-only data of the same seed for the normalization measurement
    quiet, _ = pmt_pulses.make_spectra(spectra.shape[0], 1, channels, [], band, np.random.default_rng(seed))
    quiet = quiet[:, 0, :]
    touched = int((quiet != spectra).sum())
    kept = normalization_kept(spectra, quiet, built["config"].normalize, pulses, band)

    tables = pmt_tables.build_tables(f_low, f_high, channels, trials)
    exact = exact_leads(band, trials)
    tree = tree_leads(tables, trials, channels)
    results = []
    for index, pulse in enumerate(pulses):
        around = np.arange(max(int(pulse.trial) - REFERENCE_SPAN, 0), min(int(pulse.trial) + REFERENCE_SPAN + 1, trials))
        reference = search(spectra, noise.mean[0], noise.sigma[0], exact, pulse, around)
        if index == 0:
            whole = search(spectra, noise.mean[0], noise.sigma[0], exact, pulse)
            whole_range_equal = whole == reference
        near_trials = np.arange(max(reference[1] - TREE_SPAN, 0), min(reference[1] + TREE_SPAN + 1, trials))
        realized = search(spectra, noise.mean[0], noise.sigma[0], tree, pulse, near_trials)
        found = pmt_sensitivity.found_snr([records], pulse, 0)
        record, _ = best_record(records, pulse)
        stats = None
        check = None
        arithmetic = None
        if record is not None:
            block, sample = record["peak_seq"] >> 5, record["peak_seq"] & 31
            before = (pulse.arrival - 8) // 32
            check = recorder.box_snr(block, sample, record["peak_trial"], record["width_index"], block)
            clean = recorder.box_snr(block, sample, record["peak_trial"], record["width_index"], min(before, block))
            floating = recorder.box_snr(block, sample, record["peak_trial"], record["width_index"], block, exact=True)
            if check is not None and clean:
                stats = check / clean
            if check is not None and floating:
                arithmetic = check / floating
        results.append(dict(
            job=job["index"], seed=seed, trial=pulse.trial, width=pulse.width, arrival=pulse.arrival,
            injected=pulse.snr, reference=reference[0], reference_trial=reference[1],
            reference_width=reference[2], tree=realized[0] / reference[0], mean=kept[index],
            stats=stats, arithmetic=arithmetic, check=check, found=found,
            record=None if record is None else dict(peak_trial=record["peak_trial"],
                                                     width=1 << record["width_index"],
                                                     peak_seq=record["peak_seq"])))
    return dict(results=results, blocks=blocks, model_seconds=model_seconds, seconds=time.time() - started,
                checks=(FastStage1.checks, FastStage2.checks), whole_range_equal=whole_range_equal, records=[pmt_model.pack_record(r) for r in records],
                touched=touched, tree_error=float(np.abs(tree - exact).mean()),
                tree_error_max=int(np.abs(tree - exact).max()))


# ------------------------------------------------------------------------------
# Report
# ------------------------------------------------------------------------------
def median(values):
    values = [value for value in values if value is not None and not math.isnan(value)]
    return float(np.median(values)) if values else float("nan")


def rest(r):
    """Loss that the four measured causes leave unexplained."""
    if r["found"] is None or r["stats"] is None or r.get("arithmetic") is None:
        return None
    return r["found"] / (r["reference"] * r["tree"] * r["mean"] * r["stats"] * r["arithmetic"])


def report(results, label):
    passed = [r for r in results if r["found"] is not None and r["found"] >= 0.9 * r["reference"]]
    share = len(passed) / max(len(results), 1)
    print(f"{label}: {len(results)} pulses, {share * 100:.1f} % reach 90 % of the brute-force S/N "
          f"(target 90 %): {'met' if share >= 0.9 else 'missed'}")

    # Loss budget by width class: median loss of each cause, in percent of the brute-force S/N
    print("  loss budget, median loss of each cause in % of the brute-force S/N")
    print(f"  {'widths':6s}   {'pulses':>6s}   {'passed':>6s}   " + "".join(
        f"{name:>15s}" for name in ("tree", "normalization", "baseline", "arithmetic", "other", "model")))
    for low, high in ((1, 1), (2, 2), (3, 4), (5, 16), (17, 64)):
        group = [r for r in results if low <= r["width"] <= high]
        if not group:
            continue
        model = [None if r["found"] is None else r["found"] / r["reference"] for r in group]
        kept = sum(1 for r in group if r in passed)
        losses = [100.0 * (1.0 - median(values)) for values in (
            [r["tree"] for r in group], [r["mean"] for r in group], [r["stats"] for r in group],
            [r.get("arithmetic") for r in group], [rest(r) for r in group], model)]
        print(f"  {low:2d}-{high:<2d}    {len(group):6d}   {kept:6d}   " + "".join(f"{loss:15.1f}" for loss in losses))
    tree_alone = sum(1 for r in results if r["tree"] < 0.9)
    mean_alone = sum(1 for r in results if r["mean"] < 0.9)
    stats_alone = sum(1 for r in results if r["stats"] is not None and r["stats"] < 0.9)
    ordered = sorted(results, key=lambda r: r["arrival"])
    for name, part in (("first", ordered[:len(ordered) // 3]), ("last", ordered[-(len(ordered) // 3):])):
        kept = [r for r in part if r["found"] is not None and r["found"] >= 0.9 * r["reference"]]
        ratio = median([None if r["found"] is None else r["found"] / r["reference"] for r in part])
        print(f"  {name} third of the pulses in time: {len(kept)} of {len(part)} pass, median model share {ratio:.3f}")
    far = [r for r in results if abs(r["reference_trial"] - r["trial"]) > 16]
    print(f"  brute-force peaks more than 16 trials from the injected trial: {len(far)}")
    print(f"  pulses below 0.9 from one cause alone: tree {tree_alone}, mean {mean_alone}, stats {stats_alone}")

    # Misses with their largest loss
    misses = [r for r in results if r not in passed]
    blame = {"tree": 0, "mean": 0, "stats": 0, "arithmetic": 0, "rest": 0, "none found": 0}
    for r in misses:
        if r["found"] is None:
            blame["none found"] += 1
        else:
            factors = {"tree": r["tree"], "mean": r["mean"], "stats": r["stats"] if r["stats"] else 1.0,
                       "arithmetic": r.get("arithmetic") or 1.0, "rest": rest(r) or 1.0}
            blame[min(factors, key=factors.get)] += 1
    print(f"  misses {len(misses)}, largest loss: " + ", ".join(f"{key} {value}" for key, value in blame.items()))
    for r in misses:
        found = "none" if r["found"] is None else f"{r['found']:.2f}"
        stats = "-" if r["stats"] is None else f"{r['stats']:.3f}"
        print(f"  miss: job {r['job']} trial {r['trial']} width {r['width']} arrival {r['arrival']} "
              f"injected {r['injected']:.1f} brute force {r['reference']:.2f} model {found} "
              f"(tree {r['tree']:.3f} mean {r['mean']:.3f} stats {stats})")
    return share


def main(argv=None) -> int:
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--pulses", type=int, default=200)
    parser.add_argument("--jobs", type=int, default=8)
    parser.add_argument("--processes", type=int, help="processes run at once (default: one per job)")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--size", default="throughput", choices=sorted(pmt_model.SIZES))
    parser.add_argument("--config", default="{}", help="bank 1 setting overrides as JSON")
    parser.add_argument("--warm-up", type=int, default=48, help="noise blocks before the first sweep")
    parser.add_argument("--f-low", type=float)
    parser.add_argument("--f-high", type=float)
    parser.add_argument("--snr", type=float, nargs=2, default=(10.0, 25.0))
    parser.add_argument("--guard", type=int, default=GUARD,
                        help="samples between pulses at the low band edge, plus up to 63")
    parser.add_argument("--exact", action="store_true", help="run the model's own dedispersion stages only")
    parser.add_argument("--check-every", type=int, default=CHECK_EVERY,
                        help="blocks between comparisons of the faster stages with the model's own")
    parser.add_argument("--json", help="append every process's pulses to this file as it ends")
    parser.add_argument("--from-json", help="report a file written by --json and run nothing")
    args = parser.parse_args(argv)

    if args.from_json:
        with open(args.from_json) as handle:
            outputs = [json.loads(line) for line in handle if line.strip()]
        results = [r for output in outputs for r in output["results"]]
        print(f"{len(outputs)} processes read from {args.from_json}")
        return 0 if report(results, "saved run") >= 0.9 else 1

    band = pmt_tables.SIZES["reduced" if args.size == "reduced" else "full"]
    f_low = args.f_low if args.f_low is not None else band["f_low"]
    f_high = args.f_high if args.f_high is not None else band["f_high"]
    config = json.loads(args.config)
    counts = [args.pulses // args.jobs + (1 if n < args.pulses % args.jobs else 0) for n in range(args.jobs)]
    jobs = [dict(index=n, size=args.size, seed=1000 * args.seed + n, count=counts[n], config=config,
                 warm_up=args.warm_up, f_low=f_low, f_high=f_high, snr_range=tuple(args.snr),
                 exact=args.exact, check_every=args.check_every, guard=args.guard)
            for n in range(args.jobs) if counts[n]]
    started = time.time()
    geometry = pmt_model.SIZES[args.size]
    print(f"size {args.size}: {geometry['channels']} channels, {geometry['channels'] // 32} subbands, "
          f"{geometry['trials']} trials, band {f_low:.1f}-{f_high:.1f} MHz, settings {json.dumps(config)}, "
          f"warm-up {args.warm_up} blocks", flush=True)
    outputs = []
    with multiprocessing.get_context("fork").Pool(min(len(jobs), args.processes or len(jobs))) as pool:
        for output in pool.imap_unordered(run_job, jobs, chunksize=1):
            outputs.append(output)
            print(f"  process done: {output['blocks']} blocks, model {output['model_seconds']:.0f} s, "
                  f"total {output['seconds']:.0f} s, tree delay error mean {output['tree_error']:.2f} "
                  f"max {output['tree_error_max']} samples, blocks compared with the model's own stages "
                  f"{output['checks'][0]} and {output['checks'][1]}, all-trial reference of the first pulse "
                  f"{'equal' if output['whole_range_equal'] else 'DIFFERENT'}", flush=True)
            if args.json:
                with open(args.json, "a") as handle:
                    handle.write(json.dumps(output) + "\n")
    results = [r for output in outputs for r in output["results"]]
    mismatched = sum(1 for r in results if r["check"] is not None and r["found"] is not None
                     and abs(r["check"] - r["found"]) > 1e-9)
    print(f"  recomputed record S/N differing from the record: {mismatched}")
    share = report(results, f"size {args.size}")
    print(f"wall time {time.time() - started:.0f} s")
    return 0 if share >= 0.9 else 1


if __name__ == "__main__":
    sys.exit(main())
