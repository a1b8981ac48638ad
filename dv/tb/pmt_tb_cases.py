#!/usr/bin/env python3
# =============================================================================
# pmt_tb_cases.py : case files for the end-to-end tests
# =============================================================================
"""Writes the files of one end-to-end test case with the reference model.

    python3 dv/tb/pmt_tb_cases.py CASE.json FOLDER [--cut-frame K | --cut-frames K1,K2] [--no-coincidence]
        [--no-records]

Without --cut-frame this is the reference model's own case writer. With it,
the beat file still holds every frame, because the testbench sends frame K up
to a MAC reset, but records.txt is the model's answer for the stream without
frame K, which the MAC reset destroys, and triggers.txt and counters.txt
follow suit. --cut-frames K1,K2 leaves out several frames in the same way.
--no-coincidence writes the answer of the build without the coincidence
unit. --no-records fails unless the model gives no record and no trigger
message, for a stream that must pass without any.

A case may hold an "expect" entry that states what the test is about:
triggers (number of trigger messages), vetoed_beams (beams with a vetoed
record), unvetoed_beams (beams whose records are all not vetoed), dropped
(trigger messages dropped on the full queue), reorder (pmt_rob counters by
name and beam, such as "LATE[0]": 0), normalize (pmt_nrm counters, such as
"EPOCH_CLEAR[0]": 2) and written (ranges {beams, from, to} of spectra,
counted from first_seq and both ends included, whose slots must leave pmt_rob
with a buffer). Where the model's answer misses a statement, expectations.txt
names it and the testbench fails the test after comparing the design with
the model, so that the point of the test is never lost silently. The
counters that reorder and normalize name are compared with the design even
where the model counts nothing.

A "ring_watch" entry {pulse} names a pulse whose stage-2 sums are followed
through the subband ring. The slots and addresses of its samples are printed,
and ring_watch.txt lists them for the testbench (+ring_watch), which reports
the window bursts that read them and the bursts split at the ring wrap.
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
import pmt_model_rob  # noqa: E402
import pmt_tables  # noqa: E402


def records_without(case: dict, built: dict, folder: str, cut_frame: int):
    """Model records and model for the beat file's frames with one frame left out."""
    return records_without_frames(case, built, folder, [cut_frame])


def records_without_frames(case: dict, built: dict, folder: str, cut_frames):
    """Model records and model for the beat file's frames with the given frames left out."""
    config = built["config"]
    path = os.path.join(folder, "mac_beats.txt")
    frames = pmt_frames.read_beat_file(path)
    times = pmt_frames.read_beat_times(path, pmt_model.CORE_PER_MAC_CYCLE)
    for cut_frame in sorted(set(cut_frames), reverse=True):
        if not 0 <= cut_frame < len(frames):
            raise SystemExit(f"cut frame {cut_frame} outside the {len(frames)} frames of the case")
        del frames[cut_frame]
        del times[cut_frame]
    net = pmt_frames.Network(num_beams=config.beams, beam_vid=case.get("vid"))
    tables = pmt_tables.build_tables(config.f_low, config.f_high, config.channels, config.trials)
    first_seq = case.get("first_seq", 0) & 0xFFFFFFFF
    model = pmt_model.Model(config, net, tables["plan_words"], tables["delay_words"], first_seq)
    return model.run(frames, times), model


