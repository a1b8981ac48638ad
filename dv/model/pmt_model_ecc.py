# =============================================================================
# pmt_model_ecc.py : double-bit errors in single words of working RAM
# =============================================================================
"""Double-bit errors written into one word of a working RAM.

Each fault names the word in the terms of the specification, and the model
turns it into the storage word that the testbench corrupts and into its
effect on the beam-blocks that read it. A fault is written while the stream
is held before block ``block`` (counted from the first block) and the
pipeline is drained, so the next read of the word belongs to that block.
Live faults in the stage-2 window cache are instead written between the
write of the word and the summation of its group, by the testbench's own
monitor of the window-read port.

================  ================================================================
ram               fields
================  ================================================================
nrm_statistics    beam, channel: the statistics word of the channel pair
box_history       beam, trial, held (1 for the word holding samples of the
                  previous beam-block, 2 for the one before), sample (0 to 31)
box_statistics    beam, trial
plan              address (an entry word of bank 1), copies ([0], [1] or [0, 1])
delay             group, subband, word (0 or 1), copies
window_cache      beam, block, group, subband (live; no block of its own)
tile              beam, block, tile (live): the beat of the tile's first subband
                  in the last spectrum of the block
================  ================================================================
"""

import dataclasses
from typing import Dict, List, Optional, Set, Tuple

import numpy as np

UNIT_NRM, UNIT_SB1, UNIT_SB2, UNIT_BOX = 3, 5, 6, 7
SB_ECC_CORRECTED, SB_ECC_UNCORRECTABLE, SB_TABLE_REPAIRS = 5, 6, 9
SB_DOUBLE_BIT_CODE, SB_REPAIRED_CODE = 0x04, 0x07
NRM_STATISTICS_ECC, NRM_STATISTICS_CODE = 5, 1
BOX_HISTORY_LOST, BOX_STATISTICS_RESET = 0, 1
BOX_HISTORY_CODE, BOX_STATISTICS_CODE = 1, 2
HISTORY_WORDS = 16
HISTORY_SAMPLES_PER_WORD = 4
TABLE_BANK = 1
SUBBAND_HEADER = 0x40
ENTRY_BASE = 0x80
CACHE_LANES = 32
CACHE_SLOTS = 3


@dataclasses.dataclass
class TableFault:
    first_block: int
    location: Tuple[int, int]      # (tile, subband) for the plan, (group, subband) for the delay table
    address: int
    copies: Tuple[int, ...]
    repaired: bool = False


