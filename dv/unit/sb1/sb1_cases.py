#!/usr/bin/env python3
# =============================================================================
# sb1_cases.py : stage-1 test inputs and expected series
# =============================================================================
"""Writes the inputs and expected coarse series of one pmt_sb1 test.

Usage: sb1_cases.py SCENARIO OUT_DIR

PMT_SIZE=full in the environment selects the full size (1,024 channels and
trials); the scenario "widest" uses the widest supported band.

The expected values follow the plan semantics of the dedispersion chapter
(sections 2 and 3): the plan is decoded from its table words, and every
coarse series is evaluated from the leaf samples without the tree shortcuts
that the hardware takes.
"""

import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "gen"))
import pmt_tables  # noqa: E402

FULL = os.environ.get("PMT_SIZE") == "full"
CHANNELS = 1024 if FULL else 256
TRIALS = 1024 if FULL else 128
SUBBANDS = CHANNELS // 32
TILES = CHANNELS // 128
FLAG = -128
FIRST_BLOCK = (1 << 27) - 2
BLOCK_MASK = (1 << 27) - 1


# -----------------------------------------------------------------------------
# Plan decoding and evaluation
# -----------------------------------------------------------------------------
def decode_plan(words):
    table = dict(words)
    histories = [table[t] & 0xFF for t in range(TILES)]
    subbands = []
    for s in range(SUBBANDS):
        header = table[0x40 + s]
        address = header & 0xFFFF
        levels = (header >> 16) & 7
        plan = []
        for _ in range(levels):
            level = []
            while True:
                word = table[address]
                address += 1
                level.append(dict(a=word & 0xFF, b=(word >> 8) & 0xFF, d=(word >> 16) & 0x7F,
                                  r=(word >> 23) & 0xF))
                if (word >> 27) & 1:
                    break
            plan.append(level)
        subbands.append(plan)
    return histories, subbands


def round_coarse(total):
    value = (total + 4) // 8
    return max(-512, min(511, value))


def coarse_word(total, count):
    return ((total & 0x3FF) << 6) | count


INVALID_WORD = coarse_word(0, 63)


def subband_series(plan, history, leaf):
    """leaf(c, t) -> (sum, count). Returns the top-level series as word lists."""
    previous = None
    for depth, level in enumerate(plan):
        current = []
        for entry in level:
            first = 32 - 16 * entry["r"]
            values = {}
            for t in range(first, 32):
                pair = [0, 0]
                for index, shift in ((entry["a"], 0), (entry["b"], entry["d"])):
                    u = t - shift
                    if depth == 0:
                        source = leaf(index, u) if index < 32 and u >= -history else (0, 0)
                    elif index < len(previous) and u in previous[index]:
                        source = previous[index][u]
                    else:
                        source = (0, 0)
                    pair[0] += source[0]
                    pair[1] += source[1]
                values[t] = tuple(pair)
            current.append(values)
        previous = current
    series = []
    for values in previous[:128]:
        series.append([coarse_word(round_coarse(values[t][0]), values[t][1]) for t in range(32)])
    return series


def plan_cost(words):
    """Cost of a plan by the loader formula: rows, levels and subbands."""
    table = dict(words)
    rows = sum((data >> 23) & 0xF for address, data in words if 0x80 <= address < 0xFFF0)
    levels = sum((table[0x40 + s] >> 16) & 7 for s in range(SUBBANDS))
    return rows + 8 * levels + 8 * SUBBANDS


def edge_plan(words):
    """The generated plan with reads past its sources: histories cut short,
    leaf indices of 32 and above, and one level-1 entry per subband a row short."""
    table = dict(words)
    edited = []
    for address, data in words:
        if address < TILES:
            data = max(0, data - 9)
        elif 0x80 <= address < 0xFFF0:
            subband = max(s for s in range(SUBBANDS) if table[0x40 + s] & 0xFFFF <= address)
            position = address - (table[0x40 + subband] & 0xFFFF)
            if position == 0:
                data = (data & ~0xFF) | (32 if subband % 2 == 0 else 0x45)
            elif position == 2 and (data >> 23) & 0xF > 2:
                data -= 1 << 23
            elif position == 3:
                data = (data & ~0xFF00) | (32 << 8)
        edited.append((address, data))
    return edited


