#!/usr/bin/env python3
# =============================================================================
# chain_vectors.py : trigger-rule vectors for clustering and coincidence
# =============================================================================
"""Writes box results for pmt_cnd and the pmt_coi outputs that the reference
model expects for them.

Usage: chain_vectors.py OUTDIR

Every beam gets every block from FIRST_BLOCK to LAST_BLOCK. The events of a
beam-block are listed after its B line, and the testbench sends every other
result of the block with snr_valid clear.

stim.txt       B beam block epoch_start, then E trial sample width snr fraction
expect.txt     R beam record (64 hex digits), M beat0 beat1 beat2 beat3 (16 hex
               digits each), C id beam value
"""

import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))

import pmt_model  # noqa: E402
from pmt_model_coi import FOLLOWED_COUNTERS, Coincidence, CoincidenceSettings  # noqa: E402
from pmt_model_detect import BoxResult, Clustering, DetectSettings  # noqa: E402

NUM_BEAMS = 4
NUM_TRIALS = 128
FIRST_BLOCK = 10
LAST_BLOCK = 47
FRACTION = 200
WIDE = 6

# Settings of bank 0; the testbench loads the same values
DETECT = DetectSettings(candidate_threshold=7 * 128, trigger_threshold=10 * 128, cluster_trial_gap=8,
                        cluster_time_gap=8)
OUTPUT = CoincidenceSettings(veto_beams=2, trigger_holdoff=16, time_shift=0, trial_shift=4)


def snr(value: float) -> int:
    return int(round(value * 128))


def add(events, beam, block, trial, samples, width, level):
    for sample in samples:
        events.setdefault((beam, block), []).append((trial, sample, width, snr(level)))


def scenario():
    events = {}

    # Interference vetoed at its head (S/N 30 in beam 0, 15 elsewhere). Beam 0's
    # wide boxes carry the head to the end of block 11, open C1 in block 12
    # (S/N 9, not offered) and C2 of C1 in block 14 (S/N 10.5), whose cell
    # only beam 0 marks. C2 lies 67 samples past the head's end but 3 past
    # C1's, which moved the chain's end.
    for beam in range(NUM_BEAMS):
        add(events, beam, 10, 40, [28], 2, 30 if beam == 0 else 15)
    add(events, 0, 11, 40, range(32), WIDE, 12)
    add(events, 0, 12, 41, [5], WIDE, 9)
    add(events, 0, 12, 41, range(6, 32), WIDE, 8)
    add(events, 0, 13, 41, range(32), WIDE, 8)
    add(events, 0, 14, 41, [2], WIDE, 10.5)

    # Beam 1: a pulse triggers, a second head 8 spectra later is held off,
    # and that head's stronger tail in block 22 is suppressed by its chain
    add(events, 1, 20, 60, [4], 0, 15)
    add(events, 1, 20, 100, [12], 0, 14)
    add(events, 1, 21, 100, range(32), WIDE, 9)
    add(events, 1, 22, 101, [3], WIDE, 12)

    # Interference vetoed at S/N 40 in beam 3, then a 64-sample pulse at S/N 12
    # in overlapping trials whose peak lies 68 samples past the head's end. Its
    # box reaches back to the head, so it opens as the head's continuation.
    for beam in range(NUM_BEAMS):
        add(events, beam, 30, 50, [20], 2, 40 if beam == 3 else 15)
    add(events, 3, 32, 52, [24], WIDE, 12)

    # Beam 2: a head below trigger_threshold, a tail that crosses it and
    # triggers, and a weaker tail of that tail, suppressed
    add(events, 2, 40, 90, [28], 3, 8.5)
    add(events, 2, 41, 90, range(32), WIDE, 7.5)
    add(events, 2, 42, 91, [4], 3, 12)
    add(events, 2, 43, 91, range(32), WIDE, 7.5)
    add(events, 2, 44, 91, [2], 3, 11)
    return events


def main(outdir: str) -> int:
    os.makedirs(outdir, exist_ok=True)
    events = scenario()
    clustering = Clustering(NUM_BEAMS)
    coincidence = Coincidence(NUM_BEAMS, NUM_TRIALS, OUTPUT)
    stim = []
    for block in range(FIRST_BLOCK, LAST_BLOCK + 1):
        for beam in range(NUM_BEAMS):
            shape = (NUM_TRIALS, 32)
            result = BoxResult(np.zeros(shape, dtype=bool), np.zeros(shape, dtype=np.int64),
                               np.zeros(shape, dtype=np.int64), np.zeros(shape, dtype=np.int64))
            epoch = int(block == FIRST_BLOCK)
            stim.append(f"B {beam} {block} {epoch}")
            for trial, sample, width, level in sorted(events.get((beam, block), [])):
                result.snr_valid[trial, sample] = True
                result.width_index[trial, sample] = width
                result.snr[trial, sample] = level
                result.fraction[trial, sample] = FRACTION
                stim.append(f"E {trial} {sample} {width} {level} {FRACTION}")
            released = len(clustering.records[beam])
            clustering.marks[beam] = []
            clustering.block(beam, block, bool(epoch), result, DETECT)
            coincidence.beam_block(beam, block, clustering.records[beam][released:], clustering.marks[beam])
    coincidence.finish()

    with open(os.path.join(outdir, "stim.txt"), "w", encoding="ascii") as handle:
        handle.write("\n".join(stim) + "\nX\n")
    with open(os.path.join(outdir, "expect.txt"), "w", encoding="ascii") as handle:
        for beam, records in enumerate(coincidence.records):
            for record in records:
                handle.write(f"R {beam} {pmt_model.pack_record(record):064x}\n")
        for message in coincidence.messages:
            handle.write("M " + " ".join(f"{beat:016x}" for beat in message["beats"]) + "\n")
        values = coincidence.counter_values()
        for counter in FOLLOWED_COUNTERS:
            for beam in range(NUM_BEAMS):
                handle.write(f"C {counter} {beam} {values[(counter, beam)]}\n")
        handle.write("X\n")

    for beam, records in enumerate(coincidence.records):
        for record in records:
            print(f"beam {beam} peak {record['peak_seq']} end {record['end_seq']} trial {record['peak_trial']} "
                  f"snr {record['snr'] / 128:.2f} flags {record['flags']:#04x} count {record['coincidence_count']} "
                  f"chain {record['chain']}")
    print(f"{len(coincidence.messages)} messages, peaks {[m['beats'][0] >> 32 for m in coincidence.messages]}")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
