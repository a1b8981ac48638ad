# =============================================================================
# pmt_registers.py : register writes that configure a test run
# =============================================================================

from typing import List, Tuple

# ------------------------------------------------------------------------------
# Register offsets
# ------------------------------------------------------------------------------
NET_MAC_LOW = 0x0080
NET_MAC_HIGH = 0x0084
NET_IP = 0x0088
NET_UDP_PORT = 0x008C
NET_PORT_VID = 0x0090
ROB_MAX_JUMP = 0x00A0
ROB_BEAM_TIMEOUT = 0x00A4
ROB_RESYNC_BEAMS = 0x00A8
MEM_INPUT_BASE_LOW = 0x00C0
MEM_INPUT_BASE_HIGH = 0x00C4
MEM_SUBBAND_BASE_LOW = 0x00C8
MEM_SUBBAND_BASE_HIGH = 0x00CC
MEM_RING_BLOCKS = 0x00D0
MEM_RESPONSE_TIMEOUT = 0x00D4
OUT_VETO_BEAMS = 0x0100
OUT_DECIDE_DEADLINE = 0x0104
OUT_TRIGGER_HOLDOFF = 0x0108
OUT_COINCIDENCE_BINS = 0x010C
RING_BASE_LOW = 0x0120
RING_BASE_HIGH = 0x0124
RING_ENTRIES = 0x0128
RING_CONSUMER = 0x0130
COMMIT_CONTROL = 0x0030
SCRUB_INTERVAL = 0x0014
COMMIT_BLOCK = 0x0034
PLAN_PAGE = 0x0180
DELAY_PAGE = 0x0184
SEARCH_BANK0 = 0x0200
SEARCH_STRIDE = 0x0020
CHANNEL_MASK0 = 0x0600
CHANNEL_MASK_STRIDE = 0x0080
BINDING_BASE = 0x0400
PLAN_WINDOW = 0x8000
DELAY_WINDOW = 0xC000

COMMIT_START = 1 << 0
COMMIT_NEW_EPOCH = 1 << 1


def search_words(normalize, detect) -> List[Tuple[int, int]]:
    """The four bank registers (offset, value) of one set of search settings."""
    return [
        (0x00, (normalize.mean_shift & 0xF) | ((normalize.variance_shift & 0xF) << 4)
         | ((normalize.clip_level & 0x7F) << 8) | ((normalize.zero_dm_enable & 1) << 16)),
        (0x04, (detect.candidate_threshold & 0xFFFF) | ((detect.trigger_threshold & 0xFFFF) << 16)),
        (0x08, (detect.min_valid_fraction & 0xFF) | ((detect.baseline_shift & 0xF) << 8)
         | ((detect.hold_limit & 0x3) << 12)),
        (0x0C, (detect.cluster_trial_gap & 0xFFFF) | ((detect.cluster_time_gap & 0xFF) << 16)),
        (0x10, normalize.initial_variance & 0xFFFFFFFF),
        (0x14, (detect.mean_reset & 0xFFFF) | ((detect.variance_reset & 0xFFFF) << 16)),
    ]


def mask_words(channel_mask: int, num_channels: int) -> List[Tuple[int, int]]:
    """Channel mask words (offset from the bank's mask base, value)."""
    return [(4 * word, (channel_mask >> (32 * word)) & 0xFFFFFFFF) for word in range(num_channels // 32)]


def table_writes(window: int, page_register: int, words: List[Tuple[int, int]]) -> List[Tuple[int, int]]:
    """Window writes of a table load, with a page write whenever the page changes."""
    writes = []
    page = None
    for address, data in words:
        if address >> 12 != page:
            page = address >> 12
            writes.append((page_register, page))
        writes.append((window + 4 * (address & 0xFFF), data))
    return writes


def configuration(net, config, plan_words, delay_words, first_block: int) -> List[Tuple[int, int]]:
    """Every write after reset: network, bindings, rings, coincidence, bank 1 settings and tables, commit."""
    writes = [
        (NET_MAC_LOW, net.station_mac & 0xFFFFFFFF),
        (NET_MAC_HIGH, net.station_mac >> 32),
        (NET_IP, net.station_ip),
        (NET_UDP_PORT, net.udp_port),
        (NET_PORT_VID, net.port_vid),
    ]

    # Bindings, VALID last
    for index, (vid, mac, first, last) in enumerate(net.bindings()):
        base = BINDING_BASE + 16 * index
        writes += [(base + 0x0, mac & 0xFFFFFFFF), (base + 0x4, mac >> 32), (base + 0x8, vid),
                   (base + 0xC, first | (last << 8) | (1 << 31))]

    # Reorder, DRAM, coincidence and host ring
    writes += [
        (ROB_MAX_JUMP, config.max_jump),
        (ROB_BEAM_TIMEOUT, config.beam_timeout),
        (ROB_RESYNC_BEAMS, config.resync_beams),
        (MEM_INPUT_BASE_LOW, config.input_ring_base & 0xFFFFFFFF),
        (MEM_INPUT_BASE_HIGH, config.input_ring_base >> 32),
        (MEM_SUBBAND_BASE_LOW, config.subband_ring_base & 0xFFFFFFFF),
        (MEM_SUBBAND_BASE_HIGH, config.subband_ring_base >> 32),
        (MEM_RING_BLOCKS, config.ring_blocks | (config.max_delay_blocks << 8)),
        (OUT_VETO_BEAMS, config.output.veto_beams),
        (OUT_DECIDE_DEADLINE, config.output.decide_deadline),
        (OUT_TRIGGER_HOLDOFF, config.output.trigger_holdoff),
        (OUT_COINCIDENCE_BINS, (config.output.time_shift & 0x3) | ((config.output.trial_shift & 0xF) << 8)),
        (MEM_RESPONSE_TIMEOUT, config.response_timeout),
        (RING_BASE_LOW, config.host_ring_base & 0xFFFFFFFF),
        (RING_BASE_HIGH, config.host_ring_base >> 32),
        (RING_CONSUMER, 0),
        (RING_ENTRIES, config.host_ring_entries),
    ]

    # Bank 1 settings and tables, committed from the first block with a new epoch
    writes += bank_writes(1, config, plan_words, delay_words, first_block, True)

    # A maximum delay lowered after the load leaves table reads beyond the guard
    if getattr(config, "max_delay_after_load", 0):
        writes.append((MEM_RING_BLOCKS, config.ring_blocks | (config.max_delay_after_load << 8)))
    return writes


def bank_writes(bank: int, config, plan_words, delay_words, block: int, new_epoch: bool) -> List[Tuple[int, int]]:
    """Settings and tables of the inactive bank, then its commit at block."""
    base = SEARCH_BANK0 + SEARCH_STRIDE * bank
    writes = [(base + offset, value) for offset, value in search_words(config.normalize, config.detect)]
    mask = CHANNEL_MASK0 + CHANNEL_MASK_STRIDE * bank
    writes += [(mask + offset, value) for offset, value in mask_words(config.normalize.channel_mask, config.channels)]
    writes += table_writes(PLAN_WINDOW, PLAN_PAGE, plan_words)
    writes += table_writes(DELAY_WINDOW, DELAY_PAGE, delay_words)
    writes += [(COMMIT_BLOCK, block & 0x7FFFFFF), (COMMIT_CONTROL, COMMIT_START | (COMMIT_NEW_EPOCH if new_epoch else 0))]
    return writes


def write_file(path: str, writes: List[Tuple[int, int]], append: bool = False):
    with open(path, "a" if append else "w") as handle:
        for address, data in writes:
            handle.write(f"{address:04x} {data & 0xFFFFFFFF:08x}\n")
