#!/usr/bin/env python3
# =============================================================================
# chain_vectors.py : trigger-rule vectors for clustering and coincidence
# =============================================================================
"""Writes box results for pmt_cnd and the pmt_coi outputs that the reference
model expects for them.

Usage: chain_vectors.py OUTDIR [--errors]

With --errors the run goes on to the double-bit errors of blocks 50 to 61.

Every beam gets every block from FIRST_BLOCK to LAST_BLOCK. The events of a
beam-block are listed after its B line, and the testbench sends every other
result of the block with snr_valid clear.

stim.txt       B beam block epoch_start, then E trial sample width snr fraction;
               I ram word: a double-bit error placed in a word of pmt_coi (map,
               chain or record, the record queue word written last) once the
               beam-blocks before it are done
expect.txt     R beam record (64 hex digits), M beat0 beat1 beat2 beat3 (16 hex
               digits each), C id beam value, L code beam info (hex), D log
               entries dropped, U double-bit errors reported on the scrub port
"""

import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))

import pmt_model  # noqa: E402
from pmt_model_coi import CHAIN_ENTRIES, FOLLOWED_COUNTERS, Coincidence, CoincidenceSettings  # noqa: E402
from pmt_model_detect import BoxResult, Clustering, DetectSettings  # noqa: E402

NUM_BEAMS = 4
NUM_TRIALS = 128
FIRST_BLOCK = 10
FAULT_BLOCK = 50
LAST_BLOCK = 61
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


def scenario(errors: bool):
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
    if not errors:
        return events

    # Double-bit errors: beam 1's cell before its marks (block 50), beam 2's
    # cell while its record waits (block 52), beam 2's record in the record
    # queue behind 26 records of beams 0 and 1 (block 55), and the cell and
    # chain entry of beam 0's continuation (block 59)
    add(events, 1, 50, 20, [10], 1, 15)
    add(events, 2, 52, 30, [5], 1, 15)
    add(events, 2, 55, 40, [8], 1, 15)
    for beam in (0, 1):
        for trial in range(0, NUM_TRIALS, 10):
            add(events, beam, 55, trial, [20], 1, 8)
    add(events, 0, 57, 60, [20], 1, 15)
    add(events, 0, 58, 60, range(32), WIDE, 9)
    add(events, 0, 59, 61, [2], WIDE, 12)
    return events


def faults(coincidence: Coincidence, heads: dict):
    """Errors placed before the beam-block (beam, block), as stimulus lines and in the model."""
    return {
        (0, 50): [("map", coincidence.address(50 * 32 + 10, 20))],
        (3, 53): [("map", coincidence.address(52 * 32 + 5, 30))],
        (3, 56): [("record", 0)],
        (3, 60): [("map", coincidence.address(59 * 32 + 2, 61)), ("chain", heads[(0, 57)] % CHAIN_ENTRIES)],
    }


def place(coincidence: Coincidence, ram: str, word: int, beam_block: tuple):
    if ram == "map":
        coincidence.corrupt.add(word)
    elif ram == "chain":
        coincidence.chain_faults.add((0, word))
    else:
        coincidence.lost_records.add((2, beam_block[1]))


def main(outdir: str, errors: bool) -> int:
    os.makedirs(outdir, exist_ok=True)
    events = scenario(errors)
    last_block = LAST_BLOCK if errors else FAULT_BLOCK - 1
    clustering = Clustering(NUM_BEAMS)
    coincidence = Coincidence(NUM_BEAMS, NUM_TRIALS, OUTPUT)
    stim = []
    placed = {}
    if errors:
        placed = {key: value for key, value in faults(coincidence, {(0, 57): 0}).items() if key != (3, 60)}
    for block in range(FIRST_BLOCK, last_block + 1):
        for beam in range(NUM_BEAMS):
            shape = (NUM_TRIALS, 32)
            result = BoxResult(np.zeros(shape, dtype=bool), np.zeros(shape, dtype=np.int64),
                               np.zeros(shape, dtype=np.int64), np.zeros(shape, dtype=np.int64))
            epoch = int(block == FIRST_BLOCK)
            if errors and (beam, block) == (3, 60):
                heads = {(0, 57): next(record["record_sequence"] for record in clustering.records[0]
                                       if record["peak_seq"] >> 5 == 57)}
                placed[(3, 60)] = faults(coincidence, heads)[(3, 60)]
            for ram, word in placed.get((beam, block), []):
                place(coincidence, ram, word, (beam, block))
                stim.append(f"I {ram} {word}")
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
        for code, beam, info in coincidence.log:
            handle.write(f"L {code} {beam} {info:08x}\n")
        handle.write(f"D {coincidence.log_dropped}\nU {coincidence.reports}\nX\n")

    for beam, records in enumerate(coincidence.records):
        for record in records:
            print(f"beam {beam} peak {record['peak_seq']} end {record['end_seq']} trial {record['peak_trial']} "
                  f"snr {record['snr'] / 128:.2f} flags {record['flags']:#04x} count {record['coincidence_count']} "
                  f"chain {record['chain']}")
    print(f"{len(coincidence.messages)} messages, peaks {[m['beats'][0] >> 32 for m in coincidence.messages]}")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1], "--errors" in sys.argv[2:]))
