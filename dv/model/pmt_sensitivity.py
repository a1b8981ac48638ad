# =============================================================================
# pmt_sensitivity.py : injected pulses against the brute-force search
# =============================================================================
"""Sensitivity target: injected pulses, model records and brute-force S/N.

Usage: pmt_sensitivity.py [--pulses 200] [--seed 1] [--size reduced]

Pulses are spread over the beams and the trial range with widths 1 to 64,
20 blocks apart on each beam so that neither the search nor the running
statistics of one pulse reach the next.
Every pulse is searched by the floating-point brute force on the same 8-bit
data, and the model's records give the S/N the chip reports. The first
pulse follows a warm-up of noise blocks, so that the running statistics of
normalization and of the boxcars have settled. A pulse passes
when a record of its beam whose time span and trial range cover the pulse
reports at least 90 % of the brute-force S/N; the target is met when 90 % of
the pulses pass. Misses are printed. The exit status is 0 when the target is
met.
"""

import argparse
import json
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

import pmt_model  # noqa: E402
import pmt_pulses  # noqa: E402
from pmt_arith import serial  # noqa: E402


def found_snr(records, pulse, first_seq: int, trial_margin: int = 4, time_margin: int = 8):
    """Best record S/N of the pulse's beam that covers it, None when no record does."""
    best = None
    arrival = (first_seq + pulse.arrival) & 0xFFFFFFFF
    last = (arrival + pulse.width - 1) & 0xFFFFFFFF
    for record in records[pulse.beam]:
        if serial(record["start_seq"], last + time_margin) > 0:
            continue
        if serial(record["end_seq"], arrival - time_margin) < 0:
            continue
        if record["trial_first"] - trial_margin > pulse.trial or record["trial_last"] + trial_margin < pulse.trial:
            continue
        snr = record["snr"] - 0x10000 if record["snr"] & 0x8000 else record["snr"]
        if best is None or snr / 128.0 > best:
            best = snr / 128.0
    return best


def run(num_pulses: int, seed: int, size: str, folder: str, snr_range=(10.0, 25.0), spacing: int = 640,
        config=None, first_block: int = 32):
    beams = pmt_model.SIZES[size]["beams"]
    trials = pmt_model.SIZES[size]["trials"]
    per_beam = -(-num_pulses // beams)
    blocks = first_block + (per_beam * spacing) // 32 + 6
    case = dict(seed=seed, size=size, blocks=blocks,
                random_pulses=dict(count=num_pulses, first_block=first_block, spacing=spacing,
                                   snr=list(snr_range)), config=config or {})
    built = pmt_model.build_case(case, None, quiet=True)
    pulses = built["pulses"]
    references = []
    found = []
    for pulse in pulses:
        reference = pmt_pulses.brute_force(built["spectra"], built["noise"], built["band"], pulse, trials)
        references.append(reference[0])
        found.append(found_snr(built["records"], pulse, case.get("first_seq", 0)))
    passed, share, misses = pmt_pulses.sensitivity(pulses, references, found)
    print(f"{len(pulses)} pulses, {share * 100:.1f} % reach 90 % of the brute-force S/N "
          f"(target 90 %): {'met' if passed else 'missed'}")
    for pulse, reference, value in misses:
        value_text = "none" if value is None else f"{value:.2f}"
        print(f"  miss: beam {pulse.beam} trial {pulse.trial} width {pulse.width} arrival {pulse.arrival} "
              f"injected {pulse.snr:.1f} brute force {reference:.2f} model {value_text}")
    return passed, share, misses, references, found


def main(argv=None) -> int:
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--pulses", type=int, default=200)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--size", default="reduced", choices=sorted(pmt_model.SIZES))
    parser.add_argument("--config", default="{}", help="configuration overrides as JSON")
    parser.add_argument("--warm-up", type=int, default=32, help="noise blocks before the first pulse")
    args = parser.parse_args(argv)
    passed, *_ = run(args.pulses, args.seed, args.size, None, config=json.loads(args.config),
                     first_block=args.warm_up)
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
