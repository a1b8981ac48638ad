#!/usr/bin/env python3
# =============================================================================
# pmt_robustness.py : packet loss against loss-free runs of the model
# =============================================================================
"""Robustness target: candidates that packet loss adds to Gaussian noise.

Usage: pmt_robustness.py [--seeds 20] [--jobs 8] [--size reduced]
                         [--blocks 64] [--loss 0.01] [--bursts 3]
                         [--config JSON] [--json FILE]
                         [--write-case FILE [--frame-gap N]]

Every seed runs the model three times on the same noise (every beam, no
pulse): loss-free, with random packet loss on every beam plus loss bursts of
1 to 64 spectra on random beams, and with bursts alone on beams 0 and 1. A
record of the lossy run is extra when no loss-free record of its beam lies
within the clustering gaps of it in time and trial. Only records at or above
7 sigma count. The target is met when the extra records of all seeds are at
most two and, in the third run, the records of the beams that lost nothing
are bit-identical to the loss-free ones in every field that the beam decides
alone. The coincidence count and the vetoed, triggered and unknown-count
flags are left out, because the map counts every beam's events. The exit status is 0 when it is met.
"""

import argparse
import json
import multiprocessing
import os
import sys
import time

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

import pmt_model  # noqa: E402
from pmt_arith import serial  # noqa: E402
from pmt_model_coi import FLAG_COUNT_UNKNOWN, FLAG_TRIGGERED, FLAG_VETOED  # noqa: E402

SEVEN_SIGMA = 7 * 128
MAX_BURST = 64

# Veto, trigger and unknown count follow the coincidence map, which every
# beam's events enter
CROSS_BEAM_FLAGS = FLAG_VETOED | FLAG_TRIGGERED | FLAG_COUNT_UNKNOWN


def snr_of(record):
    return record["snr"] - 0x10000 if record["snr"] & 0x8000 else record["snr"]


def own_fields(record):
    """The packed record without the fields that other beams' events decide."""
    return pmt_model.pack_record(dict(record, coincidence_count=0, flags=record["flags"] & ~CROSS_BEAM_FLAGS))


def near(a, b, time_gap, trial_gap):
    """Two records of one beam within the clustering gaps of each other."""
    return (serial(a["end_seq"], (b["start_seq"] - time_gap) & 0xFFFFFFFF) >= 0
            and serial((a["start_seq"] - time_gap) & 0xFFFFFFFF, b["end_seq"]) <= 0
            and a["trial_first"] - trial_gap <= b["trial_last"]
            and a["trial_last"] + trial_gap >= b["trial_first"])


def bursts_for(rng, count, blocks, beams, allowed):
    """Loss bursts of 1 to 64 spectra away from the first and last blocks."""
    bursts = []
    for _ in range(count):
        length = int(rng.integers(1, MAX_BURST + 1))
        first = int(rng.integers(32 * 4, 32 * (blocks - 4) - length))
        chosen = [beam for beam in allowed if rng.random() < 0.5] or [int(rng.choice(allowed))]
        bursts.append(dict(first=first, length=length, beams=chosen))
    return bursts


def seed_cases(job):
    """The loss-free, lossy and bursts-only cases of one seed."""
    seed, size, blocks, loss, count, config = (job["seed"], job["size"], job["blocks"], job["loss"],
                                               job["bursts"], job["config"])
    beams = pmt_model.SIZES[size]["beams"]
    rng = np.random.default_rng(seed + 104729)
    lossy_bursts = bursts_for(rng, count, blocks, beams, list(range(beams)))
    partial_bursts = bursts_for(rng, count, blocks, beams, [0, 1])
    base = dict(seed=seed, size=size, blocks=blocks, config=config)
    return (dict(base), dict(base, loss=dict(probability=loss, bursts=lossy_bursts)),
            dict(base, loss=dict(bursts=partial_bursts)))


