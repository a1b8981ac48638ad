#!/usr/bin/env python3
# =============================================================================
# sb2_cases.py : stage-2 test inputs and expected fine samples
# =============================================================================
"""Writes the inputs and expected fine samples of one pmt_sb2 test.

Usage: sb2_cases.py SCENARIO OUT_DIR

PMT_SIZE=full in the environment selects the full size (1,024 channels and
trials). The scenario "throughput" offers four blocks back to back.

The subband ring is a hash of (beam, subband, trial, sequence), computed the
same way by the testbench stub. The expected values follow the delay-table
semantics of the dedispersion chapter (sections 2 and 5).
"""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "gen"))
import pmt_tables  # noqa: E402

FULL = os.environ.get("PMT_SIZE") == "full"
CHANNELS = 1024 if FULL else 256
TRIALS = 1024 if FULL else 128
SUBBANDS = CHANNELS // 32
GROUPS = TRIALS // 8
BLOCK_MASK = (1 << 27) - 1
SEQ_MASK = 0xFFFFFFFF
MAX_DELAY_BLOCKS = 64 if FULL else 8


# -----------------------------------------------------------------------------
# Subband ring contents, shared with the testbench stub
# -----------------------------------------------------------------------------
def ring_hash(beam, subband, trial, seq):
    h = (beam * 0x9E3779B1) ^ (subband * 0x85EBCA77) ^ (trial * 0xC2B2AE3D) ^ (seq * 0x27D4EB2F)
    h &= SEQ_MASK
    h ^= h >> 15
    h = (h * 0x2C1B3C6D) & SEQ_MASK
    h ^= h >> 12
    h = (h * 0x297A2D39) & SEQ_MASK
    h ^= h >> 15
    return h


def ring_sample(beam, subband, trial, seq, epoch_seq, poison):
    """Coarse sample word (sum in 15:6, count in 5:0)."""
    if ((seq - epoch_seq) & SEQ_MASK) >= 0x80000000:
        return 0
    if (beam, subband, trial, seq) in poison:
        return 63
    h = ring_hash(beam, subband, trial, seq)
    count = h % 33
    total = ((h >> 8) % 1017) - 508
    return ((total & 0x3FF) << 6) | count


def signed10(word):
    value = (word >> 6) & 0x3FF
    return value - 1024 if value >= 512 else value


# -----------------------------------------------------------------------------
# Delay table decoding and fine samples
# -----------------------------------------------------------------------------
def decode_table(words):
    table = dict(words)
    entries = {}
    for g in range(GROUPS):
        for s in range(SUBBANDS):
            first = table[2 * (g * SUBBANDS + s)]
            second = table[2 * (g * SUBBANDS + s) + 1]
            entries[(g, s)] = (first & 0x7F, (first >> 16) & 0x7FF,
                               [(second >> (4 * i)) & 0xF for i in range(8)])
    return entries


def window(block, base):
    start = (block * 32 - base - 15) & SEQ_MASK
    phase = start & 15
    first = (start - phase) & SEQ_MASK
    return first, 3 if phase <= 1 else 4


def fine_block(beam, block, epoch_seq, entries, poison, bad_beats, table_valid, bad_groups):
    samples = []
    for g in range(GROUPS):
        invalid = not table_valid or (beam, block, g) in bad_groups
        values = [[[0, 0] for _ in range(32)] for _ in range(8)]
        for s in range(SUBBANDS):
            if not table_valid:
                break
            k, base, deltas = entries[(g, s)]
            first, beats = window(block, base)
            for beat in range(beats):
                if (beam, s, k, (first + 16 * beat) & SEQ_MASK) in bad_beats:
                    invalid = True
            for i in range(8):
                offset = base + deltas[i]
                for t in range(32):
                    seq = (block * 32 + t - offset) & SEQ_MASK
                    word = ring_sample(beam, s, k, seq, epoch_seq, poison)
                    if word & 0x3F > 32:
                        invalid = True
                    values[i][t][0] += signed10(word)
                    values[i][t][1] += word & 0x3F
        for i in range(8):
            for t in range(32):
                if invalid:
                    samples.append((8 * g + i, t, 1, 0, 0))
                else:
                    samples.append((8 * g + i, t, 0, values[i][t][1], values[i][t][0]))
    return samples


