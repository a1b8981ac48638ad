# =============================================================================
# pmt_model.py : transaction-level model, packets to candidate records
# =============================================================================
"""Transaction-level reference model of the search engine.

Run as a program, it turns a test case description into the files that the
end-to-end testbench replays and compares::

    python3 dv/model/pmt_model.py CASE.json OUTPUT_FOLDER [--size reduced]

The model follows the unit parts of the Interface and Datapath
Specifications: admission (pmt_model_ing), the reorder window
(pmt_model_rob), normalization (pmt_model_nrm), the input and subband rings
with their epochs and both dedispersion stages (pmt_model_dd), boxcars,
S/N and clustering (pmt_model_detect), and the coincidence veto with its
trigger messages (pmt_model_coi). Records leave in the order the host
ring receives them per beam, with no drops, so a case must keep the ring
large enough, or switch it off (host_ring_entries 0), in which case every
record is dropped and counted. pmt_coi holds its records until pmt_dma has
room for them, so with the ring on neither a full ring nor a full record
FIFO drops a record. Timing-dependent behaviour is modelled only
where the case pins it down: DRAM error responses and timeouts
(pmt_model_mem), double-bit errors in single words (pmt_model_ecc and the
reorder and clustering faults here), the lost-beam timeout and pool overruns.
Host ring backpressure that fills the ring is left to the testbench. Bank 1
holds the tables and settings of the case and is committed for the first
block with a new epoch; bank 0 keeps its reset values and no tables.

Test case description (JSON)
----------------------------
Every key is optional. Sequence numbers count spectra from first_seq.

================  =============================================================
Key               Meaning
================  =============================================================
seed              random seed of noise, pulses and channel effects (1)
size              reduced, throughput or full (reduced)
blocks            blocks of 32 spectra sent on every beam (24)
first_seq         sequence number of the first spectrum (0)
pulses            list of {beam, trial, width, arrival, snr}; arrival is the
                  spectrum index (from first_seq) of the leading edge at the
                  bottom of the band
random_pulses     {count, snr: [low, high], first_block, spacing}
loss              {probability, bursts: [{first, length, beams}]}; first is a
                  spectrum index, beams a list (all when absent)
seq_shift         list of {from, by, beams, length}: the sequence numbers of
                  the given beams (all when absent) from spectrum index from,
                  for length spectra (to the end when absent), are moved by
                  by, as in a stream jump or a beam running ahead
reorder           {probability, distance} in packets
duplicate         {probability, distance} in packets
faults            {probability, kinds: [...]}; kinds as pmt_frames.FAULTS
vid               list per beam of a VID (null = untagged)
frame_gap         idle mac_clk cycles between frames (3)
f_low, f_high     band edges in MHz (1200, 1500)
config            overrides of Config fields by name (max_jump, resync_beams,
                  beam_timeout, ring geometry, coincidence_built,
                  trigger_stalled), of the bank 1 search settings
                  (mean_shift, clip_level, candidate_threshold, ...) or of
                  the coincidence settings (veto_beams, decide_deadline,
                  trigger_holdoff, time_shift, trial_shift)
trace             true to write trace.txt
dram_faults       DRAM error responses, list as in pmt_model_mem
commit            {block, new_epoch, f_low, f_high, config, written, poll}:
                  bank 0 settings and tables (band f_low..f_high) committed
                  from block (counted from the first block) by writes made
                  while the stream is held before spectrum written (32 x
                  (block - 2) when absent), which may lie after the block.
                  With poll, START is written once the stream runs again,
                  before the block, and the testbench reads the commit state
                  until the flip (commit_poll)
ecc               list of {block, rams, bits, scrub_interval, scrub_cycles}:
                  errors written into the RAMs (ECC_RAMS) while the stream
                  is held before block, into every word or, for the RAMs of
                  WORD_RAMS, into the words that ecc_event names
watch             list of {ram, beam, seq, word}: a double-bit error written
                  into the pool word or the queue entry of one slot as it
                  passes (watch_event)
pool_timing       true to report packets whose overrun depends on how fast
                  pmt_nrm returns buffers; such a case fails to build
stall             {from, to, percent}: the stream is held before block from,
                  the LPDDR5 model stalls every channel until the stream is
                  held again before block to, and then stalls percent % of
                  cycles (20); reorder buffers that leave the window in
                  between stay in the data queue
descriptor_errors list of {block}: a double-bit error in the beam-block
                  queue descriptor of beam 2 for that block (reduced size)
coincidence_errors
                  list of {ram, beam, block}: a double-bit error in the
                  coincidence map (ram map_mark or map_read), in the map
                  and the chain table (map_chain) or in the record queue
                  (record_queue) that hits the record of the beam with its
                  peak in the block (coincidence_event)
ring_drops        true when the host ring is expected to overflow: pmt_dma's
                  counters are left to the testbench
ecc_words         list of {block, faults}: double-bit errors in single words,
                  written while the stream is held before block, faults as in
                  pmt_model_ecc
window_fault      {beam, block, group, subband}: a window-cache word of that
                  group corrupted between its write and its summation
tile_fault        {beam, block, tile}: a tile-buffer word of that tile
                  corrupted between its write and the FDMT
held_faults       {block, strays, spectrum_buffer}: faults placed while the
                  stream is held and the pipeline drained before block.
                  strays lists [channel, id] pairs, each a response beat (R
                  or B) that the LPDDR5 model sends for an ID with nothing
                  outstanding. spectrum_buffer {beam, beat} corrupts that
                  spectrum-buffer word of the beam's first spectrum of the
                  block between its write and its read
host_write_errors list of {beam, record, resp}: the host port answers the
                  write of the beam's record (counted from 0 in the ring's
                  order) with resp (SLVERR or DECERR)
frame_faults      list of {beam, seq, kind}: one packet sent with a fault of
                  pmt_frames.FAULTS
source_moves      list of {beam, seq, source_mac}: one packet sent from
                  another source MAC, which an extra binding entry admits
log_ingest        true to hold the error-log entries of pmt_ing to the model
log_overflow      the value LOG_OVERFLOW must read at the end
table_errors      {plan, delay}: the bank 1 load of each table named true
                  takes a word outside its map and fails at the seal
ring_config_errors
                  list of [K, D]: illegal ring geometries written before the
                  configuration, which restores the legal one. A K outside 2
                  to SUBBAND_RING_BLOCKS given in config instead stays for
                  the whole run
commit.rejects    true to place rejected register writes and a rejected
                  commit around the writes of the mid-run commit
pause             {before, cycles}: the stream is held before spectrum
                  before for cycles core cycles, as a silence of every beam.
                  Such a case fails to build when a beam timeout falls within
                  the model's margin of a packet that depends on it
recommit          {block, stop_block, stop_spectrum, crossing, bound,
                  new_epoch, config}: after the commit, the stream stops at
                  spectrum stop_spectrum of stop_block, STATUS.BANK_BUSY must
                  clear within bound cycles, and bank 1 is loaded again with
                  the settings of config and committed from block. crossing
                  (0) counts the earlier times the stream has reached that
                  spectrum, for a stream that jumps back
================  =============================================================

Output folder
-------------
``mac_beats.txt``
    MAC stream beats, format in pmt_frames.
``registers.txt``
    Register writes applied in order after both resets end and before the
    first beat: one per line, ``<address> <data>``, 4 and 8 lower-case hex
    digits (``0040 0000001f``). Byte address on the AXI4-Lite port, WSTRB all
    ones. No comments or blank lines. Every write expects OKAY. The table
    window writes are rejected while pmt_sb1 and pmt_sb2 clear their RAMs
    after a core reset (2 x PLAN_DEPTH cycles, 6,144 at the reduced size), so
    the first write must wait that long after reset ends.
``records.txt``
    The expected candidate records as the host ring holds them, one per line,
    64 lower-case hex digits: the 256-bit record value of the record format
    with byte 0 in bits 7:0, so that byte 0 is the last two digits and
    ``$fscanf(fd, "%h\\n", record)`` reads it into a ``pmt_pkg::record_t``.
    Records are grouped by beam (beam 0 first), and within a beam they are in
    the order the chip writes them. No comments or blank lines.
``triggers.txt``
    The expected trigger messages in the order they are queued, one per
    line: beam, exact (1 when the message sequence number is fixed, 0 when
    messages of other beams in the same block may take their numbers in
    another order), message sequence number in decimal, then the four beats
    as 16 lower-case hex digits each. With trigger_stalled the trigger
    stream is held off for the whole run, so the first four messages are
    queued and the rest dropped.
``counters.txt``
    Counter values the model expects once every released spectrum has been
    processed, one per line, ``<unit> <id> <beam> <value>`` in decimal, for
    COUNTER_INDEX (unit and id as in the register map and the unit parts).
    Only counters the model follows are listed, and a counter that is not
    listed is expected to read 0 only where the case is loss- and fault-free.
``actions.txt``
    Only for cases with a mid-run commit or RAM errors: testbench steps, one
    per line (hold FRAME, drain BLOCKS, commit_wait, write ADDRESS DATA,
    inject RAM BITS [WORD], wait CYCLES, resume, commit_poll CONTROL FIRST
    PASSED BOUND), described in the testbench.
``window_fault.txt``, ``tile_fault.txt``
    Only for cases with a live fault: the request to follow and the word to
    corrupt, read by the testbench (+window_fault, +tile_fault).
``host_faults.txt``
    Only for cases with host_write_errors: beam, record_sequence and response
    of each record whose write the testbench's host port fails (+host_faults).
``log_overflow.txt``
    Only for cases with coincidence_errors: the value LOG_OVERFLOW must read
    at the end, the pmt_coi log entries that are never offered to the log.
``trace.txt``
    With --trace only: one line per beam-block in processing order with
    checksums of the coarse and fine sums, the box results and the boxcar
    statistics, to find the first beam-block where a design departs.
``summary.json``
    Resolved case, records per beam, counter values the model expects and the
    number of beats.
"""