def run_seed(job):
    started = time.time()
    beams = pmt_model.SIZES[job["size"]]["beams"]
    clean_case, lossy_case, partial_case = seed_cases(job)
    lossy_bursts = lossy_case["loss"]["bursts"]
    partial_bursts = partial_case["loss"]["bursts"]
    clean = pmt_model.build_case(clean_case, None, quiet=True)
    lossy = pmt_model.build_case(lossy_case, None, quiet=True)
    partial = pmt_model.build_case(partial_case, None, quiet=True)
    settings = clean["config"].detect
    time_gap, trial_gap = settings.cluster_time_gap, settings.cluster_trial_gap

    extra = []
    for beam in range(beams):
        reference = [r for r in clean["records"][beam] if snr_of(r) >= SEVEN_SIGMA]
        for record in lossy["records"][beam]:
            if snr_of(record) < SEVEN_SIGMA:
                continue
            if not any(near(record, other, time_gap, trial_gap) for other in reference):
                extra.append(dict(beam=beam, peak_seq=record["peak_seq"], peak_trial=record["peak_trial"],
                                  width=1 << record["width_index"], snr=snr_of(record) / 128.0,
                                  min_valid_fraction=record["min_valid_fraction"]))
    untouched = [beam for beam in range(beams) if beam not in (0, 1)]
    differing = [beam for beam in untouched if [own_fields(r) for r in partial["records"][beam]]
                 != [own_fields(r) for r in clean["records"][beam]]]
    lost = lossy["model"].counter_values()
    flagged = sum(value for (unit, counter, _), value in lost.items() if unit == 2 and counter == 8)
    return dict(seed=job["seed"], clean=[len(r) for r in clean["records"]], lossy=[len(r) for r in lossy["records"]],
                partial=[len(r) for r in partial["records"]], extra=extra, identical=not differing,
                differing=differing,
                bursts=lossy_bursts, partial_bursts=partial_bursts, flagged_slots=flagged,
                seconds=time.time() - started)


def main(argv=None) -> int:
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--seeds", type=int, default=20)
    parser.add_argument("--first-seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=8)
    parser.add_argument("--size", default="reduced", choices=sorted(pmt_model.SIZES))
    parser.add_argument("--blocks", type=int, default=64)
    parser.add_argument("--loss", type=float, default=0.01)
    parser.add_argument("--bursts", type=int, default=3, help="loss bursts per run")
    parser.add_argument("--config", default="{}", help="bank 1 setting overrides as JSON")
    parser.add_argument("--json", help="write every seed result to this file")
    parser.add_argument("--write-case", metavar="FILE",
                        help="write the lossy case of the first seed as a test case and run nothing")
    parser.add_argument("--frame-gap", type=int, help="idle MAC cycles between frames in the written case")
    args = parser.parse_args(argv)

    jobs = [dict(seed=args.first_seed + n, size=args.size, blocks=args.blocks, loss=args.loss,
                 bursts=args.bursts, config=json.loads(args.config)) for n in range(args.seeds)]
    if args.write_case:
        case = seed_cases(jobs[0])[1]
        if args.frame_gap is not None:
            case["frame_gap"] = args.frame_gap
        with open(args.write_case, "w") as handle:
            json.dump(case, handle, indent=1)
        return 0
    started = time.time()
    with multiprocessing.get_context("fork").Pool(min(args.jobs, len(jobs))) as pool:
        results = pool.map(run_seed, jobs, chunksize=1)

    print(f"size {args.size}, {args.blocks} blocks per run, random loss {args.loss * 100:.1f} %, "
          f"{args.bursts} bursts of 1 to {MAX_BURST} spectra, settings {args.config}")
    total = 0
    for result in results:
        total += len(result["extra"])
        print(f"  seed {result['seed']}: records clean {result['clean']} lossy {result['lossy']} "
              f"bursts only {result['partial']}, flagged slots {result['flagged_slots']}, "
              f"extra {len(result['extra'])}, untouched beams identical "
              f"{'yes' if result['identical'] else 'NO, beams ' + str(result['differing'])}")
        for extra in result["extra"]:
            print(f"    extra: beam {extra['beam']} peak {extra['peak_seq']} trial {extra['peak_trial']} "
                  f"width {extra['width']} S/N {extra['snr']:.2f} min valid fraction "
                  f"{extra['min_valid_fraction']}")
    identical = all(result["identical"] for result in results)
    passed = total <= 2 and identical
    print(f"{len(results)} seeds: {total} extra candidates above 7 sigma (target at most 2), untouched beams "
          f"{'bit-identical' if identical else 'DIFFER'}: {'met' if passed else 'missed'}")
    print(f"wall time {time.time() - started:.0f} s")
    if args.json:
        with open(args.json, "w") as handle:
            json.dump(results, handle, indent=1, default=int)
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
