#!/usr/bin/env python3
# =============================================================================
# pmt_tb_cases.py : case files for the end-to-end tests
# =============================================================================
"""Writes the files of one end-to-end test case with the reference model.

    python3 dv/tb/pmt_tb_cases.py CASE.json FOLDER [--cut-frame K]

Without --cut-frame this is the reference model's own case writer. With it,
the beat file still holds every frame, because the testbench sends frame K up
to a MAC reset, but records.txt is the model's answer for the stream without
frame K, which the MAC reset destroys, and counters.txt follows suit.
"""

import argparse
import json
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
MODEL = os.path.join(HERE, "..", "model")
sys.path.insert(0, MODEL)
sys.path.insert(0, os.path.join(HERE, "..", "gen"))

import pmt_frames  # noqa: E402
import pmt_model  # noqa: E402
import pmt_tables  # noqa: E402


def records_without(case: dict, built: dict, folder: str, cut_frame: int):
    """Model records and model for the beat file's frames with one frame left out."""
    config = built["config"]
    path = os.path.join(folder, "mac_beats.txt")
    frames = pmt_frames.read_beat_file(path)
    times = pmt_frames.read_beat_times(path, pmt_model.CORE_PER_MAC_CYCLE)
    if not 0 <= cut_frame < len(frames):
        raise SystemExit(f"cut frame {cut_frame} outside the {len(frames)} frames of the case")
    del frames[cut_frame]
    del times[cut_frame]
    net = pmt_frames.Network(num_beams=config.beams, beam_vid=case.get("vid"))
    tables = pmt_tables.build_tables(config.f_low, config.f_high, config.channels, config.trials)
    first_seq = case.get("first_seq", 0) & 0xFFFFFFFF
    model = pmt_model.Model(config, net, tables["plan_words"], tables["delay_words"], first_seq)
    return model.run(frames, times), model


def write_counters(folder: str, model) -> None:
    with open(os.path.join(folder, "counters.txt"), "w") as handle:
        for (unit, counter, beam), value in sorted(model.counter_values().items()):
            handle.write(f"{unit} {counter} {beam} {value}\n")


def main(argv=None) -> int:
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("case", help="test case description (JSON)")
    parser.add_argument("folder", help="output folder")
    parser.add_argument("--cut-frame", type=int, help="frame cut by a MAC reset, from 0")
    args = parser.parse_args(argv)

    with open(args.case) as handle:
        case = json.load(handle)
    built = pmt_model.build_case(case, args.folder)
    if args.cut_frame is None:
        return 0

    records, model = records_without(case, built, args.folder, args.cut_frame)
    write_counters(args.folder, model)
    with open(os.path.join(args.folder, "records.txt"), "w") as handle:
        for beam_records in records:
            for record in beam_records:
                handle.write(f"{pmt_model.pack_record(record):064x}\n")
    full = built["summary"]["records_per_beam"]
    cut = [len(beam_records) for beam_records in records]
    print(f"frame {args.cut_frame} left out: records per beam {cut} (all frames {full})")
    return 0


if __name__ == "__main__":
    sys.exit(main())