def check_expectations(case: dict, model, folder: str) -> None:
    expect = case.get("expect", {})
    records = model.host_records()
    messages = model.trigger_messages()
    vetoed = [beam for beam, beam_records in enumerate(records) if any(r["flags"] & 2 for r in beam_records)]
    clean = [beam for beam, beam_records in enumerate(records)
             if beam_records and not any(r["flags"] & 2 for r in beam_records)]
    dropped = sum(value for (counter, beam), value in model.coincidence.counts.items() if counter == 3)
    problems = []
    if "triggers" in expect and len(messages) != expect["triggers"]:
        problems.append(f"{len(messages)} trigger messages, the case expects {expect['triggers']}")
    if "vetoed_beams" in expect and vetoed != expect["vetoed_beams"]:
        problems.append(f"vetoed records in beams {vetoed}, the case expects {expect['vetoed_beams']}")
    if "unvetoed_beams" in expect and not set(expect["unvetoed_beams"]) <= set(clean):
        problems.append(f"beams with records and no veto {clean}, the case expects {expect['unvetoed_beams']}")
    if "dropped" in expect and dropped != expect["dropped"]:
        problems.append(f"{dropped} trigger messages dropped, the case expects {expect['dropped']}")
    reorder = model.reorder.counter_summary()
    for name, value in expect.get("reorder", {}).items():
        if reorder.get(name, 0) != value:
            problems.append(f"pmt_rob counter {name} is {reorder.get(name, 0)}, the case expects {value}")
    normalize = {f"{name}[{beam}]": value for (name, beam), value in model.normalize.counters.items()}
    for name, value in expect.get("normalize", {}).items():
        if normalize.get(name, 0) != value:
            problems.append(f"pmt_nrm counter {name} is {normalize.get(name, 0)}, the case expects {value}")
    first_seq = case.get("first_seq", 0)
    for span in expect.get("written", []):
        for beam in span["beams"]:
            missing = [spectrum for spectrum in range(span["from"], span["to"] + 1)
                       if (beam, (first_seq + spectrum) & 0xFFFFFFFF) not in model.buffered_slots]
            if missing:
                problems.append(f"beam {beam} leaves {len(missing)} of spectra {span['from']} to {span['to']} "
                                f"without a buffer, the first {missing[0]}")
    with open(os.path.join(folder, "expectations.txt"), "w") as handle:
        for problem in problems:
            print(f"case expectation missed: {problem}")
            handle.write(problem + "\n")


