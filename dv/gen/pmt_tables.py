#!/usr/bin/env python3
# =============================================================================
# pmt_tables.py : FDMT plan and stage-2 delay table generator
# =============================================================================
"""Computes the stage-1 FDMT plan and the stage-2 delay table of a band.

Usage: pmt_tables.py [--size reduced|full] [--f-low MHZ] [--f-high MHZ]
                     [--channels N] [--trials N] [--out DIR] [--self-test]

The tables are written as text, one word per line, "address data" in hex, to
DIR/plan.txt and DIR/delay.txt. Both files end with the seal word. The module
is importable: build_tables() returns the plan and table as Python objects and
the word lists, so a reference model can share the band arithmetic.
"""

import argparse
import math
import os
import sys

import numpy as np

# -----------------------------------------------------------------------------
# Constants of the dedispersion stages
# -----------------------------------------------------------------------------
DISPERSION_MS = 4.148808
SAMPLE_TIME_MS = 0.131072
SUBBAND_CHANNELS = 32
TILE_SUBBANDS = 4
BLOCK_SPECTRA = 32
LANES = 16
TRIALS_PER_GROUP = 8
MAX_COARSE_TRIALS = 128
MAX_TILE_HISTORY = 160
MAX_ROWS = 15
MAX_OFFSET = 127
MAX_LEVEL_ENTRIES = 256
MAX_LEVEL_ROWS = 512
LEVEL_GAP = 8
SUBBAND_GAP = 8
MAX_DELTA = 15

# Table search
OFFSET_REACH = 2
SHORT_LIST = 6

PLAN_START = 0xFFF0
PLAN_SEAL = 0xFFF1
PLAN_SUBBAND_BASE = 0x0040
PLAN_ENTRY_BASE = 0x0080

SIZES = {
    "reduced": dict(channels=256, trials=128, f_low=1200.0, f_high=1500.0),
    "full": dict(channels=1024, trials=1024, f_low=1200.0, f_high=1500.0),
}


def beam_block_cycles(channels):
    # Input paced at 0.625 channel-samples per core cycle
    return BLOCK_SPECTRA * channels * 8 // 5


def plan_budget(channels):
    return beam_block_cycles(channels) * 9 // 10


def plan_depth(channels):
    return 12 * channels


# -----------------------------------------------------------------------------
# Band geometry
# -----------------------------------------------------------------------------
class Band:
    def __init__(self, f_low, f_high, channels):
        self.f_low = f_low
        self.f_high = f_high
        self.channels = channels
        self.width = (f_high - f_low) / channels

    def centre(self, channel):
        return self.f_low + (channel + 0.5) * self.width

    def fraction(self, frequency):
        """Delay at frequency, relative to the low edge, per unit band delay."""
        low = self.f_low ** -2
        return (low - frequency ** -2) / (low - self.f_high ** -2)

    def dm_of_band_delay(self, samples):
        """DM (pc cm^-3) whose delay across the band is the given samples."""
        span = (self.f_low / 1000.0) ** -2 - (self.f_high / 1000.0) ** -2
        return samples * SAMPLE_TIME_MS / (DISPERSION_MS * span)


# -----------------------------------------------------------------------------
# Delays a subband must realize
# -----------------------------------------------------------------------------
def channel_leads(band, subband, trials):
    """Cold-plasma delay of every channel of the subband in every fine trial, samples."""
    base = subband * SUBBAND_CHANNELS
    fractions = np.array([band.fraction(band.centre(base + c)) for c in range(SUBBAND_CHANNELS)])
    return np.floor(2.0 * np.arange(trials)[:, None] * fractions[None, :] + 0.5).astype(np.int64), fractions


def misfit(error):
    """Cost of a delay error: a channel one sample off loses a width-1 pulse, two off a width-2 one."""
    return error * error + (error != 0)