import argparse
import copy
import dataclasses
import json
import os
import random
import sys
from typing import Dict, List, Optional

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, "..", "gen"))

import pmt_arith  # noqa: E402
import pmt_frames  # noqa: E402
import pmt_pulses  # noqa: E402
import pmt_registers  # noqa: E402
import pmt_tables  # noqa: E402
from pmt_model_dd import Stage1, Stage2, load_delays, load_plan  # noqa: E402
from pmt_model_coi import (BLOCK_MASK, CHAIN_ENTRIES, FLAG_CONTINUATION, RECORDS_LOST, Coincidence,  # noqa: E402
                           CoincidenceSettings)
from pmt_model_detect import OPEN_CLUSTERS, Boxcar, Clustering, DetectSettings  # noqa: E402
from pmt_model_ecc import WordFaults  # noqa: E402
from pmt_model_ing import Binding, Ingest  # noqa: E402
from pmt_model_mem import INVALID_UNIT_CODE, INVALID_UNITS, RESPONSES, SB1_OVERRUNS, LogEntry, Memory  # noqa: E402
from pmt_model_nrm import NormalizeSettings, Normalize  # noqa: E402
from pmt_model_rob import POOL_PER_BEAM, Reorder  # noqa: E402

# ------------------------------------------------------------------------------
# Sizes and configuration
# ------------------------------------------------------------------------------
SIZES = {
    "reduced": dict(beams=4, channels=256, trials=128, ring_blocks=16, ring_blocks_limit=16, max_delay_blocks=8,
                    subband_ring_base=0x40000),
    "throughput": dict(beams=4, channels=1024, trials=1024, ring_blocks=72, ring_blocks_limit=72,
                       max_delay_blocks=64, subband_ring_base=0x100000),
    "full": dict(beams=32, channels=1024, trials=1024, ring_blocks=72, ring_blocks_limit=72, max_delay_blocks=64,
                 subband_ring_base=0x800000),
}


@dataclasses.dataclass
class Config:
    beams: int = 4
    channels: int = 256
    trials: int = 128
    f_low: float = 1200.0
    f_high: float = 1500.0
    max_jump: int = 128
    beam_timeout: int = 0
    resync_beams: int = 2
    input_ring_base: int = 0x0000000000
    subband_ring_base: int = 0x0000040000
    ring_blocks: int = 16
    # SUBBAND_RING_BLOCKS of the build, the largest legal K
    ring_blocks_limit: int = 16
    max_delay_blocks: int = 8
    # Maximum delay written after the delay table is loaded, 0 for none
    max_delay_after_load: int = 0
    response_timeout: int = 0x4000
    host_ring_base: int = 0x0000000100000000
    host_ring_entries: int = 4096
    zero_dm_built: bool = True
    coincidence_built: bool = True
    trigger_stalled: bool = False
    normalize: NormalizeSettings = dataclasses.field(default_factory=NormalizeSettings)
    detect: DetectSettings = dataclasses.field(default_factory=DetectSettings)
    output: CoincidenceSettings = dataclasses.field(default_factory=CoincidenceSettings)

    def override(self, values: Dict):
        for key, value in values.items():
            for target in (self, self.normalize, self.detect, self.output):
                if hasattr(target, key) and key not in ("normalize", "detect", "output"):
                    setattr(target, key, value)
                    break
            else:
                raise KeyError(f"unknown configuration field {key}")


CORE_PER_MAC_CYCLE = 400.0 / 390.625
UNIT_ING, UNIT_ROB, UNIT_NRM, UNIT_MEM, UNIT_SB1, UNIT_SB2, UNIT_BOX, UNIT_CND, UNIT_COI, UNIT_DMA = range(1, 11)
UNIT_CSR, ECC_CORRECTED, ECC_UNCORRECTABLE, COUNTER_RESTARTED = 11, 4, 11, 18
NORMALIZE_IDS = {"SPECTRA": 0, "NO_VALID_CHANNELS": 3, "EPOCH_CLEAR": 7}
NO_TABLE_CODE = 0x05


# ------------------------------------------------------------------------------
# Record packing
# ------------------------------------------------------------------------------
RECORD_FIELDS = (
    ("peak_seq", 32), ("start_seq", 32), ("end_seq", 32), ("peak_trial", 16), ("trial_first", 16),
    ("trial_last", 16), ("snr", 16), ("beam", 8), ("width_index", 8), ("min_valid_fraction", 8),
    ("flags", 8), ("coincidence_count", 16), ("drop_count", 16), ("member_count", 16),
    ("record_sequence", 16),
)


def pack_record(record: dict) -> int:
    value = 0
    position = 0
    for name, width in RECORD_FIELDS:
        value |= (record[name] & ((1 << width) - 1)) << position
        position += width
    return value


def unpack_record(value: int) -> dict:
    record = {}
    position = 0
    for name, width in RECORD_FIELDS:
        record[name] = (value >> position) & ((1 << width) - 1)
        position += width
    return record


