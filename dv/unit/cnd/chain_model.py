#!/usr/bin/env python3
# =============================================================================
# chain_model.py : vectors for boxcars and clustering run back to back
# =============================================================================
"""Feeds fine samples through the boxcar model and its results through the
clustering model, and writes the fine samples as stimulus and the records,
offers, marks and block ends as expected outputs.

Usage: chain_model.py OUTDIR
"""

import os
import random
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "box"))
sys.path.insert(0, HERE)

import box_model  # noqa: E402
import cnd_model  # noqa: E402


def main(outdir):
    rng = random.Random(11)
    box_bank = box_model.Bank(shift=2, trial_gap=3, time_gap=2)
    banks = [box_bank, box_bank]
    boxes = box_model.BoxModel(banks)
    clusters = cnd_model.CndModel([cnd_model.Bank(trial_gap=3, time_gap=2)] * 2)
    series = box_model.Series(rng)

    # Dispersed-looking pulses: bright at one trial, fainter on its neighbours
    for beam, seq, trial, width, amplitude in ((0, 41 * 32 + 7, 30, 4, 2500),
                                               (1, 42 * 32 + 30, 90, 16, 1200),
                                               (2, 43 * 32 + 1, 5, 1, 900),
                                               (0, 43 * 32 + 12, 31, 2, 4000)):
        series.pulses.append((beam, seq, trial, width, amplitude))

    stim = []
    for block in range(40, 45):
        for beam in range(3):
            data = series.block(beam, block, flag_rate=0.02, invalid_rate=0.0, big_rate=0.0)
            for trial in range(box_model.NUM_TRIALS):
                for s in range(box_model.BLOCK):
                    total, count, invalid = data[trial][s]
                    stim.append("S %d %d 0 %d %d %d %d %d %d %d %d" % (
                        beam, block, int(block == 40), trial, s, total & 0x7FFF, count, invalid,
                        int(trial == 0 and s == 0),
                        int(trial == box_model.NUM_TRIALS - 1 and s == box_model.BLOCK - 1)))
            results = boxes.block(beam, block, 0, int(block == 40), data)
            clusters.beam_block(beam, block, 0, int(block == 40),
                                [(r[2], r[3], r[5], r[6], r[4], r[7]) for r in results])

    with open(outdir + "/cfg.txt", "w", encoding="ascii") as handle:
        for bank in banks:
            handle.write(bank.line() + "\n")
    with open(outdir + "/stim.txt", "w", encoding="ascii") as handle:
        handle.write("\n".join(stim) + "\nX\n")
    with open(outdir + "/expect.txt", "w", encoding="ascii") as handle:
        for r in clusters.records:
            handle.write("R " + " ".join(str(v) for v in r) + "\n")
        for o in clusters.offers:
            handle.write("O " + " ".join(str(v) for v in o) + "\n")
        for m in clusters.marks:
            handle.write("M " + " ".join(str(v) for v in m) + "\n")
        for d in clusters.done:
            handle.write("K %d %d\n" % d)
        handle.write("X\n")


if __name__ == "__main__":
    main(sys.argv[1])