# -----------------------------------------------------------------------------
# Top level: one merge and eight offsets per trial group
# -----------------------------------------------------------------------------
def group_choices(leads, low_family, high_family):
    """Best (low profile, high profile, offset of the high half, trial offsets) for every group.

    Every trial of a group reads the same coarse series, so the two halves
    and their offset are chosen for the group, and each trial then gets the
    offset that fits its own delays best.
    """
    half = SUBBAND_CHANNELS // 2
    trials = leads.shape[0]
    groups = trials // TRIALS_PER_GROUP
    shifts = np.arange(-OFFSET_REACH, OFFSET_REACH + 1)
    reach = len(shifts)

    # Misfit of every half profile at every nearby offset, per trial
    low_start = leads[:, 0]
    high_start = leads[:, half]
    low_error = misfit(low_start[:, None, None, None] + shifts[None, None, :, None]
                       + low_family[None, :, None, :] - leads[:, None, None, :half]).sum(axis=3)
    high_error = misfit(high_start[:, None, None, None] + shifts[None, None, :, None]
                        + high_family[None, :, None, :] - leads[:, None, None, half:]).sum(axis=3)
    shape = (groups, TRIALS_PER_GROUP)
    low_error = low_error.reshape(shape + low_error.shape[1:])
    high_error = high_error.reshape(shape + high_error.shape[1:])

    # Short lists from each half fitted alone
    low_best = np.argsort(low_error.min(axis=3).sum(axis=1), axis=1, kind="stable")[:, :SHORT_LIST]
    high_best = np.argsort(high_error.min(axis=3).sum(axis=1), axis=1, kind="stable")[:, :SHORT_LIST]
    low_part = np.take_along_axis(low_error, low_best[:, None, :, None], axis=2)
    high_part = np.take_along_axis(high_error, high_best[:, None, :, None], axis=2)

    # Joint fit: the high half starts at the trial offset plus the merge offset
    spread = (high_start - low_start).reshape(shape)
    merges = spread.min(axis=1)[:, None] + np.arange(-1, np.ptp(spread, axis=1).max() + 2)[None, :]
    high_shift = (low_start.reshape(shape)[:, :, None, None] + shifts[None, None, None, :]
                  + merges[:, None, :, None] - high_start.reshape(shape)[:, :, None, None])

    # Offsets are unsigned table fields
    inside = (np.abs(high_shift) <= OFFSET_REACH) & (merges[:, None, :, None] >= 0) \
        & (low_start.reshape(shape)[:, :, None, None] + shifts[None, None, None, :] >= 0)
    index = np.clip(high_shift + OFFSET_REACH, 0, reach - 1)

    # total[group, trial, low, high, merge, shift]
    high_at = np.stack([np.take_along_axis(high_part, index[:, :, None, m, :].repeat(SHORT_LIST, axis=2), axis=3)
                        for m in range(merges.shape[1])], axis=3)
    total = low_part[:, :, :, None, None, :] + high_at[:, :, None, :, :, :]
    total = np.where(inside[:, :, None, None, :, :], total, 1 << 20)
    score = total.min(axis=5).sum(axis=1)
    flat = score.reshape(groups, -1).argmin(axis=1)
    a, b, m = np.unravel_index(flat, score.shape[1:])
    chosen = total[np.arange(groups), :, a, b, m, :].argmin(axis=2)
    offsets = low_start.reshape(shape) + shifts[chosen]
    return (low_best[np.arange(groups), a], high_best[np.arange(groups), b], merges[np.arange(groups), m],
            offsets)


# -----------------------------------------------------------------------------
# Stage 1 plan and stage-2 column of one subband
# -----------------------------------------------------------------------------
class Entry:
    def __init__(self, a, b, offset):
        self.a = a
        self.b = b
        self.offset = offset
        self.rows = 2
        self.history = 0