# ------------------------------------------------------------------------------
# Model
# ------------------------------------------------------------------------------
class Model:
    """Frames in, records per beam out; bank 1 carries the loaded tables and settings."""

    def __init__(self, config: Config, net: pmt_frames.Network, plan_words, delay_words, first_seq: int,
                 dram_faults=()):
        self.config = config
        beams, channels, trials = config.beams, config.channels, config.trials
        bindings = [Binding(True, vid, mac, first, last) for vid, mac, first, last in net.bindings()]
        self.ingest = Ingest(beams, channels // 256, net.station_mac, net.station_ip, net.udp_port,
                             net.port_vid, bindings)
        self.reorder = Reorder(beams, channels // 256, config.max_jump, config.resync_beams,
                               commit_block=(first_seq >> 5) & 0x7FFFFFF, beam_timeout=config.beam_timeout)
        self.normalize = Normalize(beams, channels, config.zero_dm_built)
        self.stage1 = Stage1(beams, channels)
        self.stage2 = Stage2(beams, channels // 32, trials)
        self.boxcar = Boxcar(beams, channels, trials)
        self.clustering = Clustering(beams)
        self.coincidence = Coincidence(beams, trials, config.output, config.trigger_stalled)
        budget = pmt_tables.plan_budget(channels)
        self.plans = [None, load_plan(plan_words, channels, budget)]
        self.delays = [None, load_delays(delay_words, trials, channels // 32, config.max_delay_blocks)]
        self.normalize_settings = [NormalizeSettings(), config.normalize]
        self.detect_settings = [DetectSettings(), config.detect]
        self.writer = [None] * beams
        self.blocks_processed = [0] * beams
        self.sequence_errors = [0] * beams
        self.counts: Dict[tuple, int] = {}
        self.trace: Optional[List[str]] = None
        self.memory = Memory(config, (first_seq >> 5) & 0x7FFFFFF, list(dram_faults))
        self.unit_log: List[LogEntry] = []
        # Double-bit errors in every word of a RAM, {block: [ram, ...]}
        self.ecc_blocks: Dict[int, List[str]] = {}

        self.word_faults = WordFaults(config, plan_words, delay_words)

        # Double-bit errors in single words
        self.pool_errors: Dict[tuple, int] = {}
        self.table_errors: Dict[tuple, List[int]] = {}
        self.counter_restarts: List[tuple] = []
        self.frame_hooks: Dict[int, list] = {}

        # Spectrum-buffer errors of pmt_nrm, (beam, seq)
        self.buffer_errors: set = set()
        self.buffer_touched: set = set()

        # Slots that left pmt_rob with a buffer, (beam, seq)
        self.buffered_slots: set = set()

    def count(self, unit: int, counter: int, beam: int, amount: int = 1):
        if amount:
            key = (unit, counter, beam)
            self.counts[key] = self.counts.get(key, 0) + amount

    # Input ring writer
    def _spectrum(self, token, spectrum: np.ndarray, invalid: bool = False):
        beam, seq = token.beam, token.seq
        state = self.writer[beam]
        new_epoch = state is None or token.epoch_start
        if state is not None and not token.epoch_start and seq != (state["previous"] + 1) & 0xFFFFFFFF:
            self.sequence_errors[beam] += 1
            self.count(UNIT_MEM, 2, beam)
            new_epoch = True
        self.count(UNIT_MEM, 0, beam)
        if new_epoch or seq & 31 == 0:
            previous = state
            state = dict(block=seq >> 5, epoch_start=new_epoch, first_seq=seq, bank=token.bank, full=False)

            # A full block moves on to the next slot, and an abandoned one is reused
            if previous is None:
                state["slot"] = 0
            elif previous["full"]:
                state["slot"] = (previous["slot"] + 1) % 8
            else:
                state["slot"] = previous["slot"]
            self.memory.new_input_block(beam, state["slot"])
        state["previous"] = seq
        state["full"] = state["full"] or seq & 31 == 31
        self.writer[beam] = state
        self.memory.input_write(beam, seq >> 5, state["slot"], seq)
        if invalid:
            self.memory.invalid_spectrum(beam, state["slot"])
        self.stage1.store(beam, seq, spectrum)
        if seq & 31 == 31:
            self._block(beam, state)

    def _block(self, beam: int, state: dict):
        block, epoch_start, bank = state["block"], state["epoch_start"], state["bank"]
        plan, delays = self.plans[bank], self.delays[bank]

        # Stage 1 with its tile reads and series writes
        first_valid_seq = self.stage1.start(beam, epoch_start, state["first_seq"])
        invalid_tiles = self.memory.tile_reads(beam, block, state["slot"], None if plan is None else plan.histories,
                                               first_valid_seq, 0 if plan is None else plan.cost)
        if plan is not None:
            invalid_tiles |= self.word_faults.plan_tiles(beam, block, bank)
        coarse = self.stage1.block(beam, block, epoch_start, state["first_seq"], plan, invalid_tiles)
        subband_slot = self.memory.grant(beam)
        self.memory.series_writes(beam, block, subband_slot, coarse.keys())

        # Stage 2 with its window reads
        first_valid_block = self.stage2.start(beam, block, epoch_start)
        invalid_groups = self.memory.window_reads(beam, block, subband_slot, delays, first_valid_block)
        if delays is not None:
            invalid_groups |= self.word_faults.delay_groups(beam, block, bank)
            self.word_faults.window_request(beam, block, delays)
        fine = self.stage2.block(beam, block, epoch_start, coarse, delays, self.config.max_delay_blocks,
                                 invalid_groups)
        for tile in sorted(invalid_tiles):
            self.unit_log.append(LogEntry(UNIT_SB1, INVALID_UNIT_CODE, beam, tile << 24 | block & 0xFFFFFF))
        for group in np.flatnonzero(fine[2][::8, 0]):
            self.unit_log.append(LogEntry(UNIT_SB2, INVALID_UNIT_CODE, beam, int(group) << 24 | block & 0xFFFFFF))
        if plan is None:
            self.unit_log.append(LogEntry(UNIT_SB1, NO_TABLE_CODE, beam, block & 0x7FFFFFF))
        if delays is None:
            self.unit_log.append(LogEntry(UNIT_SB2, NO_TABLE_CODE, beam, block & 0x7FFFFFF))
        for ram in self.ecc_blocks.get(block & 0x7FFFFFF, []):
            if ram == "box_history":
                self.boxcar.history_faults[beam] = 2
            elif ram == "box_statistics":
                self.boxcar.statistics_faults.add(beam)
        history_before = sum(self.boxcar.history_faults.values())
        self.word_faults.box_faults(beam, block, self.boxcar)
        result = self.boxcar.block(beam, *fine, epoch_start, self.detect_settings[bank])
        self.word_faults.box_results(beam, block, self.boxcar)
        trials = self.config.trials
        if sum(self.boxcar.history_faults.values()) < history_before:
            self.count(UNIT_BOX, 0, beam, trials)
            self.unit_log += [LogEntry(UNIT_BOX, 1, beam, trial << 16 | block & 0xFFFF, subset=True)
                              for trial in range(trials)]
        if "box_statistics" in self.ecc_blocks.get(block & 0x7FFFFFF, []):
            self.count(UNIT_BOX, 1, beam, trials)
            self.unit_log += [LogEntry(UNIT_BOX, 2, beam, trial << 16 | block & 0xFFFF, subset=True)
                              for trial in range(trials)]
        lost_slots = self.table_errors.pop((block & 0x7FFFFFF, beam), [])
        if lost_slots:
            self.clustering.lose_slots(beam, lost_slots)
            self.count(UNIT_CND, 3, beam, len(lost_slots))
            mask = sum(1 << slot for slot in lost_slots)
            self.unit_log.append(LogEntry(UNIT_CND, 2, beam, mask << 16 | block & 0xFFFF))
        records_before = len(self.clustering.records[beam])
        self.clustering.marks[beam] = []
        opened_before = self.clustering.clusters_opened[beam]
        dropped_before = self.clustering.events_dropped[beam]
        self.clustering.block(beam, block, epoch_start, result, self.detect_settings[bank])
        self.blocks_processed[beam] += 1
        if self.config.coincidence_built:
            self.coincidence.beam_block(beam, block, self.clustering.records[beam][records_before:],
                                        self.clustering.marks[beam])
        if self.trace is not None:
            coarse_total = sum(int(values[0].sum()) for values in coarse.values())
            self.trace.append(
                f"beam {beam} block {block:#09x} epoch {int(epoch_start)} bank {bank} "
                f"coarse_sum {coarse_total} fine_sum {int(fine[0].sum())} fine_count {int(fine[1].sum())} "
                f"invalid_groups {int(fine[2][::8, 0].sum())} box_valid {int(result.snr_valid.sum())} "
                f"snr_sum {int(result.snr.sum())} mean_sum {int(self.boxcar.mean[beam].sum())} "
                f"variance_sum {int(self.boxcar.variance[beam].sum())} "
                f"records {len(self.clustering.records[beam])}")

        # Counters
        self.count(UNIT_SB1, 0, beam)
        self.count(UNIT_SB1, INVALID_UNITS, beam, len(invalid_tiles))
        self.count(UNIT_SB1, 7, beam, plan is None)
        self.count(UNIT_SB2, 0, beam)
        self.count(UNIT_SB2, 1, beam, int(fine[2][::8, 0].sum()))
        self.count(UNIT_SB2, 7, beam, delays is None)
        self.count(UNIT_BOX, 2, beam, int((fine[2] | (fine[1] > self.config.channels)).any(axis=1).sum()))
        self.count(UNIT_BOX, 3, beam, self.boxcar.last_age == 0)
        self.count(UNIT_CND, 0, beam, self.clustering.clusters_opened[beam] - opened_before)
        self.count(UNIT_CND, 1, beam, self.clustering.events_dropped[beam] - dropped_before)
        released = len(self.clustering.records[beam]) - records_before
        self.count(UNIT_CND, 2, beam, released)
        # With the ring off every record is dropped and counted, and none is written
        self.count(UNIT_DMA, 0 if self.config.host_ring_entries else 3, beam, released)

    def _slot(self, token):
        valid = np.zeros(self.config.channels, dtype=bool)
        raw = np.zeros(self.config.channels, dtype=np.uint8)
        self.count(UNIT_NRM, 1, token.beam, not token.has_buffer)
        self.count(UNIT_NRM, 2, token.beam,
                   token.has_buffer and token.present != (1 << (self.config.channels // 256)) - 1)
        if token.has_buffer:
            for block in range(self.config.channels // 256):
                if token.present >> block & 1:
                    valid[256 * block:256 * block + 256] = True
                    raw[256 * block:256 * block + 256] = np.frombuffer(token.data[block], dtype=np.uint8)
        if token.seq & 31 == 0 and "nrm_statistics" in self.ecc_blocks.get(token.seq >> 5, []):
            # Every word reports a double-bit error, so every channel is seeded again
            self.normalize.seeded[token.beam] = False
            self.count(UNIT_NRM, 5, token.beam)
            self.unit_log += [LogEntry(UNIT_NRM, 1, token.beam, (token.seq & 0xFFFF) << 16 | channel, subset=True)
                              for channel in range(0, self.config.channels, 2)]
        if token.has_buffer:
            for channel in self.word_faults.statistics_channels(token.beam, token.seq):
                self.normalize.seeded[token.beam, channel:channel + 2] = False
        # A pool word read with a double-bit error flags its eight channels and the spectrum
        word = self.pool_errors.pop((token.beam, token.seq), None)
        if word is not None:
            if not token.has_buffer:
                raise ValueError(f"beam {token.beam} seq {token.seq} has no buffer for its pool error")
            valid[8 * word:8 * word + 8] = False
            self.count(UNIT_NRM, 4, token.beam)
            self.unit_log.append(LogEntry(UNIT_NRM, 2, token.beam, token.seq))
        spectrum = self.normalize.spectrum(token.beam, raw, valid, token.epoch_start,
                                           self.normalize_settings[token.bank])

        # A spectrum-buffer error leaves the statistics as they are and spoils the spectrum
        buffer_error = (token.beam, token.seq) in self.buffer_errors
        if buffer_error:
            self.buffer_errors.discard((token.beam, token.seq))
            self.count(UNIT_NRM, NRM_BUFFER_ECC, token.beam)
            self.unit_log.append(LogEntry(UNIT_NRM, 3, token.beam, token.seq))
        self._spectrum(token, spectrum, word is not None or buffer_error)

    def unit_entries(self) -> List[LogEntry]:
        return self.unit_log + [LogEntry(*entry) for entry in self.word_faults.log]

    def touched_beams(self) -> set:
        return self.memory.fault_beams() | self.word_faults.touched | self.buffer_touched

    def host_records(self) -> List[List[dict]]:
        """Records as the host ring receives them, per beam."""
        if not self.config.host_ring_entries:
            return [[] for _ in self.clustering.records]
        if self.config.coincidence_built:
            return self.coincidence.records
        return self.clustering.records

    def trigger_messages(self) -> List[dict]:
        """Messages in the order they are queued, with their sequence numbers."""
        return self.coincidence.messages if self.config.coincidence_built else []

    def run(self, frames, times: Optional[List[float]] = None) -> List[List[dict]]:
        """Records per beam; times gives each frame's end in core cycles for the beam timeout."""
        if self.config.beam_timeout and times is None:
            raise ValueError("a beam timeout needs the frame times")
        for index, (frame, tuser) in enumerate(frames):
            self.reorder.frame_index = index
            for hook in self.frame_hooks.get(index, []):
                hook()
            admitted = self.ingest.receive(frame, tuser)
            if admitted is None:
                # A header that passed every check is started towards pmt_rob before FCS and length fail
                reason, _ = self.ingest.classify(frame, tuser)
                if reason in ("fcs", "length"):
                    beam = self.ingest.started(frame)
                    if beam is not None:
                        self.reorder.aborted(beam)
                continue
            for token in self.reorder.receive(admitted, None if times is None else times[index]):
                if token.has_buffer:
                    self.buffered_slots.add((token.beam, token.seq))
                self._slot(token)
        if times is not None:
            self.reorder.finish()
        if self.config.coincidence_built:
            self.coincidence.finish()
        self.unit_log += [LogEntry(UNIT_ROB, code, beam, info) for code, beam, info in self.reorder.queue_log]
        return self.host_records()

    def counter_values(self) -> Dict[tuple, int]:
        """Expected counters {(unit, id, beam): value} of the units the model covers."""
        values = dict(self.counts)
        for (counter, beam), value in self.ingest.counts.items():
            values[(UNIT_ING, counter, beam)] = value
        for (name, beam), value in self.normalize.counters.items():
            values[(UNIT_NRM, NORMALIZE_IDS[name], beam)] = value
        for (counter, beam), value in self.reorder.counts.items():
            values[(UNIT_ROB, counter, beam)] = value
        if self.config.coincidence_built:
            for (counter, beam), value in self.coincidence.counter_values().items():
                values[(UNIT_COI, counter, beam)] = value
        values.update(self.memory.counts)
        for key, value in self.word_faults.counts.items():
            values[key] = values.get(key, 0) + value
        for unit, counter, beam in self.word_faults.counted_ids():
            for each in range(self.config.beams) if beam is None else (beam,):
                values.setdefault((unit, counter, each), 0)

        # A counter word with a double-bit error restarts at its next increment
        for key, before in self.counter_restarts:
            after = values.get(key, 0) - before
            if after <= 0:
                raise ValueError(f"counter {key} is not incremented after its error, so a read would fail")
            values[key] = after
            restarted = (UNIT_CSR, COUNTER_RESTARTED, 0)
            values[restarted] = values.get(restarted, 0) + 1
        return values

    def counters(self) -> dict:
        return dict(
            ingest_accepted=self.ingest.accepted,
            ingest_drops={key: value for key, value in self.ingest.drops.items() if value},
            ingest_source_moves=self.ingest.source_moves,
            reorder=self.reorder.counter_summary(),
            normalize={f"{name}[{beam}]": value for (name, beam), value in sorted(self.normalize.counters.items())},
            memory_sequence_errors=self.sequence_errors,
            blocks_processed=self.blocks_processed,
            events_dropped=self.clustering.events_dropped,
            records=[len(records) for records in self.clustering.records],
        )


# ------------------------------------------------------------------------------
# Test case
# ------------------------------------------------------------------------------
def hold_frame(packets, first_seq: int, block: int) -> int:
    """First frame of the given block (counted from the first block)."""
    return hold_spectrum(packets, first_seq, 32 * block)


def hold_spectrum(packets, first_seq: int, spectrum: int) -> int:
    """First frame at or after the given spectrum (counted from first_seq)."""
    seq = (first_seq + spectrum) & 0xFFFFFFFF
    return next(index for index, packet in enumerate(packets) if pmt_arith.serial(packet.seq, seq) >= 0)


def second_commit(commit: dict, config: Config, model: Model, first_seq: int, packets) -> List[str]:
    """Bank 0 settings and tables committed in mid-run, as testbench actions."""
    second = copy.deepcopy(config)
    second.f_low = commit.get("f_low", config.f_low)
    second.f_high = commit.get("f_high", config.f_high)
    second.override(commit.get("config", {}))
    tables = pmt_tables.build_tables(second.f_low, second.f_high, second.channels, second.trials)
    new_epoch = bool(commit.get("new_epoch", False))
    block = ((first_seq >> 5) + commit["block"]) & 0x7FFFFFF
    model.plans[0] = load_plan(tables["plan_words"], config.channels, pmt_tables.plan_budget(config.channels))
    model.delays[0] = load_delays(tables["delay_words"], config.trials, config.channels // 32,
                                  config.max_delay_blocks)
    model.normalize_settings[0] = second.normalize
    model.detect_settings[0] = second.detect

    # The stream is held while the writes go in, two blocks before the commit
    # unless the case names the spectrum
    written = commit.get("written", 32 * (commit["block"] - 2))
    hold = hold_spectrum(packets, first_seq, written)
    model.frame_hooks.setdefault(hold, []).append(lambda: model.reorder.commit(block, new_epoch, 0))
    writes = pmt_registers.bank_writes(0, second, tables["plan_words"], tables["delay_words"], block, new_epoch)
    lines = [f"write {address:04x} {data & 0xFFFFFFFF:08x}" for address, data in writes]
    if not commit.get("poll"):
        return [f"hold {hold}", "commit_wait"] + lines + ["resume"]

    # START goes in once the stream runs again, ahead of the committed block.
    # commit_poll gets the frames at which the model passes the commit after
    # the run (commit_poll_frames).
    if written >= 32 * commit["block"]:
        raise SystemExit("a polled commit must be written before its block")
    control = writes[-1][1]
    return ([f"hold {hold}", "commit_wait"] + lines[:-1]
            + ["resume", f"commit_poll {control:08x} {hold_frame(packets, first_seq, commit['block'])}"])


def commit_poll_frames(actions: List[str], model: Model, packets, first_seq: int, commit: dict,
                       config: Config) -> List[str]:
    """Frame whose packet passes the polled commit, and the frame by which the flip must show.

    The commit passes with the packet that completes the committed block's first
    slot on the last beam. The bound allows the packets of one more spectrum on
    every beam for the ingest and reorder latency.
    """
    if len(model.reorder.passed_frames) != 1 or model.reorder.passed_frames[0] is None:
        raise SystemExit(f"the polled commit passes at frames {model.reorder.passed_frames}, expected one frame")
    passed = model.reorder.passed_frames[0]
    first = (first_seq + 32 * commit["block"]) & 0xFFFFFFFF
    if packets[passed].seq != first:
        raise SystemExit(f"the polled commit passes at frame {passed} (seq {packets[passed].seq:#x}), not in the "
                         f"first spectrum of its block ({first:#x})")
    bound = passed + config.beams * (config.channels // pmt_frames.CHANNELS_PER_PACKET)
    print(f"commit of block {commit['block']} passes at frame {passed} (beam {packets[passed].beam}), "
          f"flip due before frame {bound} ends")
    return [f"{action} {passed} {bound}" if action.startswith("commit_poll") else action for action in actions]


def stream_pause(pause: dict, packets, first_seq: int, times: List[float]) -> List[str]:
    """Stream held before spectrum ``before`` for ``cycles`` core cycles, which delay every later frame."""
    hold = hold_spectrum(packets, first_seq, pause["before"])
    for index in range(hold, len(times)):
        times[index] += pause["cycles"]
    return [f"hold {hold}", f"wait {pause['cycles']}", "resume"]


def consumer_stall(stall: dict, model: Model, first_seq: int, packets) -> List[str]:
    """Testbench actions of an LPDDR5 stall from block ``from`` to block ``to``.

    Both ends are taken with the stream held and the pipeline drained, so the
    data queue is empty when the stall starts and has drained when the stream
    goes on. The last spectra before ``to`` may wait in the windows, so only
    the blocks before ``to - 1`` are drained.
    """
    first, last = hold_frame(packets, first_seq, stall["from"]), hold_frame(packets, first_seq, stall["to"])
    model.frame_hooks.setdefault(first, []).append(lambda: model.reorder.stall_consumer(True))
    model.frame_hooks.setdefault(last, []).append(lambda: model.reorder.stall_consumer(False))
    return [f"hold {first}", f"drain {stall['from']}", "dram_stall 100", "resume",
            f"hold {last}", f"dram_stall {stall.get('percent', 20)}", f"drain {stall['to'] - 1}", "resume"]


# RAMs the testbench can corrupt, with their scrub port (register counters
# ECC_CORRECTED and ECC_UNCORRECTABLE) and their words at the reduced size
ECC_RAMS = {
    "nrm_statistics": (0, lambda config: config.beams * config.channels // 2),
    "rob_pool": (1, lambda config: POOL_PER_BEAM * config.beams * config.channels // 8),
    "rob_queue": (1, lambda config: POOL_PER_BEAM * config.beams),
    "rob_queue_tag": (1, lambda config: POOL_PER_BEAM * config.beams),
    "box_history": (4, None),
    "box_statistics": (4, lambda config: config.beams * config.trials),
    "cnd_table": (5, lambda config: config.beams * OPEN_CLUSTERS),
    "sb2_counters": (6, lambda config: 32 * config.beams),
}
WORD_RAMS = ("cnd_table", "sb2_counters")


def ecc_event(event: dict, model: Model, first_seq: int, packets, scrub_counts: Dict[tuple, int]) -> List[str]:
    """Testbench actions of one injection into the named RAMs.

    With the stream held at a block boundary and the pipeline drained, the
    next access of every word belongs to that block, so its effect is known.
    Double-bit errors (bits 2) act in the block. They go into every word,
    except in the RAMs of WORD_RAMS, which take one word: slot ``slot`` of
    beam ``beam`` in the cluster table, or counter ``counter`` of beam
    ``beam`` in the bank of pmt_sb2. Single-bit errors (bits 1) go into every word and are left to
    the scrubber, which runs for scrub_cycles at scrub_interval while the
    stream is still held, and each word counts once.
    """
    block = event["block"]
    bits = event.get("bits", 2)
    hold = hold_frame(packets, first_seq, block)
    absolute_block = ((first_seq >> 5) + block) & 0x7FFFFFF
    beams = model.config.beams
    actions = [f"hold {hold}", f"drain {block}"]
    if bits == 1:
        actions += [f"inject {ram} 1" for ram in event["rams"]]
        actions += [f"write {pmt_registers.SCRUB_INTERVAL:04x} {event['scrub_interval']:08x}",
                    f"wait {event['scrub_cycles']}", f"write {pmt_registers.SCRUB_INTERVAL:04x} 00000000"]
        for port in range(7):
            scrub_counts.setdefault((UNIT_CSR, ECC_CORRECTED + port, 0), 0)
            scrub_counts.setdefault((UNIT_CSR, ECC_UNCORRECTABLE + port, 0), 0)
        for ram in event["rams"]:
            port, words = ECC_RAMS[ram]
            scrub_counts[(UNIT_CSR, ECC_CORRECTED + port, 0)] += words(model.config)
        return actions + ["resume"]

    for ram in event["rams"]:
        if ram not in WORD_RAMS:
            actions.append(f"inject {ram} 2")
            model.ecc_blocks.setdefault(absolute_block, []).append(ram)
        elif ram == "cnd_table":
            actions.append(f"inject {ram} 2 {event['beam'] * OPEN_CLUSTERS + event['slot']}")
            model.table_errors.setdefault((absolute_block, event["beam"]), []).append(event["slot"])
        else:
            key = (UNIT_SB2, event["counter"], event["beam"])
            actions.append(f"inject {ram} 2 {event['counter'] * beams + event['beam']}")
            model.frame_hooks.setdefault(hold, []).append(
                lambda: model.counter_restarts.append((key, model.counts.get(key, 0))))
            model.unit_log.append(LogEntry(UNIT_CSR, 5, 0, UNIT_SB2 << 16 | event["counter"] << 8 | event["beam"]))
    return actions + ["resume"]


def watch_event(event: dict, model: Model, first_seq: int) -> str:
    """Testbench action that arms a double-bit error for one slot of one beam.

    rob_pool corrupts word ``word`` of the buffer of the slot as its token is
    offered to pmt_nrm. rob_queue corrupts the slot's data queue entry once it
    is written, rob_queue_both also the same word of the queue copy, and
    rob_queue_copy that word alone, which has no effect but its scrub report.
    ``seq`` counts spectra from first_seq.
    """
    seq = (first_seq + event["seq"]) & 0xFFFFFFFF
    beam = event["beam"]
    if event["ram"] == "rob_pool":
        model.pool_errors[(beam, seq)] = event["word"]
        return f"arm rob_pool {beam} {seq} {event['word']}"
    if event["ram"] in ("rob_queue", "rob_queue_both"):
        model.reorder.queue_errors[(beam, seq)] = 2 if event["ram"] == "rob_queue_both" else 1
        return f"arm {event['ram']} {beam} {seq} 0"
    if event["ram"] == "rob_queue_copy":
        return f"arm rob_queue_copy {beam} {seq} 0"
    raise ValueError(f"unknown watched RAM {event['ram']}")


# Register block counters and log entry of the pmt_coi scrub port
ECC_CORRECTED_COI = 20
ECC_UNCORRECTABLE_COI = 21
ECC_UNCORRECTABLE_CODE = 0x04
COI_SCRUB_PORT = 1 << 7


def descriptor_event(event: dict, model: Model, first_seq: int, packets, scrub_counts: Dict[tuple, int]) -> List[str]:
    """Testbench actions of a double-bit error in the descriptor of beam-block (2, block).

    The stream is held before beam 3's last packet of the block, so beams 0
    to 2 finish the block and wait for beam 3. Their descriptors fill the two
    registers and one RAM word of the beam-block queue, and that word gets
    the error. Scrubbing is turned off for the rest of the run, because the
    word keeps its error until the queue comes round to it again.
    """
    if model.config.beams != 4:
        raise SystemExit("descriptor errors need the four beams of the reduced size")
    block = event["block"]
    last_seq = (first_seq + 32 * block + 31) & 0xFFFFFFFF
    hold = next(index for index, packet in enumerate(packets) if packet.beam == 3 and packet.seq == last_seq)
    model.coincidence.damaged.add((2, ((first_seq >> 5) + block) & BLOCK_MASK))
    return [f"hold {hold}", f"write {pmt_registers.SCRUB_INTERVAL:04x} 00000000", "inject coi_block_queue 2",
            "resume"]


# Host write errors of pmt_dma: counter id, log code and the bits of the
# log info that the model knows (the ring index depends on timing)
HOST_WRITE_ERROR = 4
DMA_DROP_RING_FULL, DMA_DROP_FIFO_FULL = 1, 2
HOST_WRITE_ERROR_CODE = 0x01
HOST_RESPONSE_MASK = 0xC0000000
NRM_BUFFER_ECC = 6


def held_event(event: dict, model: Model, first_seq: int, packets) -> List[str]:
    """Testbench actions of the faults placed while the stream is held before ``block``.

    The pipeline is drained first, so no DRAM burst is outstanding on any ID
    when the stray responses are sent, and the spectrum buffer of pmt_nrm is
    idle until the next spectrum. The spectrum-buffer error hits the beam's
    first spectrum of the block, the first that pmt_nrm takes after the
    resume or shortly after. Scrubbing is turned off for the rest of the run,
    because the word keeps its error until that half is written again.
    """
    block = event["block"]
    actions = [f"hold {hold_frame(packets, first_seq, block)}", f"drain {block}"]
    for channel, identifier in event.get("strays", []):
        if channel not in ("R", "B"):
            raise ValueError(f"stray response on unknown channel {channel}")
        model.memory.stray(channel, identifier)
        actions.append(f"dram_stray {channel} {identifier}")
    spec = event.get("spectrum_buffer")
    if spec:
        seq = (first_seq + 32 * block) & 0xFFFFFFFF
        model.buffer_errors.add((spec["beam"], seq))
        model.buffer_touched.add(spec["beam"])
        actions += [f"write {pmt_registers.SCRUB_INTERVAL:04x} 00000000",
                    f"arm nrm_buffer {spec['beam']} {seq} {spec['beat']}"]
    return actions + ["resume"]


def coincidence_event(event: dict, model: Model, first_seq: int, packets, clean: List[List[dict]]) -> List[str]:
    """Testbench actions of a double-bit error in the map or the record queue of pmt_coi.

    The target is the strongest record of ``beam`` in the fault-free run
    whose peak lies in ``block``, and for map_chain the strongest
    continuation. map_mark corrupts its peak cell while the
    stream is held and drained before that block, so the first mark of the
    block finds the error. map_read, map_chain and record_queue hold the
    stream before beam 3's last packet of the next block, as for a descriptor
    error, and place the error once beams 0 to 2 have finished that block:
    map_read in the peak cell, after every mark of the block and before the
    record is decided, map_chain there and in the chain table entry of the
    record, which must be a continuation, chain in that entry alone, and record_queue in the last
    record written, which must be the
    target, so the beam is 2 and the target is the last record of its
    beam-block. Scrubbing is turned off for the rest of the run.
    """
    ram, beam, block = event["ram"], event["beam"], event["block"]
    peak_block = ((first_seq >> 5) + block) & BLOCK_MASK
    candidates = [record for record in clean[beam] if (record["peak_seq"] >> 5) & BLOCK_MASK == peak_block
                  and (ram not in ("map_chain", "chain") or record["flags"] & FLAG_CONTINUATION)]
    if not candidates:
        raise SystemExit(f"beam {beam} has no record for a {ram} error with its peak in block {block}")
    target = max(candidates, key=lambda record: record["snr"])
    address = model.coincidence.address(target["peak_seq"], target["peak_trial"])
    scrub_off = f"write {pmt_registers.SCRUB_INTERVAL:04x} 00000000"
    if ram == "map_mark":
        hold = hold_frame(packets, first_seq, block)
        model.frame_hooks.setdefault(hold, []).append(lambda: model.coincidence.corrupt.add(address))
        return [f"hold {hold}", f"drain {block}", scrub_off, f"inject coi_map 2 {address}", "resume"]
    if model.config.beams != 4:
        raise SystemExit("map_read and record_queue errors need the four beams of the reduced size")
    last_seq = (first_seq + 32 * (block + 1) + 31) & 0xFFFFFFFF
    hold = next(index for index, packet in enumerate(packets) if packet.beam == 3 and packet.seq == last_seq)
    if ram == "chain":
        if beam == 3:
            raise SystemExit("a chain error needs a record of beams 0 to 2, which wait for beam 3")
        entry = (beam, target["chain"] % CHAIN_ENTRIES)
        model.frame_hooks.setdefault(hold, []).append(lambda: model.coincidence.chain_faults.add(entry))
        return [f"hold {hold}", scrub_off, f"inject coi_chain_waiting 2 {beam * CHAIN_ENTRIES + entry[1]}",
                "resume"]
    if ram in ("map_read", "map_chain"):
        if beam == 3:
            raise SystemExit(f"a {ram} error needs a record of beams 0 to 2, which wait for beam 3")
        model.frame_hooks.setdefault(hold, []).append(lambda: model.coincidence.corrupt.add(address))
        actions = [f"hold {hold}", scrub_off, f"inject coi_map_waiting 2 {address}"]
        if ram == "map_chain":
            entry = (beam, target["chain"] % CHAIN_ENTRIES)
            model.frame_hooks[hold].append(lambda: model.coincidence.chain_faults.add(entry))
            actions.append(f"inject coi_chain_waiting 2 {beam * CHAIN_ENTRIES + entry[1]}")
        return actions + ["resume"]
    if ram == "record_queue":
        if beam != 2 or candidates[-1] is not target:
            raise SystemExit("a record_queue error needs the target to be the last record of beam 2's beam-block")
        model.coincidence.lost_records.add((2, (peak_block + 1) & BLOCK_MASK))
        return [f"hold {hold}", scrub_off, "inject coi_record_queue 2", "resume"]
    raise ValueError(f"unknown coincidence RAM {ram}")


# ------------------------------------------------------------------------------
# Frame, register and table faults
# ------------------------------------------------------------------------------
def frame_events(case: dict, net: pmt_frames.Network, packets, first_seq: int):
    """Header faults and source moves on single packets, found by beam and spectrum index.

    A moved packet comes from ``source_mac``, which an extra binding entry
    admits for its beam alone, so the beam moves to that entry and back to
    its own at its next packet.
    """
    def find(event):
        seq = (first_seq + event["seq"]) & 0xFFFFFFFF
        found = [packet for packet in packets if packet.beam == event["beam"] and packet.seq == seq]
        if not found:
            raise SystemExit(f"no packet of beam {event['beam']} at spectrum {event['seq']}")
        return found[0]

    for event in case.get("frame_faults", []):
        find(event).fault = event["kind"]
    extra = []
    for event in case.get("source_moves", []):
        find(event).source_mac = event["source_mac"]
        vid = net.beam_vid[event["beam"]]
        extra.append((net.port_vid if vid in (None, 0) else vid, event["source_mac"], event["beam"], event["beam"]))
    net.extra_bindings = extra
    return packets


# Table load failures and ring configuration errors
PLAN_OUTSIDE_ADDRESS = 0xF00
PLAN_LOAD_ERROR, DELAY_LOAD_ERROR, TABLE_LOAD_ERROR_CODE = 2, 3, 0x03
LOAD_ERRORS, LOAD_ERROR_CODE = 4, 0x03
CONFIG_ERROR = 25


def failing_loads(errors: dict, config: Config, model_tables: dict):
    """Bank 1 loads with one word outside the map before the seal, and the events they raise."""
    plan_words, delay_words = list(model_tables["plan_words"]), list(model_tables["delay_words"])
    entries, counts = [], {}
    if errors.get("plan"):
        cost = load_plan(plan_words, config.channels, pmt_tables.plan_budget(config.channels)).cost
        plan_words.insert(len(plan_words) - 1, (PLAN_OUTSIDE_ADDRESS, 0))
        entries += [LogEntry(UNIT_SB1, LOAD_ERROR_CODE, 0, cost), LogEntry(UNIT_CSR, TABLE_LOAD_ERROR_CODE, 0, 0)]
        counts[(UNIT_SB1, LOAD_ERRORS, 0)] = 1
        counts[(UNIT_CSR, PLAN_LOAD_ERROR, 0)] = 1
    if errors.get("delay"):
        largest = max(((data >> 16) & 0x7FF) + 15 for address, data in delay_words
                      if address < 0xFFF0 and address % 2 == 0)
        delay_words.insert(len(delay_words) - 1, (2 * (config.trials // 8) * (config.channels // 32), 0))
        entries += [LogEntry(UNIT_SB2, LOAD_ERROR_CODE, 0, largest), LogEntry(UNIT_CSR, TABLE_LOAD_ERROR_CODE, 0, 1)]
        counts[(UNIT_SB2, LOAD_ERRORS, 0)] = 1
        counts[(UNIT_CSR, DELAY_LOAD_ERROR, 0)] = 1
    return plan_words, delay_words, entries, counts


def ring_config_writes(settings: List[List[int]], model: Model) -> List[tuple]:
    """Illegal ring geometries (K, D) written before the configuration, which then restores it."""
    writes = []
    for blocks, delay in settings:
        writes.append((pmt_registers.MEM_RING_BLOCKS, blocks | delay << 8))
        model.count(UNIT_MEM, CONFIG_ERROR, 0)
        model.unit_log.append(LogEntry(UNIT_MEM, CONFIG_ERROR, 0, blocks << 8 | delay))
    return writes


# Responses and register block events of rejected writes
RESP_SLVERR, RESP_DECERR = 2, 3
WRITE_REJECTED, COMMIT_REJECTED = 0, 1
WRITE_REJECTED_CODE, COMMIT_REJECTED_CODE = 0x01, 0x02
UNMAPPED_BANK_OFFSET = 0x18
# Core cycles for which the log is emptied while the held pipeline drains
REJECT_LOG_DRAIN = 40000


def commit_rejects(actions: List[str], model: Model) -> List[str]:
    """Rejected writes placed around the writes of a mid-run commit of bank 0.

    Before the bank is written: an unmapped address (DECERR, not counted) and a
    register of the current bank 1. After its tables: a window write with three
    strobes. After START: a window write and a second START, both while the
    commit is pending, because the held stream keeps it pending. The ring service,
    which empties the error log, pauses while the stream is held, so the log
    is emptied while the pipeline drains, to keep room for these entries.
    """
    first = next(index for index, action in enumerate(actions) if action.startswith("write"))
    commit_block = next(int(action.split()[2], 16) for action in actions
                        if action.startswith(f"write {pmt_registers.COMMIT_BLOCK:04x}"))
    start = next(index for index, action in enumerate(actions)
                 if action.startswith(f"write {pmt_registers.COMMIT_CONTROL:04x}"))
    current_bank = pmt_registers.SEARCH_BANK0 + pmt_registers.SEARCH_STRIDE + 0x04
    before = [f"write_resp {pmt_registers.SEARCH_BANK0 + UNMAPPED_BANK_OFFSET:04x} 00000000 {RESP_DECERR}",
              f"write_resp {current_bank:04x} 00000000 {RESP_SLVERR}"]
    partial = [f"write_resp {pmt_registers.PLAN_WINDOW:04x} 00000000 {RESP_SLVERR} 7"]
    pending = [f"write_resp {pmt_registers.PLAN_WINDOW + 4:04x} 00000000 {RESP_SLVERR}",
               f"write_resp {pmt_registers.COMMIT_CONTROL:04x} {pmt_registers.COMMIT_START:08x} {RESP_SLVERR}"]
    for address in (current_bank, pmt_registers.PLAN_WINDOW, pmt_registers.PLAN_WINDOW + 4):
        model.unit_log.append(LogEntry(UNIT_CSR, WRITE_REJECTED_CODE, 0, address))
        model.count(UNIT_CSR, WRITE_REJECTED, 0)
    model.unit_log.append(LogEntry(UNIT_CSR, COMMIT_REJECTED_CODE, 0, commit_block))
    model.count(UNIT_CSR, COMMIT_REJECTED, 0)
    drained = [actions[0], f"log_drain {REJECT_LOG_DRAIN}"] + actions[1:]
    first, start = first + 1, start + 1
    return (drained[:first] + before + drained[first:start - 1] + partial + drained[start - 1:start + 1] + pending
            + drained[start + 1:])


def recommit(spec: dict, config: Config, model: Model, first_seq: int, packets) -> List[str]:
    """Stream stopped inside block stop_block, then bank 1 reloaded and committed from block.

    The stream stops after the commit of bank 0 has passed, so every beam-block
    of the old bank 1 leaves the pipeline and STATUS.BANK_BUSY must clear
    within bound cycles. Bank 1 then takes the settings of the case's
    ``config`` and the tables of its band again.
    """
    third = copy.deepcopy(config)
    third.override(spec.get("config", {}))
    tables = pmt_tables.build_tables(third.f_low, third.f_high, third.channels, third.trials)
    new_epoch = bool(spec.get("new_epoch", False))
    block = ((first_seq >> 5) + spec["block"]) & 0x7FFFFFF
    stop = (first_seq + 32 * spec["stop_block"] + spec.get("stop_spectrum", 8)) & 0xFFFFFFFF
    crossings = [index for index, packet in enumerate(packets) if pmt_arith.serial(packet.seq, stop) >= 0
                 and (index == 0 or pmt_arith.serial(packets[index - 1].seq, stop) < 0)]
    hold = crossings[spec.get("crossing", 0)]

    def reload():
        model.plans[1] = load_plan(tables["plan_words"], config.channels, pmt_tables.plan_budget(config.channels))
        model.delays[1] = load_delays(tables["delay_words"], config.trials, config.channels // 32,
                                      config.max_delay_blocks)
        model.normalize_settings[1] = third.normalize
        model.detect_settings[1] = third.detect

    model.frame_hooks.setdefault(hold, []).append(reload)
    model.frame_hooks[hold].append(lambda: model.reorder.commit(block, new_epoch, 1))
    writes = pmt_registers.bank_writes(1, third, tables["plan_words"], tables["delay_words"], block, new_epoch)
    return ([f"hold {hold}", f"bank_wait {spec.get('bound', 300000)}"]
            + [f"write {address:04x} {data & 0xFFFFFFFF:08x}" for address, data in writes] + ["resume"])


FAULT_COUNTERS = ((UNIT_MEM, (3, 4, 6, 7, 10, 11, 12, 13)), (UNIT_SB1, (1, 8)), (UNIT_SB2, (1, 8)))
SRAM_FAULT_COUNTERS = ((UNIT_ROB, (5, 8, 12, 13)), (UNIT_NRM, (1, 4)), (UNIT_MEM, (1, 10, 11)), (UNIT_SB1, (1,)),
                       (UNIT_SB2, (1,)), (UNIT_CND, (3,)))


def write_log(folder: str, entries: List[LogEntry]):
    with open(os.path.join(folder, "log.txt"), "w") as handle:
        for entry in entries:
            mode = "subset" if entry.unit == UNIT_SB2 or entry.subset else "exact"
            handle.write(f"{entry.unit} {entry.code} {entry.beam} {entry.info:08x} {entry.mask:08x} {mode}\n")


def write_fault_files(folder: str, model: Model, counter_values: Dict[tuple, int]):
    """LPDDR5 fault list and expected error log; fault counters of every beam are checked, zero or not."""
    counter_values.update(model.memory.read_counts)
    with open(os.path.join(folder, "dram_faults.txt"), "w") as handle:
        handle.write("".join(line + "\n" for line in model.memory.fault_lines()))

    # Invalid-group entries of pmt_sb2 come in bursts that its log queue may
    # shed, so only their presence is checked
    fatal_seq = model.memory.fatal_seq()
    write_log(folder, model.memory.log + (model.unit_entries() if fatal_seq is None else []))

    # After the fatal state only the front end, the spectra taken by pmt_mem
    # and the fault counters of pmt_mem are known. Records released before
    # the block of the dropped read must all arrive (required.txt).
    if fatal_seq is not None:
        keep = {(UNIT_MEM, 0), (UNIT_MEM, 14), (UNIT_MEM, 15), (UNIT_MEM, 16), (UNIT_MEM, 17), (UNIT_MEM, 24)}
        for key in [key for key in counter_values if key[0] > UNIT_NRM and key[:2] not in keep]:
            del counter_values[key]
        for counter in (14, 15, 16, 17, 24):
            counter_values.setdefault((UNIT_MEM, counter, 0), 0)
        with open(os.path.join(folder, "required.txt"), "w") as handle:
            handle.write(f"{(fatal_seq - 64) & 0xFFFFFFFF:08x}\n")
        return
    for unit, ids in FAULT_COUNTERS:
        for counter in ids:
            for beam in range(model.config.beams):
                counter_values.setdefault((unit, counter, beam), 0)

    # A slow tile read must overrun its own beam-block and no other
    if any(fault.kind == "SLOW" for fault in model.memory.faults):
        for beam in range(model.config.beams):
            counter_values.setdefault((UNIT_SB1, SB1_OVERRUNS, beam), 0)


def build_case(case: dict, folder: Optional[str], quiet: bool = False) -> dict:
    """Runs one case; writes its files unless folder is None."""
    size = case.get("size", "reduced")
    config = Config(**{key: value for key, value in SIZES[size].items()})
    config.output.veto_beams = config.beams // 2
    config.output.decide_deadline = config.beams * config.channels * 64
    band_size = pmt_tables.SIZES["full" if size != "reduced" else "reduced"]
    config.f_low = case.get("f_low", band_size["f_low"])
    config.f_high = case.get("f_high", band_size["f_high"])
    config.override(case.get("config", {}))
    seed = case.get("seed", 1)
    rng = np.random.default_rng(seed)
    channel_rng = random.Random(seed)
    first_seq = case.get("first_seq", 0) & 0xFFFFFFFF
    blocks = case.get("blocks", 24)
    num_spectra = 32 * blocks

    # Tables
    tables = pmt_tables.build_tables(config.f_low, config.f_high, config.channels, config.trials)
    band = pmt_pulses.Band.edges(config.f_low, config.f_high, config.channels)

    # Pulses and spectra
    pulses = [pmt_pulses.Pulse(**pulse) for pulse in case.get("pulses", [])]
    if "random_pulses" in case:
        spec = case["random_pulses"]
        pulses += pmt_pulses.spaced_pulses(spec.get("count", 8), config.beams, config.trials,
                                           32 * spec.get("first_block", 3), spec.get("spacing", 96), rng,
                                           tuple(spec.get("snr", (12.0, 30.0))))
    spectra, noise = pmt_pulses.make_spectra(num_spectra, config.beams, config.channels, pulses, band, rng)

    # Packets and channel effects
    net = pmt_frames.Network(num_beams=config.beams, beam_vid=case.get("vid"))
    packets = pmt_frames.spectra_packets(spectra, first_seq)
    if "beam_order" in case:
        rank = {beam: position for position, beam in enumerate(case["beam_order"])}
        packets.sort(key=lambda packet: ((packet.seq - first_seq) & 0xFFFFFFFF, rank[packet.beam]))
    loss = case.get("loss", {})
    if loss.get("probability"):
        packets = pmt_frames.drop_random(packets, loss["probability"], channel_rng)
    for burst in loss.get("bursts", []):
        packets = pmt_frames.drop_burst(packets, (first_seq + burst["first"]) & 0xFFFFFFFF, burst["length"],
                                        burst.get("beams"))
    for shift in case.get("seq_shift", []):
        beams = set(shift.get("beams", range(config.beams)))
        start = (first_seq + shift["from"]) & 0xFFFFFFFF
        for packet in packets:
            if packet.beam in beams and pmt_arith.serial(packet.seq, start) >= 0 \
                    and pmt_arith.serial(packet.seq, (start + shift.get("length", 1 << 30)) & 0xFFFFFFFF) < 0:
                packet.seq = (packet.seq + shift["by"]) & 0xFFFFFFFF
    if "reorder" in case:
        packets = pmt_frames.reorder(packets, case["reorder"]["probability"], case["reorder"]["distance"],
                                     channel_rng)
    if "duplicate" in case:
        packets = pmt_frames.duplicate(packets, case["duplicate"]["probability"], case["duplicate"]["distance"],
                                       channel_rng)
    if "faults" in case:
        packets = pmt_frames.inject_faults(packets, case["faults"]["probability"], channel_rng,
                                           case["faults"].get("kinds", pmt_frames.FAULTS))
    if "frame_faults" in case or "source_moves" in case:
        packets = frame_events(case, net, packets, first_seq)
    frames = [pmt_frames.build_frame(net, packet, config.channels // 256) for packet in packets]

    # Model
    dram_faults = case.get("dram_faults", [])
    plan_words, delay_words, load_entries, load_counts = failing_loads(case.get("table_errors", {}), config, tables)
    model = Model(config, net, plan_words, delay_words, first_seq, dram_faults)
    model.unit_log += load_entries
    for key, value in load_counts.items():
        model.count(*key, value)
    pre_writes = ring_config_writes(case.get("ring_config_errors", []), model)
    if model.memory.ring_out_of_range:
        model.count(UNIT_MEM, CONFIG_ERROR, 0)
        model.unit_log.append(LogEntry(UNIT_MEM, CONFIG_ERROR, 0, config.ring_blocks << 8 | config.max_delay_blocks))
    actions = []
    if "commit" in case:
        actions += second_commit(case["commit"], config, model, first_seq, packets)
        if case["commit"].get("rejects"):
            actions = commit_rejects(actions, model)
    if "recommit" in case:
        actions += recommit(case["recommit"], config, model, first_seq, packets)
    scrub_counts = {}
    actions = [watch_event(event, model, first_seq) for event in case.get("watch", [])] + actions
    for event in case.get("ecc", []):
        actions += ecc_event(event, model, first_seq, packets, scrub_counts)
    for event in case.get("ecc_words", []):
        block = event["block"]
        actions += [f"hold {hold_frame(packets, first_seq, block)}", f"drain {block}"]

        # Scrubbing stops while table errors are in place, so that every repair
        # and detection comes from a read of the unit and the counts are exact
        if any(spec["ram"] in ("plan", "delay") for spec in event["faults"]):
            actions.append(f"write {pmt_registers.SCRUB_INTERVAL:04x} 00000000")
        for spec in event["faults"]:
            actions += model.word_faults.add(((first_seq >> 5) + block) & 0x7FFFFFF, spec, [block] * config.beams)
        actions.append("resume")
    tile_fault = None
    if "window_fault" in case:
        model.word_faults.add_window(case["window_fault"], first_seq >> 5)
    if "tile_fault" in case:
        tile_fault = model.word_faults.add_tile(case["tile_fault"], first_seq >> 5)
    model.reorder.pool_timing = bool(case.get("pool_timing"))
    if "stall" in case:
        actions += consumer_stall(case["stall"], model, first_seq, packets)
    for event in case.get("descriptor_errors", []):
        actions += descriptor_event(event, model, first_seq, packets, scrub_counts)
    if "held_faults" in case:
        actions += held_event(case["held_faults"], model, first_seq, packets)
    frame_gap = case.get("frame_gap", 3)
    times = pmt_frames.frame_times(frames, frame_gap, CORE_PER_MAC_CYCLE)
    if "pause" in case:
        actions += stream_pause(case["pause"], packets, first_seq, times)
    coincidence_clean = None
    if case.get("coincidence_errors"):
        coincidence_clean = Model(config, net, tables["plan_words"], tables["delay_words"],
                                  first_seq).run(frames, times)
        for event in case["coincidence_errors"]:
            actions += coincidence_event(event, model, first_seq, packets, coincidence_clean)
    if case.get("trace"):
        model.trace = []
    records = model.run(frames, times)
    if case.get("commit", {}).get("poll"):
        actions = commit_poll_frames(actions, model, packets, first_seq, case["commit"], config)
    if case.get("log_ingest"):
        model.unit_log += [LogEntry(UNIT_ING, code, beam, info) for code, beam, info in model.ingest.entries]
    if config.coincidence_built:
        model.unit_log += [LogEntry(UNIT_COI, code, beam, info) for code, beam, info in model.coincidence.log]

        # Every double-bit error that a read finds is reported on the scrub port
        if model.coincidence.reports or case.get("coincidence_errors") or case.get("descriptor_errors"):
            scrub_counts[(UNIT_CSR, ECC_CORRECTED_COI, 0)] = 0
            scrub_counts[(UNIT_CSR, ECC_UNCORRECTABLE_COI, 0)] = model.coincidence.reports
            # Reports of two RAMs for one record can share one register block entry
            merged = any(event["ram"] == "map_chain" for event in case.get("coincidence_errors", []))
            model.unit_log += [LogEntry(UNIT_CSR, ECC_UNCORRECTABLE_CODE, 0, COI_SCRUB_PORT, subset=merged)] \
                * model.coincidence.reports
        # Records lost in pmt_coi never reach pmt_dma
        for beam in range(config.beams):
            lost = model.coincidence.counts.get((RECORDS_LOST, beam), 0)
            if lost:
                model.count(UNIT_DMA, 0 if config.host_ring_entries else 3, beam, -lost)
    for warning in model.reorder.ambiguous:
        print(f"warning: {warning}", file=sys.stderr)
    if case.get("pool_timing") and model.reorder.ambiguous:
        raise SystemExit("the case leaves pmt_nrm too little time to return buffers before a packet needs one")
    if "pause" in case and model.reorder.ambiguous:
        raise SystemExit("the pause leaves a beam timeout too close to a packet")

    # Beams the faults do not touch must match the fault-free run, apart from
    # the fields that depend on other beams. The fatal state touches every beam.
    if (dram_faults or model.word_faults.kinds or model.buffer_touched) and model.memory.fatal_seq() is None:
        clean = Model(config, net, tables["plan_words"], tables["delay_words"], first_seq).run(frames, times)
        touched = model.touched_beams()
        for beam in range(config.beams):
            if beam not in touched and own_fields(clean[beam]) != own_fields(records[beam]):
                raise SystemExit(f"beam {beam} is untouched by the faults but its records differ from the "
                                 "fault-free run")
        if touched and all(own_fields(clean[beam]) == own_fields(records[beam]) for beam in touched):
            raise SystemExit("the faults change no record, so the case cannot show containment")
        print(f"beams touched by the faults {sorted(touched)}, the others match the fault-free run")

    # Beams other than those named by the pmt_coi faults must match the
    # fault-free run in every field, and every named beam must differ
    if coincidence_clean is not None:
        touched = {event["beam"] for event in case["coincidence_errors"]}
        for beam in range(config.beams):
            differs = coincidence_clean[beam] != records[beam]
            if differs != (beam in touched):
                raise SystemExit(f"beam {beam} {'differs from' if differs else 'matches'} the fault-free run")
        for event in case["coincidence_errors"]:
            block = ((first_seq >> 5) + event["block"]) & BLOCK_MASK
            kept = [record for record in coincidence_clean[event["beam"]] if record["peak_seq"] >> 5 != block]
            if kept != [record for record in records[event["beam"]] if record["peak_seq"] >> 5 != block]:
                raise SystemExit(f"the {event['ram']} error changes records of beam {event['beam']} outside "
                                 f"block {event['block']}")
        print(f"beams {sorted(set(range(config.beams)) - touched)} match the fault-free run in every field")

    # Beams that no SRAM fault reaches must match the fault-free run, except
    # for the fields that depend on other beams
    sram_faults = "watch" in case or any(ram in WORD_RAMS for event in case.get("ecc", [])
                                         if event.get("bits", 2) == 2 for ram in event["rams"])
    if sram_faults:
        clean_case = {key: value for key, value in case.items() if key not in ("ecc", "watch", "pool_timing")}
        clean = build_case(clean_case, None, quiet=True)["records"]
        touched = {event["beam"] for event in case.get("watch", []) if event["ram"] != "rob_queue_copy"}
        touched |= {event["beam"] for event in case.get("ecc", []) if "cnd_table" in event["rams"]}
        if any(model.reorder.counts.get((5, beam)) for beam in range(config.beams)):
            touched = set(range(config.beams))
        for beam in sorted(set(range(config.beams)) - touched):
            if own_fields(clean[beam]) != own_fields(records[beam]):
                raise SystemExit(f"beam {beam} is untouched by the faults but its records differ from the "
                                 "fault-free run")
        print(f"beams {sorted(set(range(config.beams)) - touched) or 'none'} match the fault-free run")

    # Records whose host write fails never reach the ring
    host_lines = []
    if case.get("host_write_errors"):
        records = [list(beam_records) for beam_records in records]
        failed = [(error["beam"], records[error["beam"]][error["record"]], error["resp"])
                  for error in case["host_write_errors"]]
        for beam, record, resp in failed:
            records[beam].remove(record)
            model.count(UNIT_DMA, 0, beam, -1)
            model.count(UNIT_DMA, HOST_WRITE_ERROR, beam)
            model.unit_log.append(LogEntry(UNIT_DMA, HOST_WRITE_ERROR_CODE, beam, RESPONSES[resp] << 30,
                                           mask=HOST_RESPONSE_MASK))
            host_lines.append(f"{beam} {record['record_sequence']} {resp}")

    result = dict(records=records, pulses=pulses, spectra=spectra, noise=noise, band=band, model=model,
                  config=config)
    if folder is None:
        return result

    # Files
    os.makedirs(folder, exist_ok=True)
    beats = pmt_frames.write_beat_file(os.path.join(folder, "mac_beats.txt"), frames, frame_gap)
    writes = pre_writes + pmt_registers.configuration(net, config, plan_words, delay_words, first_seq >> 5)
    pmt_registers.write_file(os.path.join(folder, "registers.txt"), writes)
    if actions:
        with open(os.path.join(folder, "actions.txt"), "w") as handle:
            handle.write("".join(line + "\n" for line in actions))
    if "window_fault" in case and model.word_faults.window_line is None:
        raise SystemExit("the window-cache fault names no beam-block of the run")
    for name, line in (("window_fault.txt", model.word_faults.window_line), ("tile_fault.txt", tile_fault)):
        if line:
            with open(os.path.join(folder, name), "w") as handle:
                handle.write(line)
    with open(os.path.join(folder, "records.txt"), "w") as handle:
        for beam_records in records:
            for record in beam_records:
                handle.write(f"{pack_record(record):064x}\n")
    write_triggers(folder, model)
    summary = dict(
        case=case,
        size=size,
        frames=len(frames),
        beats=beats,
        register_writes=len(writes),
        records_per_beam=[len(beam_records) for beam_records in records],
        vetoed_per_beam=[sum(1 for record in beam_records if record["flags"] & 2) for beam_records in records],
        triggers=model.trigger_messages(),
        counters=model.counters(),
        pulses=[dataclasses.asdict(pulse) for pulse in pulses],
        host_ring_base=config.host_ring_base,
        host_ring_entries=config.host_ring_entries,
        timing_ambiguous=model.reorder.ambiguous,
    )
    if model.trace is not None:
        with open(os.path.join(folder, "trace.txt"), "w") as handle:
            handle.write("\n".join(model.trace) + "\n")
    counter_values = model.counter_values()
    counter_values.update(scrub_counts)
    if config.host_ring_entries:
        for beam in range(config.beams):
            for counter in (DMA_DROP_RING_FULL, DMA_DROP_FIFO_FULL):
                counter_values.setdefault((UNIT_DMA, counter, beam), 0)
    if case.get("ring_drops"):
        # Which records a full ring drops depends on host timing, so the
        # testbench checks pmt_dma's counters against the records it sees
        counter_values = {key: value for key, value in counter_values.items() if key[0] != UNIT_DMA}
    if sram_faults:
        for unit, ids in SRAM_FAULT_COUNTERS:
            for counter in ids:
                for beam in range(config.beams):
                    counter_values.setdefault((unit, counter, beam), 0)
    if dram_faults:
        write_fault_files(folder, model, counter_values)
    elif model.memory.ring_out_of_range:
        counter_values.update(model.memory.read_counts)
        write_log(folder, model.memory.log + model.unit_entries())
    elif model.unit_entries():
        write_log(folder, model.unit_entries())
    if model.buffer_touched:
        for beam in range(config.beams):
            counter_values.setdefault((UNIT_NRM, NRM_BUFFER_ECC, beam), 0)
    if host_lines:
        with open(os.path.join(folder, "host_faults.txt"), "w") as handle:
            handle.write("".join(line + "\n" for line in host_lines))
        for beam in range(config.beams):
            counter_values.setdefault((UNIT_DMA, HOST_WRITE_ERROR, beam), 0)
    if case.get("coincidence_errors"):
        with open(os.path.join(folder, "log_overflow.txt"), "w") as handle:
            handle.write(f"{model.coincidence.log_dropped}\n")
    elif "log_overflow" in case:
        with open(os.path.join(folder, "log_overflow.txt"), "w") as handle:
            handle.write(f"{case['log_overflow']}\n")
    with open(os.path.join(folder, "counters.txt"), "w") as handle:
        for (unit, counter, beam), value in sorted(counter_values.items()):
            handle.write(f"{unit} {counter} {beam} {value}\n")
    with open(os.path.join(folder, "summary.json"), "w") as handle:
        json.dump(summary, handle, indent=1, default=int)
    if not quiet:
        print(f"{len(frames)} frames, {beats} beats, {len(writes)} register writes, "
              f"records per beam {summary['records_per_beam']}, vetoed {summary['vetoed_per_beam']}, "
              f"trigger messages {len(summary['triggers'])}")
    result["summary"] = summary
    return result


# Flags that depend on other beams: vetoed and triggered
OTHER_BEAM_FLAGS = 0x06


def own_fields(records: List[dict]) -> List[dict]:
    """Records without the fields that other beams decide (coincidence count, veto, trigger)."""
    return [dict(record, coincidence_count=0, flags=record["flags"] & ~OTHER_BEAM_FLAGS) for record in records]


def write_triggers(folder: str, model: "Model"):
    with open(os.path.join(folder, "triggers.txt"), "w") as handle:
        if model.config.coincidence_built:
            for line in model.coincidence.message_lines():
                handle.write(line + "\n")


def main(argv=None) -> int:
    parser = argparse.ArgumentParser(description="Writes the files of one end-to-end test case.")
    parser.add_argument("case", help="test case description (JSON file)")
    parser.add_argument("folder", help="output folder")
    parser.add_argument("--size", choices=sorted(SIZES))
    parser.add_argument("--trace", action="store_true", help="write trace.txt, one line per beam-block")
    args = parser.parse_args(argv)
    with open(args.case) as handle:
        case = json.load(handle)
    if args.size:
        case["size"] = args.size
    if args.trace:
        case["trace"] = True
    build_case(case, args.folder)
    return 0


if __name__ == "__main__":
    sys.exit(main())