def main(scenario, out):
    tables = pmt_tables.build_tables(1200.0, 1500.0, CHANNELS, TRIALS)
    words = tables["delay_words"]
    entries = decode_table(words)
    b0 = (1 << 27) - 2
    tokens = [(0, b0, 0, 1), (1, b0, 0, 1), (0, (b0 + 1) & BLOCK_MASK, 0, 0),
              (1, (b0 + 1) & BLOCK_MASK, 0, 0), (0, (b0 + 2) & BLOCK_MASK, 0, 0)]
    poison = set()
    bad_beats = set()
    bad_groups = set()
    extra = {}
    valid_banks = {0}
    if scenario == "invalid":
        # A corrupt coarse sample used by group 3, and an error response in group 9
        k, base, deltas = entries[(3, 2)]
        block = (b0 + 1) & BLOCK_MASK
        poison.add((0, 2, k, (block * 32 + 10 - base - deltas[4]) & SEQ_MASK))
        k, base, deltas = entries[(9, 6)]
        first, beats = window(block, base)
        bad_beats.add((1, 6, k, (first + 16) & SEQ_MASK))
    elif scenario == "throughput":
        tokens = tokens[:4]
    elif scenario == "ecc":
        bad_groups.add((0, (b0 + 1) & BLOCK_MASK, 5))
        extra["ecc"] = f"0 {(b0 + 1) & BLOCK_MASK:x} 5 3"
    elif scenario == "tables":
        tokens = [(1, b0, 1, 1)] + tokens[:3]
    elif scenario in ("table_ecc", "table_ecc_both"):
        # First word of group 5, subband 3: one bad copy is repaired, two lose the group every block
        extra["table_corrupt"] = f"{5 * SUBBANDS + 3:x} {2 if scenario == 'table_ecc_both' else 1}"
        if scenario == "table_ecc_both":
            for beam, block, _, _ in tokens:
                bad_groups.add((beam, block, 5))
    elif scenario == "invalid_beams":
        # Every window beat invalid, four beams taking turns
        tokens = [(beam, (b0 + n) & BLOCK_MASK, 0, int(n == 0)) for n in range(2) for beam in range(4)]
        for beam, block, _, _ in tokens:
            for (g, s), (k, base, _) in entries.items():
                first, beats = window(block, base)
                for beat in range(beats):
                    bad_beats.add((beam, s, k, (first + 16 * beat) & SEQ_MASK))
    checked_from = 0
    no_table = set()
    if scenario == "reset":
        # Two blocks cut by the reset, then a block before the table is loaded again
        b1 = (b0 + 3) & BLOCK_MASK
        tokens = tokens[:2] + [(0, b1, 0, 1), (0, (b1 + 1) & BLOCK_MASK, 0, 0), (1, (b1 + 1) & BLOCK_MASK, 0, 1)]
        checked_from = 2
        no_table = {2}
        extra["reset_after"] = 2
        extra["reload_after"] = 3
    epochs = {}
    expected = []
    for index, (beam, block, bank, epoch) in enumerate(tokens):
        if epoch:
            epochs[beam] = (block * 32) & SEQ_MASK
        if index < checked_from:
            continue
        samples = fine_block(beam, block, epochs[beam], entries, poison, bad_beats,
                             bank in valid_banks and index not in no_table, bad_groups)
        expected.append((beam, block, samples))

    os.makedirs(out, exist_ok=True)
    pmt_tables.write_words(os.path.join(out, "delay.txt"), words)
    with open(os.path.join(out, "tokens.txt"), "w", encoding="ascii") as handle:
        for beam, block, bank, epoch in tokens:
            handle.write(f"{beam} {block:x} {bank} {epoch}\n")
    with open(os.path.join(out, "poison.txt"), "w", encoding="ascii") as handle:
        for beam, subband, trial, seq in sorted(poison):
            handle.write(f"0 {beam} {subband} {trial} {seq:08x}\n")
        for beam, subband, trial, seq in sorted(bad_beats):
            handle.write(f"1 {beam} {subband} {trial} {seq:08x}\n")
    with open(os.path.join(out, "expected.txt"), "w", encoding="ascii") as handle:
        for beam, block, samples in expected:
            for trial, t, invalid, count, total in samples:
                value = (invalid << 26) | (count << 15) | (total & 0x7FFF)
                handle.write(f"{beam} {block:x} {trial} {t} {value:07x}\n")
    deepest = max(base + 15 for _, base, _ in entries.values())
    invalid_groups = sum(1 for _, _, samples in expected for trial, t, invalid, _, _ in samples
                         if invalid and trial % 8 == 0 and t == 0)
    with open(os.path.join(out, "meta.txt"), "w", encoding="ascii") as handle:
        handle.write(f"{deepest} {MAX_DELAY_BLOCKS} {invalid_groups}\n")
        for key, value in extra.items():
            handle.write(f"{key} {value}\n")
    print(f"{scenario}: {len(tokens)} tokens, deepest window {deepest}")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1], sys.argv[2]))