class WordFaults:
    """Faults in single words, their storage words and their effects."""

    def __init__(self, config, plan_words, delay_words):
        self.config = config
        self.num_subbands = config.channels // 32
        self.num_groups = config.trials // 8
        self.plan_depth = 12 * config.channels
        self.plan_table = {address: data for address, data in plan_words}
        self.delay_table = {address: data for address, data in delay_words}
        self.statistics: Dict[int, List[Tuple[int, int]]] = {}
        self.per_block: Dict[Tuple[int, int], List[dict]] = {}
        self.plan: List[TableFault] = []
        self.delay: List[TableFault] = []
        self.window: Dict[Tuple[int, int], Set[int]] = {}
        self.tiles: Dict[Tuple[int, int], Set[int]] = {}
        self.window_spec: Optional[dict] = None
        self.window_line: Optional[str] = None
        self.touched: Set[int] = set()
        self.kinds: Set[str] = set()
        self.counts: Dict[Tuple[int, int, int], int] = {}
        self.log = []

    def _count(self, unit: int, counter: int, beam: int, amount: int = 1):
        key = (unit, counter, beam)
        self.counts[key] = self.counts.get(key, 0) + amount

    # --------------------------------------------------------------------------
    # Storage words
    # --------------------------------------------------------------------------
    def plan_location(self, address: int) -> Tuple[int, int]:
        """Subband and level of a plan entry word, from the subband headers."""
        for subband in range(self.num_subbands):
            header = self.plan_table[SUBBAND_HEADER + subband]
            word = header & 0xFFFF
            for level in range((header >> 16) & 0x7):
                while True:
                    if word == address:
                        return subband, level
                    ends = self.plan_table.get(word, 0) >> 27 & 1
                    word += 1
                    if ends:
                        break
        raise ValueError(f"plan address {address:#x} is no entry word of the loaded plan")

    def add(self, first_block: int, spec: dict, beam_blocks: List[int]) -> List[str]:
        """Registers one fault held before first_block; returns its inject steps."""
        ram = spec["ram"]
        self.kinds.add(ram)
        if ram == "nrm_statistics":
            beam, channel = spec["beam"], spec["channel"] & ~1
            self.statistics.setdefault(beam, []).append((first_block, channel))
            self.touched.add(beam)
            return [f"inject nrm_statistics 2 {beam * self.config.channels // 2 + channel // 2}"]
        if ram in ("box_history", "box_statistics"):
            beam, trial = spec["beam"], spec["trial"]
            self.per_block.setdefault((beam, first_block), []).append(spec)
            self.touched.add(beam)
            if ram == "box_statistics":
                return [f"inject box_statistics 2 {beam * self.config.trials + trial}"]

            # Beam-block n after reset writes half (n + 1) mod 2 of the trial's words
            written = beam_blocks[beam] - spec["held"]
            word = (written + 1) % 2 * HISTORY_WORDS // 2 + spec["sample"] // HISTORY_SAMPLES_PER_WORD
            return [f"inject box_history 2 {(beam * self.config.trials + trial) * HISTORY_WORDS + word}"]
        copies = tuple(spec.get("copies", (0, 1)))
        if ram == "plan":
            address = spec["address"]
            subband, level = self.plan_location(address)
            if subband % 4 or level == (self.plan_table[SUBBAND_HEADER + subband] >> 16 & 0x7) - 1:
                raise ValueError("a plan fault must lie in a lower level of the first subband of a tile, "
                                 "so that the whole tile is invalid")
            self.plan.append(TableFault(first_block, (subband // 4, subband), address, copies))
            if len(copies) == 2:
                self.touched.update(range(self.config.beams))
            word = TABLE_BANK * self.plan_depth + address
            return [f"inject plan_copy{copy} 2 {word}" for copy in copies]
        if ram == "delay":
            group, subband, part = spec["group"], spec["subband"], spec.get("word", 1)
            address = 2 * (group * self.num_subbands + subband) + part
            self.delay.append(TableFault(first_block, (group, subband), address, copies))
            if len(copies) == 2:
                self.touched.update(range(self.config.beams))
            word = TABLE_BANK * self.num_groups * self.num_subbands + group * self.num_subbands + subband
            name = ("delay_first", "delay_second")[part]
            return [f"inject {name}_copy{copy} 2 {word}" for copy in copies]
        raise ValueError(f"unknown RAM {ram} for a single-word fault")

    def add_tile(self, spec: dict, first_block: int) -> str:
        """Live tile-buffer fault in the beat of the tile's first subband for the block's last spectrum."""
        beam, tile = spec["beam"], spec["tile"]
        block = (first_block + spec["block"]) & 0x7FFFFFF
        self.kinds.add("tile")
        self.tiles.setdefault((beam, block), set()).add(tile)
        self.touched.add(beam)
        return f"{beam} {(32 * block + 31) & 0xFFFFFFFF:x} {tile} 0\n"

    def add_window(self, spec: dict, first_block: int):
        """Live window-cache fault; its request is known once stage 2 reaches the beam-block."""
        self.kinds.add("window_cache")
        self.window_spec = dict(spec, block=(first_block + spec["block"]) & 0x7FFFFFF)
        self.window.setdefault((spec["beam"], self.window_spec["block"]), set()).add(spec["group"])
        self.touched.add(spec["beam"])

    def window_request(self, beam: int, block: int, delays):
        """Testbench line of the window request and word to corrupt, at the faulted beam-block."""
        spec = self.window_spec
        if spec is None or (spec["beam"], spec["block"]) != (beam, block):
            return
        group, subband = spec["group"], spec["subband"]
        def window_start(each: int) -> int:
            start = 32 * block - int(delays.base[each, subband]) - 15
            return start - start % 16

        # Earlier groups of the block can ask for the same window of the subband
        align = (32 * block - int(delays.base[group, subband]) - 15) % 16
        first_seq = window_start(group) & 0xFFFFFFFF
        occurrence = sum(1 for each in range(group) if window_start(each) == window_start(group))

        # Window position 31 + a is read by every trial of the group. Its cache
        # address 2 (S q + s) + p div 32 depends on the slot q, which the
        # testbench takes from the request's tag.
        position = 31 + align
        self.window_line = (f"{beam} {subband} {first_seq:x} {position // 16} {position % CACHE_LANES} "
                            f"{position // CACHE_LANES} {block:x} {occurrence}\n")

    # --------------------------------------------------------------------------
    # Effects
    # --------------------------------------------------------------------------
    def statistics_channels(self, beam: int, seq: int) -> List[int]:
        """First channels of the words whose read for this spectrum finds the error."""
        found = [channel for block, channel in self.statistics.get(beam, []) if (seq >> 5) - block >= 0]
        if found:
            self.statistics[beam] = [(block, channel) for block, channel in self.statistics[beam]
                                     if (seq >> 5) - block < 0]
            self._count(UNIT_NRM, NRM_STATISTICS_ECC, beam)
            for channel in found:
                self.log.append((UNIT_NRM, NRM_STATISTICS_CODE, beam, (seq & 0xFFFF) << 16 | channel))
        return found

    def box_faults(self, beam: int, block: int, boxcar):
        """Arms the history and statistics faults of the beam-block at block."""
        for spec in self.per_block.pop((beam, block), []):
            if spec["ram"] == "box_history":
                # A word of the previous beam-block is read again by the next one
                reads, age = (2, 1) if spec["held"] == 1 else (1, 2)
                boxcar.history_word_faults[(beam, spec["trial"])] = [reads, age]
            else:
                boxcar.statistics_word_faults.add((beam, spec["trial"]))

    def box_results(self, beam: int, block: int, boxcar):
        for trial in boxcar.last_history_word_faults:
            self._count(UNIT_BOX, BOX_HISTORY_LOST, beam)
            self.log.append((UNIT_BOX, BOX_HISTORY_CODE, beam, trial << 16 | block & 0xFFFF))
        for trial in boxcar.last_statistics_faults:
            self._count(UNIT_BOX, BOX_STATISTICS_RESET, beam)
            self.log.append((UNIT_BOX, BOX_STATISTICS_CODE, beam, trial << 16 | block & 0xFFFF))

    def _table(self, unit: int, faults: List[TableFault], beam: int, block: int, bank: int) -> Set[int]:
        lost = set()
        for fault in faults:
            if bank != TABLE_BANK or ((block - fault.first_block) & 0x7FFFFFF) >= 1 << 26:
                continue
            if len(fault.copies) == 2:
                lost.add(fault.location[0])
                self._count(unit, SB_ECC_UNCORRECTABLE, 0)
                self.log.append((unit, SB_DOUBLE_BIT_CODE, beam, block & 0x7FFFFFF))
            elif not fault.repaired:
                fault.repaired = True
                self._count(unit, SB_TABLE_REPAIRS, 0)
                self._count(unit, SB_ECC_CORRECTED, 0)
                self.log.append((unit, SB_REPAIRED_CODE, 0, TABLE_BANK << 16 | fault.address))
        return lost

    def plan_tiles(self, beam: int, block: int, bank: int) -> Set[int]:
        """Tiles of the beam-block lost to a plan word with both copies in error."""
        # The word is read for both sources of several level-1 entries, and
        # the specification does not fix how often, so each read may log
        tiles = self.tiles.pop((beam, block), set())
        for _ in range(64 * len(tiles)):
            self.log.append((UNIT_SB1, SB_DOUBLE_BIT_CODE, beam, 1 << 28 | block & 0x7FFFFFF, 0xF7FFFFFF, True))
        return self._table(UNIT_SB1, self.plan, beam, block, bank) | tiles

    def delay_groups(self, beam: int, block: int, bank: int) -> Set[int]:
        """Trial groups of the beam-block lost to the delay table or the window cache."""
        # Every trial of the group reads the word, and each read may log
        groups = self.window.pop((beam, block), set())
        for _ in range(8 * len(groups)):
            self.log.append((UNIT_SB2, SB_DOUBLE_BIT_CODE, beam, 1 << 28 | block & 0x7FFFFFF, 0xF7FFFFFF, True))
        return self._table(UNIT_SB2, self.delay, beam, block, bank) | groups

    def counted_ids(self) -> List[Tuple[int, int, Optional[int]]]:
        """Counters to compare even where they stay zero: (unit, id, beam or None for every beam)."""
        ids = []
        for unit, faults in ((UNIT_SB1, self.plan), (UNIT_SB2, self.delay)):
            if faults:
                ids += [(unit, counter, 0) for counter in (SB_ECC_CORRECTED, SB_ECC_UNCORRECTABLE, SB_TABLE_REPAIRS)]
        if self.kinds & {"nrm_statistics"}:
            ids.append((UNIT_NRM, NRM_STATISTICS_ECC, None))
        if self.kinds & {"box_history", "box_statistics"}:
            ids += [(UNIT_BOX, BOX_HISTORY_LOST, None), (UNIT_BOX, BOX_STATISTICS_RESET, None)]
        return ids