def ring_watch(case: dict, built: dict, folder: str) -> None:
    """Subband ring slots that stage 2 reads for one pulse, from the ring layout of pmt_mem."""
    config, model = built["config"], built["model"]
    pulse = case["pulses"][case["ring_watch"]["pulse"]]
    beam, trial, arrival = pulse["beam"], int(pulse["trial"]), pulse["arrival"]
    first_seq = case.get("first_seq", 0) & 0xFFFFFFFF
    first_block = first_seq >> 5
    ring = config.ring_blocks
    subbands = config.channels // 32
    delays = model.delays[1]
    group = trial // 8
    per_beam = subbands * 128 * ring * 64

    # The first grant after reset takes slot 0, and every block of the run is granted once
    if model.memory.grants[beam] != case.get("blocks", 24):
        raise SystemExit(f"beam {beam} has {model.memory.grants[beam]} stage-1 grants, so its slots are not "
                         "the block index modulo K")
    print(f"subband ring: K = {ring} slots of 64 bytes per series, {subbands} subbands x 128 coarse trials, "
          f"{per_beam} bytes per beam, beam {beam} at {config.subband_ring_base + beam * per_beam:#x}")
    sample = (first_seq + arrival) & 0xFFFFFFFF
    sum_block = sample >> 5
    wrap_block = ring * ((sum_block - first_block) // ring)
    print(f"block n of the run is in slot n mod {ring}, so the ring wraps from block {wrap_block - 1} "
          f"(slot {ring - 1}) to block {wrap_block} (slot 0)")
    lines = [f"ring {ring} {config.subband_ring_base:x}"]
    slots = []
    for subband in range(subbands - 1, -1, -1):
        coarse_sample = sample - int(delays.offset[trial, subband])
        block = coarse_sample >> 5
        slot = (block - first_block) % ring
        address = model.memory.series_address(beam, subband, int(delays.coarse[group, subband]), slot) \
            + 32 * (coarse_sample >> 4 & 1)
        slots.append(slot)
        print(f"pulse of beam {beam}, trial {trial}, stage-2 block {sum_block - first_block}: subband {subband} "
              f"coarse trial {int(delays.coarse[group, subband])} sample {coarse_sample - first_seq} "
              f"block {block - first_block} slot {slot} address {address:#x}")
        lines.append(f"series {beam} {subband} {int(delays.coarse[group, subband])} {slot} {address:x}")
    crossing = any(later < earlier for earlier, later in zip(slots, slots[1:]))
    print(f"the sweep reads slots {' '.join(map(str, slots))}: "
          f"{'it crosses the ring wrap' if crossing else 'it does not cross the ring wrap'}")
    if not crossing:
        raise SystemExit("the watched pulse does not cross the subband ring wrap")
    found = [record for record in built["records"][beam] if record["peak_trial"] == trial
             and record["start_seq"] <= sample <= record["end_seq"]]
    if not found:
        raise SystemExit(f"the model gives no record of beam {beam} at trial {trial} over sample {arrival}")
    with open(os.path.join(folder, "ring_watch.txt"), "w") as handle:
        handle.write("".join(line + "\n" for line in lines))


def add_named_counters(case: dict, folder: str) -> None:
    """counters.txt with the counters of the case's expect entry added, at 0 where the model has none."""
    expect = case.get("expect", {})
    names = [(pmt_model.UNIT_ROB, name) for name in expect.get("reorder", {})]
    names += [(pmt_model.UNIT_NRM, name) for name in expect.get("normalize", {})]
    if not names:
        return
    ids = {pmt_model.UNIT_ROB: {name: counter for counter, name in pmt_model_rob.COUNTER_NAMES.items()},
           pmt_model.UNIT_NRM: pmt_model.NORMALIZE_IDS}
    path = os.path.join(folder, "counters.txt")
    with open(path) as handle:
        values = {tuple(map(int, line.split()[:3])): int(line.split()[3]) for line in handle if line.strip()}
    for unit, name in names:
        counter, beam = name.rstrip("]").split("[")
        values.setdefault((unit, ids[unit][counter], int(beam)), 0)
    with open(path, "w") as handle:
        for (unit, counter, beam), value in sorted(values.items()):
            handle.write(f"{unit} {counter} {beam} {value}\n")


def write_counters(folder: str, model) -> None:
    with open(os.path.join(folder, "counters.txt"), "w") as handle:
        for (unit, counter, beam), value in sorted(model.counter_values().items()):
            handle.write(f"{unit} {counter} {beam} {value}\n")


def main(argv=None) -> int:
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("case", help="test case description (JSON)")
    parser.add_argument("folder", help="output folder")
    parser.add_argument("--cut-frame", type=int, help="frame cut by a MAC reset, from 0")
    parser.add_argument("--cut-frames", help="frames cut by MAC resets, from 0, separated by commas")
    parser.add_argument("--no-records", action="store_true",
                        help="fail unless the model gives no record and no trigger message")
    parser.add_argument("--no-coincidence", action="store_true", help="build without the coincidence unit")
    parser.add_argument("--mac-at-core-rate", action="store_true",
                        help="MAC clock on the core clock's edges (+mac_at_core_rate)")
    args = parser.parse_args(argv)

    if args.mac_at_core_rate:
        pmt_model.CORE_PER_MAC_CYCLE = 1.0

    with open(args.case) as handle:
        case = json.load(handle)
    if args.no_coincidence:
        case.setdefault("config", {})["coincidence_built"] = False
    built = pmt_model.build_case(case, args.folder)
    if "ring_watch" in case:
        ring_watch(case, built, args.folder)
    if args.no_records and (any(built["records"]) or built["model"].trigger_messages()):
        raise SystemExit("the case gives records or trigger messages, but it must give none")
    cuts = [args.cut_frame] if args.cut_frame is not None else []
    cuts += [int(frame) for frame in args.cut_frames.split(",")] if args.cut_frames else []
    if not cuts:
        check_expectations(case, built["model"], args.folder)
        add_named_counters(case, args.folder)
        return 0

    records, model = records_without_frames(case, built, args.folder, cuts)
    check_expectations(case, model, args.folder)
    write_counters(args.folder, model)
    pmt_model.write_triggers(args.folder, model)
    with open(os.path.join(args.folder, "records.txt"), "w") as handle:
        for beam_records in records:
            for record in beam_records:
                handle.write(f"{pmt_model.pack_record(record):064x}\n")
    full = built["summary"]["records_per_beam"]
    cut = [len(beam_records) for beam_records in records]
    print(f"frames {', '.join(map(str, cuts))} left out: records per beam {cut} (all frames {full})")
    return 0


if __name__ == "__main__":
    sys.exit(main())
