#!/usr/bin/env python3
# =============================================================================
# pmt_tables.py : FDMT plan and stage-2 delay table generator
# =============================================================================
"""Computes the stage-1 FDMT plan and the stage-2 delay table of a band.

Usage: pmt_tables.py [--size reduced|full] [--f-low MHZ] [--f-high MHZ]
                     [--channels N] [--trials N] [--out DIR]

The tables are written as text, one word per line, "address data" in hex, to
DIR/plan.txt and DIR/delay.txt. Both files end with the seal word. The module
is importable: build_tables() returns the plan and table as Python objects and
the word lists, so a reference model can share the band arithmetic.
"""

import argparse
import math
import os
import sys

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
LEVEL_GAP = 8
SUBBAND_GAP = 8

PLAN_START = 0xFFF0
PLAN_SEAL = 0xFFF1
PLAN_SUBBAND_BASE = 0x0040
PLAN_ENTRY_BASE = 0x0080

SIZES = {
    "reduced": dict(channels=256, trials=128, f_low=1200.0, f_high=1500.0),
    "full": dict(channels=1024, trials=1024, f_low=1200.0, f_high=1500.0),
}


def round_half_up(value):
    return int(math.floor(value + 0.5))


def beam_block_cycles(channels):
    # Input paced at 0.625 channel-samples per core cycle
    return BLOCK_SPECTRA * channels * 8 // 5


def plan_budget(channels):
    return beam_block_cycles(channels) * 9 // 10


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
# Stage 2: coarse trial and offset per group, trial and subband
# -----------------------------------------------------------------------------
def stage2_table(band, trials):
    subbands = band.channels // SUBBAND_CHANNELS
    groups = trials // TRIALS_PER_GROUP
    coarse = [[0] * subbands for _ in range(groups)]
    offset = [[0] * subbands for _ in range(trials)]
    for s in range(subbands):
        low = band.fraction(band.centre(s * SUBBAND_CHANNELS))
        high = band.fraction(band.centre(s * SUBBAND_CHANNELS + SUBBAND_CHANNELS - 1))
        for g in range(groups):
            middle = 2.0 * (g * TRIALS_PER_GROUP + (TRIALS_PER_GROUP - 1) / 2.0)
            coarse[g][s] = round_half_up(middle * (high - low))
        for j in range(trials):
            offset[j][s] = round_half_up(2.0 * j * low)
    return coarse, offset


# -----------------------------------------------------------------------------
# Stage 1: FDMT plan of one subband
# -----------------------------------------------------------------------------
class Entry:
    def __init__(self, a, b, offset):
        self.a = a
        self.b = b
        self.offset = offset
        self.rows = 2
        self.history = 0


def subband_plan(band, subband, sweeps):
    """Levels of entries producing the subband sweeps 0..N-1 (in samples).

    A node covers channels lo..hi of the subband; its series with sweep d holds
    the sum of channel c delayed by about d * w(c), w running from 0 at lo to 1
    at hi. The children are lo..mid-1 and mid..hi, added at offset
    round(d * w(mid)), which references every series to its lowest channel.
    """
    base = subband * SUBBAND_CHANNELS
    fractions = [band.fraction(band.centre(base + c)) for c in range(SUBBAND_CHANNELS)]

    def weight(lo, hi, c):
        if hi == lo:
            return 0.0
        return (fractions[c] - fractions[lo]) / (fractions[hi] - fractions[lo])

    levels_count = int(math.log2(SUBBAND_CHANNELS))
    # needed[level][node] = sorted sweeps that node must provide
    needed = [dict() for _ in range(levels_count + 1)]
    needed[levels_count][0] = list(sweeps)
    children = [dict() for _ in range(levels_count + 1)]
    for level in range(levels_count, 0, -1):
        span = 1 << level
        for node, node_sweeps in sorted(needed[level].items()):
            lo = node * span
            hi = lo + span - 1
            mid = lo + span // 2
            plan = []
            for d in node_sweeps:
                offset = round_half_up(d * weight(lo, hi, mid))
                sweep_a = round_half_up(d * weight(lo, hi, mid - 1))
                sweep_b = d - offset
                plan.append((sweep_a, sweep_b, offset))
                needed[level - 1].setdefault(2 * node, set())
                needed[level - 1].setdefault(2 * node + 1, set())
                needed[level - 1][2 * node].add(sweep_a)
                needed[level - 1][2 * node + 1].add(sweep_b)
            children[level][node] = plan
        for node in needed[level - 1]:
            needed[level - 1][node] = sorted(needed[level - 1][node])

    # Entry indices per level: node order, then sweep order
    index = [dict() for _ in range(levels_count + 1)]
    for c in range(SUBBAND_CHANNELS):
        index[0][(c, 0)] = c
    for level in range(1, levels_count + 1):
        position = 0
        for node in sorted(needed[level]):
            for d in needed[level][node]:
                index[level][(node, d)] = position
                position += 1

    levels = []
    for level in range(1, levels_count + 1):
        entries = []
        for node in sorted(needed[level]):
            for d, (sweep_a, sweep_b, offset) in zip(needed[level][node], children[level][node]):
                a = index[level - 1][(2 * node, sweep_a if level > 1 else 0)]
                b = index[level - 1][(2 * node + 1, sweep_b if level > 1 else 0)]
                entries.append(Entry(a, b, offset))
        levels.append(entries)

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
    return levels, leaf_history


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
            base = offset[g * TRIALS_PER_GROUP][s]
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
    coarse, offset = stage2_table(band, trials)
    counts = [max(coarse[g][s] for g in range(len(coarse))) + 1 for s in range(subbands)]
    plans = []
    histories = []
    for s in range(subbands):
        if counts[s] > MAX_COARSE_TRIALS:
            raise ValueError(f"subband {s} needs {counts[s]} coarse trials")
        levels, history = subband_plan(band, s, range(counts[s]))
        plans.append(levels)
        histories.append(history)
    for s, levels in enumerate(plans):
        for level in levels:
            for entry in level:
                if entry.rows > MAX_ROWS or entry.offset > MAX_OFFSET:
                    raise ValueError(f"subband {s} has an entry beyond the entry word fields")
    for t in range(subbands // TILE_SUBBANDS):
        if max(histories[t * TILE_SUBBANDS:(t + 1) * TILE_SUBBANDS]) > MAX_TILE_HISTORY:
            raise ValueError(f"tile {t} needs more than {MAX_TILE_HISTORY} samples of history")
    cost = sum(subband_cost(levels) for levels in plans)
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
    args = parser.parse_args(argv)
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
    if args.out:
        os.makedirs(args.out, exist_ok=True)
        write_words(os.path.join(args.out, "plan.txt"), tables["plan_words"])
        write_words(os.path.join(args.out, "delay.txt"), tables["delay_words"])
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