# -----------------------------------------------------------------------------
# Scenario data
# -----------------------------------------------------------------------------
def make_data(rng, tokens):
    """Normalized spectra per (beam, seq); None where the stub returns flags."""
    data = {}
    epoch_first = {}
    for beam, block, bank, epoch in tokens:
        if epoch:
            epoch_first[beam] = block
    spectra = {}
    for beam in sorted(epoch_first):
        blocks = sorted({(block - epoch_first[beam]) & BLOCK_MASK for b, block, _, _ in tokens if b == beam})
        last = max(relative for relative in blocks if relative < (1 << 26))
        for relative in range(-6, last + 1):
            block = (epoch_first[beam] + relative) & BLOCK_MASK
            for t in range(32):
                seq = (block * 32 + t) & 0xFFFFFFFF
                if relative < 0:
                    continue
                spectrum = [max(-127, min(127, int(round(rng.gauss(0, 16))))) for _ in range(CHANNELS)]
                for c in range(CHANNELS):
                    if rng.random() < 0.03:
                        spectrum[c] = FLAG
                spectrum[37] = FLAG
                if rng.random() < 0.02:
                    spectrum = [FLAG] * CHANNELS
                if rng.random() < 0.05:
                    spectrum[rng.randrange(CHANNELS)] = 127
                spectra[(beam, seq)] = spectrum
    data.update(spectra)
    return data


def expected_writes(tokens, data, histories, plans, valid_banks, invalid_reads, corrupt_subband,
                    no_plan=(), bad_tiles=()):
    writes = []
    for index, (beam, block, bank, epoch) in enumerate(tokens):
        for tile in range(TILES):
            if bank not in valid_banks or index in no_plan:
                for s in range(4 * tile, 4 * tile + 4):
                    for k in range(128):
                        writes.append((beam, block, s, k, [INVALID_WORD] * 32))
                continue
            history = histories[tile]
            start = block * 32
            bad = any(((beam, (start + t) & 0xFFFFFFFF, tile) in invalid_reads)
                      for t in range(-history, 32)) or (index, tile) in bad_tiles
            for s in range(4 * tile, 4 * tile + 4):
                def leaf(c, t, s=s):
                    spectrum = data.get((beam, (start + t) & 0xFFFFFFFF))
                    if spectrum is None:
                        return (0, 0)
                    value = spectrum[32 * s + c]
                    return (0, 0) if value == FLAG else (value, 1)
                if corrupt_subband is not None and s == corrupt_subband:
                    bad = True
                series = subband_series(plans[s], history, leaf)
                for k, words in enumerate(series):
                    writes.append((beam, block, s, k, [INVALID_WORD] * 32 if bad else words))
    return writes


def write_files(out, tokens, data, writes, plan_words, cost, invalid_reads, extra):
    os.makedirs(out, exist_ok=True)
    pmt_tables.write_words(os.path.join(out, "plan.txt"), plan_words)
    with open(os.path.join(out, "tokens.txt"), "w", encoding="ascii") as handle:
        for beam, block, bank, epoch in tokens:
            handle.write(f"{beam} {block:x} {bank} {epoch}\n")
    with open(os.path.join(out, "data.txt"), "w", encoding="ascii") as handle:
        for (beam, seq), spectrum in sorted(data.items()):
            text = "".join(f"{value & 0xFF:02x}" for value in reversed(spectrum))
            handle.write(f"{beam} {seq:08x} {text}\n")
    with open(os.path.join(out, "invalid.txt"), "w", encoding="ascii") as handle:
        for beam, seq, tile in sorted(invalid_reads):
            handle.write(f"{beam} {seq:08x} {tile}\n")
    with open(os.path.join(out, "expected.txt"), "w", encoding="ascii") as handle:
        for beam, block, subband, trial, words in writes:
            for beat in range(2):
                text = "".join(f"{word:04x}" for word in reversed(words[16 * beat:16 * beat + 16]))
                handle.write(f"{beam} {block:x} {subband} {trial} {beat} {text}\n")
    with open(os.path.join(out, "meta.txt"), "w", encoding="ascii") as handle:
        handle.write(f"{cost} {len(writes) * 2} {len(tokens)}\n")
        for key, value in extra.items():
            handle.write(f"{key} {value}\n")