def sweep_tree(fractions, trials):
    """Profiles of every node below the top level, built bottom up.

    Node n of level l covers channels n 2^l to (n + 1) 2^l - 1 and offers, for
    every sweep up to the largest a trial needs there, the profile closest to
    the cold-plasma curve of that sweep. Each merge picks its two children and
    its offset from the delays that the children realize, not from their
    nominal sweeps, so rounding does not pile up from level to level. Returns
    per level and node the profiles (relative to the first channel of the
    node) and, for levels 1 and above, the (first child, second child, offset)
    of each.
    """
    levels_count = int(math.log2(SUBBAND_CHANNELS))
    profiles = [[np.zeros((1, 1), dtype=np.int64) for _ in range(SUBBAND_CHANNELS)]]
    merges = [[None] * SUBBAND_CHANNELS]
    for level in range(1, levels_count):
        span = 1 << level
        half = span // 2
        level_profiles = []
        level_merges = []
        for node in range(SUBBAND_CHANNELS >> level):
            part = fractions[node * span:(node + 1) * span]
            weight = (part - part[0]) / (part[-1] - part[0])
            largest = int(math.ceil(2.0 * (trials - 1) * (part[-1] - part[0]))) + 1
            first = profiles[level - 1][2 * node]
            second = profiles[level - 1][2 * node + 1]
            sweeps = np.arange(largest + 1)
            target = sweeps[:, None] * weight[None, :]
            a = np.abs(first[None, :, :] - target[:, None, :half]).sum(axis=2).argmin(axis=1)
            start = np.floor(target[:, half] + 0.5).astype(np.int64)
            offsets = np.maximum(start[:, None] + np.arange(-1, 2)[None, :], 0)
            error = np.abs(offsets[:, :, None, None] + second[None, None, :, :]
                           - target[:, None, None, half:]).sum(axis=3)
            best = error.reshape(len(sweeps), -1).argmin(axis=1)
            choice, b = np.divmod(best, len(second))
            found = {}
            for sweep in sweeps:
                d = int(offsets[sweep, choice[sweep]])
                profile = tuple(int(v) for v in np.concatenate([first[a[sweep]], d + second[b[sweep]]]))
                found.setdefault(profile, (int(a[sweep]), int(b[sweep]), d))
            ordered = sorted(found)
            level_profiles.append(np.array(ordered, dtype=np.int64))
            level_merges.append([found[profile] for profile in ordered])
        profiles.append(level_profiles)
        merges.append(level_merges)
    return profiles, merges


def subband_tables(band, subband, trials):
    """(levels, leaf history, coarse trial per group, offset per trial) of one subband.

    Each group picks its coarse series as one merge of two half profiles of
    the sweep tree, and only the entries that some group reaches are kept.
    """
    leads, fractions = channel_leads(band, subband, trials)
    profiles, merges = sweep_tree(fractions, trials)
    levels_count = len(profiles)
    groups = trials // TRIALS_PER_GROUP

    # Top level, deduplicated in group order
    top = {}
    coarse = []
    offset = np.zeros(trials, dtype=np.int64)
    lows, highs, high_offsets, group_offsets = group_choices(leads, profiles[-1][0], profiles[-1][1])
    for g in range(groups):
        offsets = group_offsets[g]
        if offsets.max() - offsets.min() > MAX_DELTA:
            offsets = np.clip(offsets, offsets.max() - MAX_DELTA, None)
        key = (int(lows[g]), int(highs[g]), int(high_offsets[g]))
        coarse.append(top.setdefault(key, len(top)))
        offset[g * TRIALS_PER_GROUP:(g + 1) * TRIALS_PER_GROUP] = offsets

    # Entries that the top level reaches, per level and node
    used = [[set() for _ in range(SUBBAND_CHANNELS >> level)] for level in range(levels_count)]
    for low, high, _ in top:
        used[-1][0].add(low)
        used[-1][1].add(high)
    for level in range(levels_count - 1, 0, -1):
        for node, chosen in enumerate(used[level]):
            for p in chosen:
                a, b, _ = merges[level][node][p]
                used[level - 1][2 * node].add(a)
                used[level - 1][2 * node + 1].add(b)

    # Entry positions: node order, then profile order
    index = [dict() for _ in range(levels_count)]
    for level in range(levels_count):
        position = 0
        for node, chosen in enumerate(used[level]):
            for p in sorted(chosen):
                index[level][(node, p)] = position
                position += 1

    levels = []
    for level in range(1, levels_count):
        entries = []
        for node, chosen in enumerate(used[level]):
            for p in sorted(chosen):
                a, b, d = merges[level][node][p]
                entries.append(Entry(index[level - 1][(2 * node, a)], index[level - 1][(2 * node + 1, b)], d))
        levels.append(entries)
    levels.append([Entry(index[-1][(0, low)], index[-1][(1, high)], merge) for low, high, merge in top])

    # Rows per entry, top down: a parent row range needs its children
    for level in range(len(levels) - 1, 0, -1):
        below = levels[level - 1]
        for entry in levels[level]:
            first = BLOCK_SPECTRA - LANES * entry.rows
            for child, extra in ((entry.a, 0), (entry.b, entry.offset)):
                history = BLOCK_SPECTRA - (first - extra) - BLOCK_SPECTRA
                if history > below[child].history:
                    below[child].history = history
        for entry in below:
            entry.rows = 2 + -(-entry.history // LANES)
    leaf_history = 0
    for entry in levels[0]:
        first = BLOCK_SPECTRA - LANES * entry.rows
        leaf_history = max(leaf_history, -(first - entry.offset))
    return levels, leaf_history, coarse, offset


def subband_cost(levels):
    return sum(entry.rows for level in levels for entry in level) + LEVEL_GAP * len(levels) + SUBBAND_GAP


# -----------------------------------------------------------------------------
# Table words
# -----------------------------------------------------------------------------
def plan_words(plans, histories):
    subbands = len(plans)
    tiles = subbands // TILE_SUBBANDS
    words = [(PLAN_START, 0)]
    for t in range(tiles):
        words.append((t, max(histories[t * TILE_SUBBANDS:(t + 1) * TILE_SUBBANDS])))
    address = PLAN_ENTRY_BASE
    entry_words = []
    for s, levels in enumerate(plans):
        words.append((PLAN_SUBBAND_BASE + s, (len(levels) << 16) | address))
        for level in levels:
            for position, entry in enumerate(level):
                last = 1 if position == len(level) - 1 else 0
                data = (entry.a | (entry.b << 8) | (entry.offset << 16) | (entry.rows << 23)
                        | (last << 27))
                entry_words.append((address, data))
                address += 1
    words.extend(entry_words)
    words.append((PLAN_SEAL, 0))
    return words


def delay_words(coarse, offset, trials, subbands):
    groups = trials // TRIALS_PER_GROUP
    words = [(PLAN_START, 0)]
    for g in range(groups):
        for s in range(subbands):
            base = min(offset[g * TRIALS_PER_GROUP + i][s] for i in range(TRIALS_PER_GROUP))
            deltas = 0
            for i in range(TRIALS_PER_GROUP):
                deltas |= (offset[g * TRIALS_PER_GROUP + i][s] - base) << (4 * i)
            address = 2 * (g * subbands + s)
            words.append((address, coarse[g][s] | (base << 16)))
            words.append((address + 1, deltas))
    words.append((PLAN_SEAL, 0))
    return words


def build_tables(f_low, f_high, channels, trials):
    band = Band(f_low, f_high, channels)
    subbands = channels // SUBBAND_CHANNELS
    groups = trials // TRIALS_PER_GROUP
    coarse = [[0] * subbands for _ in range(groups)]
    offset = [[0] * subbands for _ in range(trials)]
    plans = []
    histories = []
    for s in range(subbands):
        levels, history, column, offsets = subband_tables(band, s, trials)
        plans.append(levels)
        histories.append(history)
        for g in range(groups):
            coarse[g][s] = column[g]
        for j in range(trials):
            offset[j][s] = int(offsets[j])
    counts = [len(levels[-1]) for levels in plans]
    for s, levels in enumerate(plans):
        if counts[s] > MAX_COARSE_TRIALS:
            raise ValueError(f"subband {s} needs {counts[s]} coarse trials")
        for level in levels:
            if len(level) > MAX_LEVEL_ENTRIES or sum(entry.rows for entry in level) > MAX_LEVEL_ROWS:
                raise ValueError(f"subband {s} has a level beyond {MAX_LEVEL_ENTRIES} entries or {MAX_LEVEL_ROWS} rows")
            for entry in level:
                if entry.rows > MAX_ROWS or not 0 <= entry.offset <= MAX_OFFSET:
                    raise ValueError(f"subband {s} has an entry beyond the entry word fields")
    for t in range(subbands // TILE_SUBBANDS):
        if max(histories[t * TILE_SUBBANDS:(t + 1) * TILE_SUBBANDS]) > MAX_TILE_HISTORY:
            raise ValueError(f"tile {t} needs more than {MAX_TILE_HISTORY} samples of history")
    entries = sum(len(level) for levels in plans for level in levels)
    if PLAN_ENTRY_BASE + entries > plan_depth(channels):
        raise ValueError(f"{entries} entries do not fit the plan table")
    cost = sum(subband_cost(levels) for levels in plans)
    if cost > plan_budget(channels):
        raise ValueError(f"plan cost {cost} exceeds the budget {plan_budget(channels)}")
    additions = sum(LANES * entry.rows for levels in plans for level in levels for entry in level)
    return dict(
        band=band,
        subbands=subbands,
        coarse=coarse,
        offset=offset,
        counts=counts,
        plans=plans,
        histories=histories,
        cost=cost,
        additions=additions,
        plan_words=plan_words(plans, histories),
        delay_words=delay_words(coarse, offset, trials, subbands),
    )


# -----------------------------------------------------------------------------
# Check of the realized delays
# -----------------------------------------------------------------------------
def realized_delays(plan, delays, channels, trials):
    """Delay of every channel in every fine trial, read back from the table words alone."""
    table = dict(plan)
    subbands = channels // SUBBAND_CHANNELS
    result = np.zeros((trials, channels), dtype=np.int64)
    for s in range(subbands):
        header = table[PLAN_SUBBAND_BASE + s]
        address = header & 0xFFFF
        series = [{c: 0} for c in range(SUBBAND_CHANNELS)]
        for _ in range(header >> 16 & 0x7):
            level = []
            while True:
                word = table[address]
                address += 1
                merged = dict(series[word & 0xFF])
                merged.update({c: v + (word >> 16 & 0x7F) for c, v in series[word >> 8 & 0xFF].items()})
                level.append(merged)
                if word >> 27 & 1:
                    break
            series = level
        words = dict(delays)
        for j in range(trials):
            first = words[2 * ((j // TRIALS_PER_GROUP) * subbands + s)]
            deltas = words[2 * ((j // TRIALS_PER_GROUP) * subbands + s) + 1]
            shift = (first >> 16 & 0x7FF) + (deltas >> 4 * (j % TRIALS_PER_GROUP) & 0xF)
            coarse = series[first & 0x7F]
            if sorted(coarse) != list(range(SUBBAND_CHANNELS)):
                raise ValueError(f"subband {s} coarse trial {first & 0x7F} does not hold every channel once")
            for c, delay in coarse.items():
                result[j, s * SUBBAND_CHANNELS + c] = shift + delay
    return result


def check_delays(tables, trials):
    """Realized delays against the cold-plasma law: (mean error, exact share, worst error, limit).

    The eight trials of a group share one coarse series, which fits the middle
    of the group, so the outer trials may be off by 3.5 trials of sweep across
    the subband, 7 (u(f_s,31) - u(f_s,0)) samples, plus half a sample of
    rounding. Any channel further off fails the check.
    """
    band = tables["band"]
    channels = band.channels
    realized = realized_delays(tables["plan_words"], tables["delay_words"], channels, trials)
    fractions = np.array([band.fraction(band.centre(c)) for c in range(channels)])
    exact = np.floor(2.0 * np.arange(trials)[:, None] * fractions[None, :] + 0.5).astype(np.int64)
    error = np.abs(realized - exact)
    span = max(fractions[s + SUBBAND_CHANNELS - 1] - fractions[s] for s in range(0, channels, SUBBAND_CHANNELS))
    limit = int(math.ceil(0.5 + (TRIALS_PER_GROUP - 1) * span))
    if error.max() > limit:
        raise ValueError(f"a realized delay is {error.max()} samples off the cold-plasma delay (limit {limit})")
    return float(error.mean()), float((error == 0).mean()), int(error.max()), limit


def self_test():
    """Every band the tests use gives loadable tables whose delays pass the check."""
    bands = ((1200.0, 1500.0, 256, 128), (1200.0, 1500.0, 1024, 1024), (885.0, 1500.0, 1024, 1024))
    for f_low, f_high, channels, trials in bands:
        tables = build_tables(f_low, f_high, channels, trials)
        mean, exact, worst, limit = check_delays(tables, trials)
        print(f"{f_low:.0f}-{f_high:.0f} MHz, {channels} channels: delay error mean {mean:.3f}, "
              f"exact {100.0 * exact:.1f} %, worst {worst} (limit {limit}), cost {tables['cost']} "
              f"of {plan_budget(channels)}")
    print("TEST PASSED")
    return 0


def write_words(path, words):
    with open(path, "w", encoding="ascii") as handle:
        for address, data in words:
            handle.write(f"{address:04x} {data:08x}\n")


def main(argv):
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--size", choices=sorted(SIZES), default="reduced")
    parser.add_argument("--f-low", type=float)
    parser.add_argument("--f-high", type=float)
    parser.add_argument("--channels", type=int)
    parser.add_argument("--trials", type=int)
    parser.add_argument("--out")
    parser.add_argument("--self-test", action="store_true", help="check the tables of every test band")
    args = parser.parse_args(argv)
    if args.self_test:
        return self_test()
    size = dict(SIZES[args.size])
    for key in ("f_low", "f_high", "channels", "trials"):
        if getattr(args, key) is not None:
            size[key] = getattr(args, key)

    tables = build_tables(size["f_low"], size["f_high"], size["channels"], size["trials"])
    budget = plan_budget(size["channels"])
    lanes = LANES * beam_block_cycles(size["channels"])
    sweep = 2 * (size["trials"] - 1)
    print(f"band {size['f_low']:.3f}-{size['f_high']:.3f} MHz, {size['channels']} channels, "
          f"{size['trials']} trials, sweep {sweep} samples, "
          f"DM {tables['band'].dm_of_band_delay(sweep):.1f}")
    print(f"coarse series {sum(tables['counts'])} (N(s) {tables['counts']})")
    print(f"tile history {[max(tables['histories'][i:i + TILE_SUBBANDS]) for i in range(0, tables['subbands'], TILE_SUBBANDS)]}")
    print(f"plan entries {len(tables['plan_words']) - 2 - tables['subbands'] - tables['subbands'] // TILE_SUBBANDS}")
    print(f"plan cost {tables['cost']} cycles of budget {budget}; "
          f"lane use {100.0 * tables['additions'] / lanes:.1f} %")
    mean, exact, worst, limit = check_delays(tables, size["trials"])
    print(f"delay error against the cold-plasma law: mean {mean:.3f} samples, exact {100.0 * exact:.1f} %, "
          f"worst {worst} (limit {limit})")
    if args.out:
        os.makedirs(args.out, exist_ok=True)
        write_words(os.path.join(args.out, "plan.txt"), tables["plan_words"])
        write_words(os.path.join(args.out, "delay.txt"), tables["delay_words"])
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