def main(scenario, out):
    rng = random.Random(sum(map(ord, scenario)))
    f_low = 885.0 if scenario == "widest" else 1200.0
    tables = pmt_tables.build_tables(f_low, 1500.0, CHANNELS, TRIALS)
    plan_words = tables["plan_words"]
    cost = tables["cost"]
    if scenario == "edges":
        plan_words = edge_plan(plan_words)
        cost = plan_cost(plan_words)
    histories, plans = decode_plan(plan_words)
    b0 = FIRST_BLOCK
    tokens = [(0, b0, 0, 1), (2, b0, 0, 1), (0, (b0 + 1) & BLOCK_MASK, 0, 0),
              (0, (b0 + 2) & BLOCK_MASK, 0, 0)]
    invalid_reads = set()
    corrupt_subband = None
    extra = {}
    valid_banks = {0}
    if scenario == "invalid":
        invalid_reads.add((0, ((b0 + 1) * 32 + 20) & 0xFFFFFFFF, 0))
        invalid_reads.add((2, (b0 * 32 + 5) & 0xFFFFFFFF, 1))
    elif scenario == "tables":
        tokens = [(1, b0, 1, 1)] + tokens[:2]
    elif scenario == "overrun":
        tokens = tokens[:1]
    elif scenario == "widest":
        tokens = tokens[:3]
    elif scenario in ("ecc", "ecc_both"):
        # One bad copy is repaired and costs nothing; two bad copies lose the tile every block
        tokens = tokens[:3]
        first = dict(plan_words)[0x40 + 5] & 0xFFFF
        extra["corrupt"] = f"{first:x}"
        extra["corrupt_copies"] = 2 if scenario == "ecc_both" else 1
        if scenario == "ecc_both":
            corrupt_subband = 5
    if scenario == "invalid_beams":
        # Every read invalid, four beams taking turns
        tokens = [(beam, (b0 + n) & BLOCK_MASK, 0, int(n == 0)) for n in range(2) for beam in range(4)]
        for beam, block, _, _ in tokens:
            for tile in range(TILES):
                for t in range(-histories[tile], 32):
                    invalid_reads.add((beam, (block * 32 + t) & 0xFFFFFFFF, tile))
    if scenario == "done_held":
        # Pairs of blocks of one beam, the beams in turn, so that the done
        # tokens of a pair can wait together
        tokens = [(beam, (b0 + n) & BLOCK_MASK, 0, int(n == 0))
                  for pair in range(2) for beam in range(4) for n in (2 * pair, 2 * pair + 1)]
    bad_tiles = ()
    if scenario == "tile_ecc":
        # A double-bit error in the first subband's newest rows loses the whole tile
        tokens = tokens[:3]
        bad_tiles = ((2, 1),)
        extra["tile_ecc_token"] = 2
        extra["tile_ecc_tile"] = 1
    checked = tokens
    no_plan = ()
    if scenario == "reset":
        # Two blocks cut by the reset, then a block before the plan is loaded again
        b1 = (b0 + 3) & BLOCK_MASK
        checked = [(0, b1, 0, 1), (0, (b1 + 1) & BLOCK_MASK, 0, 0), (2, (b1 + 1) & BLOCK_MASK, 0, 1)]
        tokens = tokens[:2] + checked
        no_plan = (0,)
        extra["reset_after"] = 2
        extra["reload_after"] = 3
    data = make_data(rng, tokens)
    writes = expected_writes(checked, data, histories, plans, valid_banks, invalid_reads, corrupt_subband,
                             no_plan, bad_tiles)
    write_files(out, tokens, data, writes, plan_words, cost, invalid_reads, extra)
    print(f"{scenario}: {len(tokens)} tokens, {len(writes)} series, cost {cost}")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1], sys.argv[2]))
