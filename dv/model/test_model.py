# =============================================================================
# test_model.py : self-test of the reference model on hand-computed cases
# =============================================================================

import os
import random
import sys
import tempfile

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "gen"))

import pmt_arith  # noqa: E402
import pmt_model_dd  # noqa: E402
import pmt_model  # noqa: E402
import pmt_model_coi  # noqa: E402
import pmt_model_detect  # noqa: E402
import pmt_model_mem  # noqa: E402
import pmt_model_nrm  # noqa: E402
import pmt_model_rob  # noqa: E402
import pmt_frames  # noqa: E402
import pmt_model_ing  # noqa: E402
import pmt_pulses  # noqa: E402
import pmt_tables  # noqa: E402


# ------------------------------------------------------------------------------
# Frames
# ------------------------------------------------------------------------------
def _ingest(net):
    bindings = [pmt_model_ing.Binding(True, vid, mac, first, last) for vid, mac, first, last in net.bindings()]
    return pmt_model_ing.Ingest(net.num_beams, 1, net.station_mac, net.station_ip, net.udp_port,
                                net.port_vid, bindings)


def test_frame_layout():
    net = pmt_frames.Network()
    frame, tuser = pmt_frames.build_frame(net, pmt_frames.Packet(2, 0, 0x01020304, bytes(range(256))))
    assert len(frame) == 314 and tuser == 0
    assert frame[12:14] == b"\x08\x00"
    assert frame[42:44] == b"\x50\x46"
    assert frame[44] == 1
    assert frame[46:48] == b"\x00\x02"
    assert frame[50:54] == b"\x01\x02\x03\x04"
    assert frame[54:56] == b"\x01\x00"
    assert frame[58:] == bytes(range(256))
    beats = pmt_frames.frame_beats(frame, 0)
    assert len(beats) == 40
    assert beats[0][0] & 0xFF == frame[0]
    assert beats[-1][1] == 0x03 and beats[-1][2] == 1


def test_tagged_frame():
    net = pmt_frames.Network(beam_vid=[None, 9, 0, None])
    frame, _ = pmt_frames.build_frame(net, pmt_frames.Packet(1, 0, 7, bytes(256)))
    assert len(frame) == 318 and frame[12:14] == b"\x81\x00" and frame[14:16] == b"\x00\x09"
    ingest = _ingest(net)
    for beam in range(4):
        assert ingest.receive(*pmt_frames.build_frame(net, pmt_frames.Packet(beam, 0, 7, bytes(256)))) is not None


def test_faults_dropped():
    net = pmt_frames.Network()
    ingest = _ingest(net)
    expected = {"fcs": "fcs", "truncate": "length", "extend": "length", "ip_checksum": "ip_checksum",
                "fragment_mf": "ip_header", "vid_reserved": "vid_reserved", "src_unbound": "admission",
                "vid_unbound": "admission", "magic": "beamformer_header", "udp_port": "udp"}
    for fault, reason in expected.items():
        packet = pmt_frames.Packet(1, 0, 5, bytes(256), fault=fault)
        assert ingest.classify(*pmt_frames.build_frame(net, packet))[0] == reason, fault


def test_source_move_and_priority_tag():
    net = pmt_frames.Network(beam_vid=[0, None, None, None])
    bindings = [pmt_model_ing.Binding(True, 1, net.beam_source_mac[0], 0, 1),
                pmt_model_ing.Binding(True, 1, 0x02_00_5E_30_00_00, 0, 3)]
    ingest = pmt_model_ing.Ingest(4, 1, net.station_mac, net.station_ip, net.udp_port, 1, bindings)
    # VID 0 is classified by the port VID, so entry 0 admits beam 0
    assert ingest.receive(*pmt_frames.build_frame(net, pmt_frames.Packet(0, 0, 1, bytes(256)))) is not None
    moved = pmt_frames.Packet(0, 0, 2, bytes(256), source_mac=0x02_00_5E_30_00_00)
    assert ingest.receive(*pmt_frames.build_frame(net, moved)) is not None
    assert ingest.source_moves == 1 and ingest.counts[(13, 0)] == 1
    # Beam 2 is covered by entry 1 only; its first frame is no move
    assert ingest.receive(*pmt_frames.build_frame(net, pmt_frames.Packet(2, 0, 2, bytes(256)))) is None
    assert ingest.counts[(12, 2)] == 1


def test_beat_file_round_trip():
    net = pmt_frames.Network()
    frames = [pmt_frames.build_frame(net, pmt_frames.Packet(beam, 0, 3, bytes([beam]) * 256)) for beam in range(4)]
    with tempfile.TemporaryDirectory() as folder:
        path = os.path.join(folder, "mac_beats.txt")
        pmt_frames.write_beat_file(path, frames, beat_gap_probability=0.2, rng=random.Random(1))
        assert pmt_frames.read_beat_file(path) == frames


# ------------------------------------------------------------------------------
# Pulses
# ------------------------------------------------------------------------------
def test_pulse_recovered():
    rng = np.random.default_rng(5)
    band = pmt_pulses.Band.edges(1200.0, 1500.0, 256)
    pulse = pmt_pulses.Pulse(0, 60, 8, 300, 25.0)
    spectra, noise = pmt_pulses.make_spectra(600, 1, 256, [pulse], band, rng)
    snr, trial, width, sample = pmt_pulses.brute_force(spectra, noise, band, pulse, 128)
    assert abs(trial - 60) <= 1 and width == 8 and sample == 307
    assert 20.0 < snr < 30.0


def test_band_lead():
    band = pmt_pulses.Band.edges(1200.0, 1500.0, 256)
    lead = band.lead(100)
    assert lead[0] == 1 and lead[-1] == 200
    assert np.all(np.diff(lead) >= 0)


def test_tables_match_dispersion():
    band = pmt_pulses.Band.edges(1200.0, 1500.0, 256)
    tables = pmt_tables.build_tables(1200.0, 1500.0, 256, 128)
    realized = pmt_tables.realized_delays(tables["plan_words"], tables["delay_words"], 256, 128)
    exact = np.stack([band.lead(trial) for trial in range(128)])
    error = np.abs(realized - exact)
    # Eight trials share a coarse series, which spans up to 1.1 samples of sweep in the lowest subband
    assert error.max() <= 2 and error.mean() < 0.3, (error.max(), error.mean())


# ------------------------------------------------------------------------------
# Stage 1 against a direct reading of the plan semantics
# ------------------------------------------------------------------------------
def _plan_reference(plan, subband, history, values):
    """Scalar P_l,p[t] by recursion; values[c][t] is a sample or None (flagged)."""
    levels = plan.subbands[subband]
    cache = {}

    def read(level, index, u):
        if level == 0:
            if index >= 32 or u < -history or u > 31:
                return (0, 0)
            value = values[index].get(u)
            return (0, 0) if value is None else (value, 1)
        entries = levels[level - 1]
        if index >= len(entries.a) or u < 32 - 16 * int(entries.r[index]) or u > 31:
            return (0, 0)
        key = (level, index, u)
        if key not in cache:
            first = read(level - 1, int(entries.a[index]), u)
            second = read(level - 1, int(entries.b[index]), u - int(entries.d[index]))
            cache[key] = (first[0] + second[0], first[1] + second[1])
        return cache[key]

    top = len(levels)
    return [[read(top, k, t) for t in range(32)] for k in range(min(len(levels[-1].a), 128))]


def test_fdmt_matches_plan_semantics():
    tables = pmt_tables.build_tables(1200.0, 1500.0, 256, 128)
    plan = pmt_model_dd.load_plan(tables["plan_words"], 256, pmt_tables.plan_budget(256))
    assert plan is not None
    rng = np.random.default_rng(2)
    for subband in (0, 5):
        history = plan.histories[subband // 4]
        span = pmt_model_dd.SPAN
        samples = rng.integers(-127, 128, (32, span))
        samples[rng.random((32, span)) < 0.1] = -128
        values = [{t: int(samples[c, t + 160]) for t in range(-history, 32) if samples[c, t + 160] != -128}
                  for c in range(32)]
        valid = samples != -128
        times = np.arange(span) - 160
        valid &= times[None, :] >= -history
        coarse_sum, coarse_count = pmt_model_dd.fdmt_subband(plan, subband, np.where(valid, samples, 0),
                                                             valid.astype(np.int64))
        reference = _plan_reference(plan, subband, history, values)
        assert coarse_sum.shape[0] == len(reference)
        for k, series in enumerate(reference):
            for t, (total, count) in enumerate(series):
                assert coarse_count[k, t] == count, (subband, k, t)
                assert coarse_sum[k, t] == min(max((total + 4) >> 3, -512), 511), (subband, k, t)


def test_fdmt_follows_dispersion():
    tables = pmt_tables.build_tables(1200.0, 1500.0, 256, 128)
    plan = pmt_model_dd.load_plan(tables["plan_words"], 256, pmt_tables.plan_budget(256))
    realized = pmt_tables.realized_delays(tables["plan_words"], tables["delay_words"], 256, 128)
    span = pmt_model_dd.SPAN
    for subband in range(8):
        for group, end in [(group, end) for group in range(16) for end in (0, 31)]:
            # Impulses along the delays of the group's first trial, ending at t = end on channel 0
            k = tables["coarse"][group][subband]
            delays = realized[8 * group, 32 * subband:32 * subband + 32] - realized[8 * group, 32 * subband]
            samples = np.zeros((32, span), dtype=np.int64)
            for c in range(32):
                samples[c, end - delays[c] + 160] = 8
            coarse_sum, _ = pmt_model_dd.fdmt_subband(plan, subband, samples, np.ones((32, span), dtype=np.int64))
            assert coarse_sum[k, end] == 32, (subband, group, end, coarse_sum[k, end])


# ------------------------------------------------------------------------------
# Normalization
# ------------------------------------------------------------------------------
def test_normalize_seed_then_one_sigma():
    normalize = pmt_model_nrm.Normalize(1, 256)
    settings = pmt_model_nrm.NormalizeSettings()
    valid = np.ones(256, dtype=bool)
    first = normalize.spectrum(0, np.full(256, 100, dtype=np.uint8), valid, True, settings)
    assert np.all(first == 0)
    # d = 16 * 2^16, e = 4096, W = 2^24 gives m = 32756, s = 12, z0 = (4096 * 32756 + 2^22) >> 23 = 16
    second = normalize.spectrum(0, np.full(256, 116, dtype=np.uint8), valid, False, settings)
    assert np.all(second == 16)
    assert normalize.mean[0, 0] == 100 * 65536 + (16 * 65536 >> 6) and normalize.variance[0, 0] == 1 << 24
    # Zero-DM: every channel at +16 codes gives zdm = (16 * 256 * 65536 + 2^23) >> 24 = 16
    normalize = pmt_model_nrm.Normalize(1, 256)
    settings = pmt_model_nrm.NormalizeSettings(zero_dm_enable=1, channel_mask=1 << 255)
    normalize.spectrum(0, np.full(256, 100, dtype=np.uint8), valid, True, settings)
    third = normalize.spectrum(0, np.full(256, 116, dtype=np.uint8), valid, False, settings)
    # 255 valid channels: zdm = (16 * 255 * R[255] + 2^23) >> 24 with R[255] = 65793
    assert pmt_model_nrm.reciprocal(255) == 65793
    assert np.all(third[:255] == 16 - ((16 * 255 * 65793 + (1 << 23)) >> 24)) and third[255] == -128


# ------------------------------------------------------------------------------
# Reorder window
# ------------------------------------------------------------------------------
class _Packet:
    def __init__(self, beam, seq, block=0):
        self.beam, self.seq, self.block, self.data = beam, seq & 0xFFFFFFFF, block, bytes([beam]) * 256


def _feed(rob, packets):
    out = []
    for beam, seq in packets:
        out += rob.receive(_Packet(beam, seq))
    return out


def test_rob_start_and_loss():
    rob = pmt_model_rob.Reorder(4, 1, 128, 2)
    # The first two packets are outside; the second completes the quorum at block boundary 0
    tokens = _feed(rob, [(0, 0), (1, 0), (2, 0), (3, 0)])
    assert [(token.beam, token.seq, token.epoch_start, token.has_buffer) for token in tokens] == \
        [(2, 0, True, True), (3, 0, True, True)]
    assert rob.counts[(pmt_model_rob.OUTSIDE, 0)] == 1 and rob.counts[(pmt_model_rob.STREAM_RESYNC, 1)] == 1
    # Beam 2 loses spectrum 5; its later slots wait until the time base is 16 past it
    stream = [(beam, seq) for seq in range(1, 21) for beam in range(4) if (beam, seq) != (2, 5)]
    tokens = _feed(rob, stream)
    assert [token.seq for token in tokens if token.beam == 2] == [1, 2, 3, 4]
    assert [(token.seq, token.epoch_start) for token in tokens if token.beam == 0][:2] == [(0, True), (1, False)]
    tokens = _feed(rob, [(0, 21), (1, 21)])
    beam2 = [token for token in tokens if token.beam == 2]
    assert [token.seq for token in beam2] == list(range(5, 21)) and not beam2[0].has_buffer
    # A duplicate held behind a hole is dropped; one behind the head is late
    _feed(rob, [(2, 23), (2, 23), (3, 21), (0, 3)])
    assert rob.counts[(pmt_model_rob.DUPLICATE, 2)] == 1 and rob.counts[(pmt_model_rob.LATE, 0)] == 1


def test_rob_ahead_and_resync():
    rob = pmt_model_rob.Reorder(4, 1, 64, 2)
    _feed(rob, [(beam, seq) for seq in range(0, 40) for beam in range(4)])
    # One beam 20 ahead of the time base is dropped as ahead
    _feed(rob, [(1, 59)])
    assert rob.counts[(pmt_model_rob.AHEAD, 1)] == 1
    # The whole stream jumps by 1000: two consistent outside packets resynchronize at 1056
    tokens = _feed(rob, [(0, 1040), (3, 1050)])
    assert rob.time_base == 1055 and all(state.head == 1056 for state in rob.beams)
    # Every window is flushed, 16 slots from head 40, as they are
    assert sorted({token.seq for token in tokens}) == list(range(40, 56))
    tokens = _feed(rob, [(beam, 1056) for beam in range(4)])
    assert all(token.epoch_start and token.seq == 1056 for token in tokens) and len(tokens) == 4


def test_rob_lost_beam_rejoins_at_block():
    rob = pmt_model_rob.Reorder(4, 1, 128, 2, beam_timeout=1000)
    tokens = []
    for seq in range(0, 80):
        for beam in range(4):
            if beam == 2 and 20 <= seq < 50:
                continue
            tokens += rob.receive(_Packet(beam, seq), now=100.0 * (4 * seq + beam))
    assert rob.counts[(pmt_model_rob.BEAM_LOST, 2)] == 1
    # Back at 50, the beam drops 50..63 and rejoins at the block boundary 64 with an epoch start
    assert rob.counts[(pmt_model_rob.REJOIN_DROP, 2)] == 14
    beam2 = [token for token in tokens if token.beam == 2]
    assert [token.seq for token in beam2] == list(range(0, 80))
    assert [token.seq for token in beam2 if token.epoch_start] == [0, 64]
    assert all(not token.has_buffer for token in beam2 if 20 <= token.seq < 64)


def test_rob_pool_overrun_while_stalled():
    rob = pmt_model_rob.Reorder(4, 1, 128, 2)
    _feed(rob, [(beam, seq) for seq in range(0, 20) for beam in range(4)])
    # With pmt_nrm stalled, spectra 20 to 36 of every beam hold all 68 buffers in the queue
    rob.stall_consumer(True)
    tokens = _feed(rob, [(beam, seq) for seq in range(20, 37) for beam in range(4)])
    assert len(tokens) == 68 and all(token.has_buffer for token in tokens)
    assert not any(rob.counts.get((pmt_model_rob.OVERRUN, beam)) for beam in range(4))
    # Spectrum 37 finds none on any beam, and its slot leaves flagged once the stall has ended
    _feed(rob, [(beam, 37) for beam in range(4)])
    assert all(rob.counts[(pmt_model_rob.OVERRUN, beam)] == 1 for beam in range(4))
    rob.stall_consumer(False)
    tokens = _feed(rob, [(beam, seq) for seq in range(38, 54) for beam in range(4)])
    assert [(token.seq, token.has_buffer) for token in tokens if token.beam == 3][:2] == [(37, False), (38, True)]
    assert all(rob.counts[(pmt_model_rob.OVERRUN, beam)] == 1 for beam in range(4))


def test_rob_queue_errors():
    rob = pmt_model_rob.Reorder(4, 1, 128, 2)
    rob.queue_errors[(1, 12)] = 1
    rob.queue_errors[(2, 13)] = 2
    tokens = _feed(rob, [(beam, seq) for seq in range(0, 20) for beam in range(4)])
    # Each dropped entry's slot leaves flagged in its place, every other slot with its data
    for beam in range(4):
        seqs = [token.seq for token in tokens if token.beam == beam]
        assert seqs == list(range(seqs[0], 20))
    # Beams 0 and 1 start at 0 with their outside packets missing
    flagged = {(token.beam, token.seq) for token in tokens if not token.has_buffer}
    assert flagged == {(0, 0), (1, 0), (1, 12), (2, 13)}
    # One copy readable: counted on the entry's beam; both lost: beam 0 and a repair
    assert rob.counts[(pmt_model_rob.QUEUE_ERROR, 1)] == 1 and rob.counts[(pmt_model_rob.QUEUE_ERROR, 0)] == 1
    assert sorted(rob.queue_log) == [(pmt_model_rob.LOG_QUEUE_ERROR, 0, pmt_model_rob.BOTH_LOST),
                                     (pmt_model_rob.LOG_QUEUE_ERROR, 1, pmt_model_rob.FROM_COPY),
                                     (pmt_model_rob.LOG_BUFFER_RECOVERED, 0, 1)]
    # The pool stays whole: 60 buffers behind a spectrum lost on every beam, no overrun
    _feed(rob, [(beam, seq) for seq in range(21, 36) for beam in range(4)])
    assert not any(rob.counts.get((pmt_model_rob.OVERRUN, beam)) for beam in range(4))


def test_rob_quorum_of_live_beams():
    rob = pmt_model_rob.Reorder(4, 1, 128, 3, beam_timeout=1000)
    now = 0.0
    tokens = []
    for seq in range(0, 11):
        for beam in range(4 if seq < 8 else 2):
            now += 100
            tokens += rob.receive(_Packet(beam, seq), now=now)
    # Beams 2 and 3 are silent past their timeout, so the quorum in force is 2
    now += 2000
    for seq in range(11, 60):
        for beam in range(2):
            now += 100
            tokens += rob.receive(_Packet(beam, seq), now=now)
    assert rob.time_base == 59 and not rob.ambiguous
    assert all(rob.counts[(pmt_model_rob.BEAM_LOST, beam)] == 1 for beam in (2, 3))
    assert not any(rob.counts.get((pmt_model_rob.AHEAD, beam)) for beam in range(4))
    assert [token.seq for token in tokens if token.beam == 0] == list(range(60))
    beam2 = [token for token in tokens if token.beam == 2]
    assert [token.seq for token in beam2] == list(range(44))
    assert [token.seq for token in beam2 if token.has_buffer] == list(range(1, 8))


def test_rob_one_beam_ahead_of_a_live_quorum():
    rob = pmt_model_rob.Reorder(4, 1, 128, 2)
    _feed(rob, [(beam, seq) for seq in range(0, 40) for beam in range(4)])
    _feed(rob, [(1, seq) for seq in range(40, 60)])
    assert rob.time_base == 39 and rob.counts[(pmt_model_rob.AHEAD, 1)] == 4


def _timed(rob, packets, now, gap=150.0):
    out = []
    for beam, seq in packets:
        now += gap
        out += rob.receive(_Packet(beam, seq), now=now)
    return out, now


def test_rob_lost_beam_ahead_moves_no_time_base():
    rob = pmt_model_rob.Reorder(4, 1, 128, 2, beam_timeout=10000)
    tokens, now = _timed(rob, [(beam, seq) for seq in range(8) for beam in range(4)], 0.0)
    more, now = _timed(rob, [(0, seq) for seq in range(8, 16)], now)
    tokens += more

    # Beams 1 to 3 are lost when beam 0 goes on, and beam 2 returns 56 ahead
    stream = [(0, seq) for seq in range(16, 48)]
    for index in range(4):
        stream.insert(2 * index + 1, (2, 72 + index))
    more, now = _timed(rob, stream, now + 9300)
    tokens += more
    assert all(rob.counts[(pmt_model_rob.BEAM_LOST, beam)] == 1 for beam in (1, 2, 3))
    assert rob.counts[(pmt_model_rob.AHEAD, 2)] == 4 and not rob.counts.get((pmt_model_rob.LATE, 0))
    assert rob.time_base == 47 and not rob.ambiguous
    beam0 = [token for token in tokens if token.beam == 0]
    assert [token.seq for token in beam0] == list(range(48))
    assert [token.seq for token in beam0 if not token.has_buffer] == [0]


def test_rob_time_base_falls_to_the_live_quorum():
    # Quorum 3 with beams 2 and 3 lost, and quorum 4 with beam 3 lost
    for quorum, live in ((3, 2), (4, 3)):
        rob = pmt_model_rob.Reorder(4, 1, 128, quorum, beam_timeout=16000)
        tokens, now = _timed(rob, [(beam, seq) for seq in range(8) for beam in range(4)], 0.0)
        more, now = _timed(rob, [(beam, seq) for seq in range(8, 27) for beam in range(live)], now)
        tokens += more
        assert rob.time_base == 7
        assert all(rob.counts[(pmt_model_rob.AHEAD, beam)] == 3 for beam in range(live))

        # Beam 0 first after the loss: T moves to 26, which every live beam has reached
        more, now = _timed(rob, [(0, 27)], now + 12500)
        tokens += more
        assert rob.time_base == 26 and rob.counts[(pmt_model_rob.WRITTEN, 0)] == 24
        stream = [(beam, seq) for seq in range(27, 60) for beam in range(live) if (beam, seq) != (0, 27)]
        more, now = _timed(rob, stream, now)
        tokens += more
        assert rob.time_base == 59 and not rob.ambiguous
        assert all(rob.counts[(pmt_model_rob.BEAM_LOST, beam)] == 1 for beam in range(live, 4))
        assert all(rob.counts[(pmt_model_rob.AHEAD, beam)] == 3 for beam in range(live))
        assert not any(rob.counts.get((pmt_model_rob.LATE, beam)) for beam in range(4))
        beam0 = [token for token in tokens if token.beam == 0]
        assert [token.seq for token in beam0] == list(range(60))
        assert [token.seq for token in beam0 if not token.has_buffer] == [0, 24, 25, 26]


def test_rob_time_base_stays_within_a_window_of_the_packet():
    rob = pmt_model_rob.Reorder(4, 1, 128, 3, beam_timeout=2000)
    _, now = _timed(rob, [(beam, seq) for seq in range(8) for beam in range(4)], 0.0, 100.0)

    # Beams 0 and 1 run ahead of T = 7 while the silent beams 2 and 3 still count
    stream = [(beam, seq) for seq in range(8, 19) for beam in range(2)]
    stream += [(0, seq) for seq in range(19, 24)] + [(1, 19)]
    _, now = _timed(rob, stream, now, 40.0)
    _, now = _timed(rob, [(0, seq) for seq in range(24, 41)], now, 10.0)
    assert rob.time_base == 7 and rob.counts[(pmt_model_rob.AHEAD, 0)] == 17

    # Once they are lost, beam 1's reach of 19 lies more than a window behind 41, and T stays
    _, now = _timed(rob, [(0, 41)], now + 1000.0)
    assert all(rob.counts[(pmt_model_rob.BEAM_LOST, beam)] == 1 for beam in (2, 3))
    assert rob.time_base == 7 and rob.counts[(pmt_model_rob.AHEAD, 0)] == 18
    _, now = _timed(rob, [(1, 20)], now)
    assert rob.time_base == 20 and rob.counts[(pmt_model_rob.WRITTEN, 1)] == 20 and not rob.ambiguous


def _outage(rob, order=(0, 1, 2, 3)):
    """Spectra 0 to 7 on every beam, then silence until every beam is lost."""
    tokens, now = _timed(rob, [(beam, seq) for seq in range(8) for beam in order], 0.0, 100.0)
    return tokens, now + 2000.0


def test_rob_returning_beams_count():
    rob = pmt_model_rob.Reorder(4, 1, 128, 2, beam_timeout=1000)
    tokens, now = _outage(rob)

    # Beam 0 back first sets T and rejoins at 32 while its start at 0 is unsent
    more, now = _timed(rob, [(0, 20)], now)
    tokens += more
    assert all(rob.counts[(pmt_model_rob.BEAM_LOST, beam)] == 1 for beam in range(4))
    assert rob.time_base == 20 and rob.beams[0].rejoin == 32 and rob.provisional

    # Beam 2 back 40 ahead: OUTSIDE while beam 0 alone carries T, AHEAD once beam 1 returns too
    more, now = _timed(rob, [(2, 60), (1, 20), (2, 61), (3, 20)], now)
    tokens += more
    assert rob.counts[(pmt_model_rob.OUTSIDE, 2)] == 1 and rob.counts[(pmt_model_rob.AHEAD, 2)] == 1
    assert rob.time_base == 20 and not rob.provisional

    # The returning beams carry T and are written from R, each with an epoch start there
    more, now = _timed(rob, [(beam, seq) for seq in range(21, 50) for beam in (0, 1, 3)], now)
    tokens += more
    assert rob.time_base == 49 and not rob.ambiguous
    assert not any(rob.counts.get((pmt_model_rob.LATE, beam)) for beam in range(4))
    for beam in (0, 1, 3):
        assert [token.seq for token in tokens if token.beam == beam and token.epoch_start] == [0, 32]
        assert rob.counts[(pmt_model_rob.REJOIN_DROP, beam)] == 12
    assert [token.seq for token in tokens if token.beam == 2 and token.epoch_start] == [0]


def test_rob_returning_beam_falls_silent():
    rob = pmt_model_rob.Reorder(4, 1, 128, 2, beam_timeout=1000)
    _, now = _outage(rob)

    # Beam 0 returns and falls silent, so beam 1 20 ahead is OUTSIDE
    _, now = _timed(rob, [(0, 20), (1, 40)], now)
    assert rob.time_base == 20 and rob.counts[(pmt_model_rob.OUTSIDE, 1)] == 2

    # Past the timeout beam 0 no longer returns, every beam counts and beam 1 moves T
    _, now = _timed(rob, [(1, 41)], now + 1500.0)
    assert rob.time_base == 41 and rob.beams[1].rejoin == 64 and rob.provisional and not rob.ambiguous


def test_rob_slipped_beam_first():
    rob = pmt_model_rob.Reorder(4, 1, 128, 3, beam_timeout=1000)
    tokens, now = _outage(rob, (1, 2, 3, 0))

    # Beam 1 30 ahead sets T. Its step to 51 clears only its own outside record,
    # so beams 2 and 3, OUTSIDE behind their heads, resynchronize at 32.
    more, now = _timed(rob, [(1, 50), (2, 20), (1, 51), (3, 20)], now)
    tokens += more
    assert rob.counts[(pmt_model_rob.STREAM_RESYNC, 3)] == 2 and rob.time_base == 31
    assert all(state.head == 32 for state in rob.beams)

    # LATE packets before 32 keep beams 0, 2 and 3 alive past the timeout, and beam 1 is AHEAD
    more, now = _timed(rob, [(beam, seq) for seq in range(21, 64) for beam in (2, 3, 0)] + [(1, 90)], now)
    tokens += more
    assert rob.time_base == 63 and rob.counts[(pmt_model_rob.AHEAD, 1)] == 1 and not rob.ambiguous
    assert [rob.counts[(pmt_model_rob.BEAM_LOST, beam)] for beam in range(4)] == [1, 2, 1, 1]
    for beam in (0, 2, 3):
        assert rob.counts[(pmt_model_rob.LATE, beam)] == 11
        assert [token.seq for token in tokens if token.beam == beam and token.has_buffer][-32:] == list(range(32, 64))
        assert [token.seq for token in tokens if token.beam == beam and token.epoch_start] == [0, 32]


def test_rob_provisional_until_quorum_carries():
    rob = pmt_model_rob.Reorder(4, 1, 128, 3, beam_timeout=1000)
    tokens, now = _outage(rob, (1, 2, 3, 0))

    # Beam 1 back at a block boundary is live at once, and T stays provisional
    more, now = _timed(rob, [(1, 64)], now)
    tokens += more
    assert rob._live(1) and rob.provisional and rob.time_base == 64

    # Beams 2 and 3 behind their heads still resynchronize, and slot 64 of beam 1 ends the old epoch
    more, now = _timed(rob, [(1, 65), (2, 40), (3, 40)], now)
    tokens += more
    assert rob.counts[(pmt_model_rob.STREAM_RESYNC, 3)] == 2 and not rob.provisional
    assert all(state.head == 64 for state in rob.beams) and rob.beams[1].marks == [64]
    assert [(token.seq, token.epoch_start, token.has_buffer) for token in tokens if token.beam == 1][-2:] == \
        [(64, True, True), (65, False, True)]


def test_rob_rejoin_needs_a_free_mark():
    rob = pmt_model_rob.Reorder(4, 1, 128, 2, beam_timeout=1000)
    _, now = _outage(rob)
    _, now = _timed(rob, [(0, 20)], now)

    # Both marks of beam 1 in use, set by hand because only stalled slot tokens
    # hold them so long: its packets are REJOIN_DROP and it stays lost
    rob.beams[1].marks = [96, 128]
    _, now = _timed(rob, [(1, 21), (1, 32)], now)
    assert rob.beams[1].lost and rob.beams[1].rejoin is None
    assert rob.counts[(pmt_model_rob.REJOIN_DROP, 1)] == 2


def test_rob_lost_beams_do_not_resynchronize():
    rob = pmt_model_rob.Reorder(4, 1, 128, 2, beam_timeout=1000)
    _, now = _timed(rob, [(beam, seq) for seq in range(8) for beam in range(4)], 0.0, 100.0)
    _, now = _timed(rob, [(beam, seq) for seq in range(8, 21) for beam in range(2)], now, 100.0)
    assert all(rob.counts[(pmt_model_rob.BEAM_LOST, beam)] == 1 for beam in (2, 3))

    # Two lost beams agree on 1000, but only the live beams 0 and 1 resynchronize
    _, now = _timed(rob, [(2, 1000), (3, 1000), (0, 1001)], now, 100.0)
    assert rob.time_base == 20 and rob.counts[(pmt_model_rob.STREAM_RESYNC, 1)] == 1
    _, now = _timed(rob, [(1, 1002)], now, 100.0)
    assert rob.counts[(pmt_model_rob.STREAM_RESYNC, 1)] == 2 and rob.time_base == 1023


def test_rob_lost_beam_bridges_no_resync():
    rob = pmt_model_rob.Reorder(4, 1, 128, 2, beam_timeout=1000)
    _, now = _timed(rob, [(beam, seq) for seq in range(8) for beam in range(4)], 0.0, 100.0)
    _, now = _timed(rob, [(beam, seq) for seq in range(8, 21) for beam in range(2)], now, 100.0)
    assert all(rob.counts[(pmt_model_rob.BEAM_LOST, beam)] == 1 for beam in (2, 3))

    # Beams 0 and 1 are 200 apart, and lost beam 2 between them only records its sequence
    _, now = _timed(rob, [(0, 1020), (1, 1220), (2, 1120), (1, 1221)], now, 100.0)
    assert rob.time_base == 20 and rob.beams[2].outside == 1120
    assert [rob.counts.get((pmt_model_rob.STREAM_RESYNC, beam), 0) for beam in range(4)] == [0, 1, 0, 0]
    _, now = _timed(rob, [(0, 1222)], now, 100.0)
    assert rob.counts[(pmt_model_rob.STREAM_RESYNC, 0)] == 1 and rob.time_base == 1247
    assert not any(state.lost for state in rob.beams) and not rob.ambiguous


def _lose_beam3(rob):
    tokens, now = _timed(rob, [(beam, seq) for seq in range(8) for beam in range(4)], 0.0, 100.0)
    more, now = _timed(rob, [(beam, seq) for seq in range(8, 16) for beam in range(3)], now, 100.0)
    assert rob.counts[(pmt_model_rob.BEAM_LOST, 3)] == 1 and rob.time_base == 15
    return tokens + more, now


def test_rob_time_base_window_step():
    rob = pmt_model_rob.Reorder(4, 1, 128, 2, beam_timeout=1000)
    tokens, now = _lose_beam3(rob)

    # Reaches 18, 24 and 29 take T to 24
    more, now = _timed(rob, [(0, 18), (1, 24), (2, 29)], now, 100.0)
    tokens += more
    assert rob.time_base == 24 and [token.seq for token in tokens if token.beam == 3] == list(range(9))

    # Beam 2 at 29 is 17 behind 46, so T stays; beam 0 at 31 then pairs with it
    _, now = _timed(rob, [(0, 46)], now, 100.0)
    assert rob.time_base == 24 and rob.counts[(pmt_model_rob.AHEAD, 0)] == 1
    more, now = _timed(rob, [(0, 31)], now, 100.0)
    tokens += more
    assert rob.time_base == 29 and [token.seq for token in tokens if token.beam == 3] == list(range(14))

    # 16 past T is written, 17 past T is AHEAD, and neither moves T
    _, now = _timed(rob, [(0, 45), (0, 46)], now, 100.0)
    assert rob.time_base == 29 and rob.counts[(pmt_model_rob.AHEAD, 0)] == 2
    assert rob.counts[(pmt_model_rob.WRITTEN, 0)] == 18
    more, now = _timed(rob, [(1, 46)], now, 100.0)
    tokens += more
    assert rob.time_base == 46 and not rob.counts.get((pmt_model_rob.AHEAD, 1))
    assert [token.seq for token in tokens if token.beam == 3] == list(range(31)) and not rob.ambiguous


def test_rob_rejoining_beam_counts_once_live():
    rob = pmt_model_rob.Reorder(4, 1, 128, 2, beam_timeout=1000)
    _, now = _lose_beam3(rob)

    # Beam 3 starts its rejoin at 20 (R = 32) and would pair with beam 0 there
    _, now = _timed(rob, [(0, 20), (3, 20), (0, 36)], now, 100.0)
    assert rob.beams[3].rejoin == 32 and rob.counts[(pmt_model_rob.REJOIN_DROP, 3)] == 1
    assert rob.time_base == 15 and rob.counts[(pmt_model_rob.AHEAD, 0)] == 1
    _, now = _timed(rob, [(1, 19), (3, 27)], now, 100.0)
    assert rob.time_base == 19 and rob.counts[(pmt_model_rob.REJOIN_DROP, 3)] == 2

    # Its packet at R makes it live without moving T, and it counts from the next packet on
    _, now = _timed(rob, [(3, 32)], now, 100.0)
    assert rob.time_base == 19 and rob.beams[3].rejoin is None and not rob.beams[3].lost
    _, now = _timed(rob, [(0, 37)], now, 100.0)
    assert rob.time_base == 32 and rob.counts[(pmt_model_rob.AHEAD, 0)] == 1 and not rob.ambiguous


def test_rob_time_base_ambiguous_near_a_timeout():
    rob = pmt_model_rob.Reorder(4, 1, 128, 2, beam_timeout=1000)
    _, now = _timed(rob, [(beam, seq) for seq in range(8) for beam in range(4)], 0.0, 100.0)

    # Beam 0 alone: T follows it only once beams 1 to 3 are certainly lost
    for seq in range(8, 21):
        _, now = _timed(rob, [(0, seq)], now, 100.0)
        expected = [f"time base at beam 0 seq {each}" for each in range(15, min(seq, 19) + 1)]
        assert [message.split(":")[0] for message in rob.ambiguous] == expected
    assert rob.time_base == 20


def test_rob_commit_after_its_block():
    rob = pmt_model_rob.Reorder(4, 1, 128, 2)
    _feed(rob, [(beam, seq) for seq in range(0, 40) for beam in range(4) if (beam, seq) != (3, 30)])
    # Beams 0 to 2 have sent slot 32 and get bank 0 from block 2; beam 3 from its slot 32
    rob.commit(1, True, 0)
    assert rob.current_bank == 1
    tokens = _feed(rob, [(beam, seq) for seq in range(40, 70) for beam in range(4)] + [(3, 30)])
    assert rob.current_bank == 0
    for beam in range(3):
        own = [token for token in tokens if token.beam == beam]
        assert [token.seq for token in own if token.epoch_start] == [64]
        assert all(token.bank == (0 if token.seq >= 64 else 1) for token in own)
    beam3 = [token for token in tokens if token.beam == 3]
    assert [token.seq for token in beam3 if token.epoch_start] == [32]
    assert [token.bank for token in beam3[:3]] == [1, 1, 0]

    # A commit of a block behind the stream waits for the next boundary
    rob.commit(2, True, 1)
    tokens = _feed(rob, [(beam, seq) for seq in range(70, 95) for beam in range(4)])
    assert rob.current_bank == 0 and all(token.bank == 0 for token in tokens)
    tokens = _feed(rob, [(beam, seq) for seq in range(95, 100) for beam in range(4)])
    assert rob.current_bank == 1
    assert [(token.seq, token.bank) for token in tokens if token.beam == 0 and token.epoch_start] == [(96, 1)]
    assert all(token.bank == (1 if token.seq >= 96 else 0) for token in tokens)


def test_fault_stays_in_beam():
    # Beam 2 runs 64 spectra ahead for 120 spectra; the other beams must give the same records
    case = dict(seed=41, blocks=14, pulses=[dict(beam=0, trial=40, width=8, arrival=200, snr=25.0),
                                            dict(beam=3, trial=90, width=2, arrival=300, snr=25.0)])
    clean = pmt_model.build_case(case, None, quiet=True)["records"]
    case["seq_shift"] = [dict({"from": 150, "by": 64, "beams": [2], "length": 120})]
    case["loss"] = dict(bursts=[dict(first=100, length=40, beams=[2])])
    faulty = pmt_model.build_case(case, None, quiet=True)
    assert faulty["model"].reorder.counts[(pmt_model_rob.AHEAD, 2)] == 120
    for beam in (0, 1, 3):
        assert faulty["records"][beam] == clean[beam], beam
    assert len(clean[0]) >= 1 and len(clean[3]) >= 1


# ------------------------------------------------------------------------------
# Boxcar and clustering
# ------------------------------------------------------------------------------
def test_box_single_sample():
    box = pmt_model_detect.Boxcar(1, 256, 8)
    fine_sum = np.zeros((8, 32), dtype=np.int64)
    fine_sum[0, 5] = 64
    fine_count = np.full((8, 32), 256, dtype=np.int64)
    invalid = np.zeros((8, 32), dtype=bool)
    settings = pmt_model_detect.DetectSettings()
    result = box.block(0, fine_sum, fine_count, invalid, True, settings)
    # D = 64 * 2048, Dq = 256, X = 1025 * 256 = 262400 gives m = 32742, e = 9
    # snr = (256 * 32742 + 2^14) >> 15 = 256
    assert result.snr_valid[0, 5] and result.snr[0, 5] == 256 and result.width_index[0, 5] == 0
    assert result.fraction[0, 5] == 255
    # Width 64 holds 6 valid samples only, below the half fraction, so sample 0 gives no box of 2 or more
    assert result.snr[0, 0] == 0 and result.snr_valid[0, 0]
    # mu' = rnd(131072, 17) = 1, v' = 1025 + rnd(4096 * 256 - 1025 * 8192, 17) = 969
    assert box.mean[0, 0] == 1 and box.variance[0, 0] == 969
    assert box.mean[0, 1] == 0 and box.variance[0, 1] == 1025 + ((-1025 * 8192 + 65536) >> 17)


def test_statistics_hold():
    box = pmt_model_detect.Boxcar(1, 256, 8)
    fine_count = np.full((8, 32), 256, dtype=np.int64)
    invalid = np.zeros((8, 32), dtype=bool)
    settings = pmt_model_detect.DetectSettings(hold_limit=2)
    quiet = np.zeros((8, 32), dtype=np.int64)
    box.block(0, quiet, fine_count, invalid, True, settings)
    # v' = 1025 + rnd(-1025 * 8192, 17) = 961
    assert box.variance[0, 0] == 961 and box.held[0, 0] == 0

    # Sum 256 in one sample is 256 / sqrt(961) = 8.3 sigma, an event in trial 0 only
    pulse = quiet.copy()
    pulse[0, 5] = 256
    box.block(0, pulse, fine_count, invalid, False, settings)
    assert (box.mean[0, 0], box.variance[0, 0], box.held[0, 0]) == (0, 961, 1)
    assert box.variance[0, 1] == 961 + ((-961 * 8192 + 65536) >> 17) and box.held[0, 1] == 0
    box.block(0, pulse, fine_count, invalid, False, settings)
    assert (box.mean[0, 0], box.variance[0, 0], box.held[0, 0]) == (0, 961, 2)

    # Third block in a row: the limit is reached, so the block updates.
    # mu' = rnd(256 * 2048, 17) = 4, v' = 961 + rnd(256^2 * 256 - 961 * 8192, 17) = 1029
    box.block(0, pulse, fine_count, invalid, False, settings)
    assert (box.mean[0, 0], box.variance[0, 0], box.held[0, 0]) == (4, 1029, 0)


def test_history_fault_lasts_one_read():
    # A double-bit error before block 2 invalidates the history read in blocks 2
    # and 3. Block 2 writes its own samples cleanly, so block 4 reads them.
    box = pmt_model_detect.Boxcar(1, 256, 1)
    fine_count = np.full((1, 32), 256, dtype=np.int64)
    invalid = np.zeros((1, 32), dtype=bool)
    settings = pmt_model_detect.DetectSettings(min_valid_fraction=0)
    quiet = np.zeros((1, 32), dtype=np.int64)
    for block in range(2):
        box.block(0, quiet, fine_count, invalid, block == 0, settings)
    box.history_faults[0] = 2
    for block in range(2):
        result = box.block(0, quiet, fine_count, invalid, False, settings)
        # The box of 64 at sample 0 reaches 63 samples into the history
        assert not (result.snr_valid[0, 0] and result.width_index[0, 0] == 6)
    assert box.history_bad[0].sum() == 0
    result = box.block(0, quiet, fine_count, invalid, False, settings)
    assert result.snr_valid[0, 0]


def test_history_fault_holds_one_block():
    box = pmt_model_detect.Boxcar(1, 256, 8)
    settings = pmt_model_detect.DetectSettings()
    fine_sum = np.full((8, 32), 64, dtype=np.int64)
    fine_count = np.full((8, 32), 256, dtype=np.int64)
    invalid = np.zeros((8, 32), dtype=bool)
    for block in range(2):
        box.block(0, fine_sum, fine_count, invalid, block == 0, settings)

    # The word of trial 3 holding the previous beam-block is read by two beam-blocks,
    # and only the box of one sample fits inside the block at sample 0
    box.history_word_faults[(0, 3)] = [2, 1]
    for _ in range(2):
        result = box.block(0, fine_sum, fine_count, invalid, False, settings)
        assert box.last_history_word_faults == [3]
        assert result.width_index[3, 0] == 0 and result.width_index[2, 0] == 6

    # The stored samples were never marked, so the third beam-block is whole again
    result = box.block(0, fine_sum, fine_count, invalid, False, settings)
    assert box.last_history_word_faults == [] and result.width_index[3, 0] == 6


def _result(events, trials=64):
    shape = (trials, 32)
    result = pmt_model_detect.BoxResult(np.zeros(shape, dtype=bool), np.zeros(shape, dtype=np.int64),
                                        np.zeros(shape, dtype=np.int64), np.zeros(shape, dtype=np.int64))
    for trial, sample, snr, width in events:
        result.snr_valid[trial, sample] = True
        result.snr[trial, sample] = snr
        result.width_index[trial, sample] = width
        result.fraction[trial, sample] = 200
    return result


def test_clusters_close_one_block_after_peak():
    clustering = pmt_model_detect.Clustering(1)
    settings = pmt_model_detect.DetectSettings()
    clustering.block(0, 5, True, _result([(10, 3, 1000, 2), (12, 4, 1300, 0), (40, 3, 900, 1)]), settings)
    assert clustering.records[0] == []
    clustering.block(0, 6, False, _result([]), settings)
    records = clustering.records[0]
    assert [record["peak_trial"] for record in records] == [40, 12]
    first, second = records
    assert first["peak_seq"] == 163 and first["start_seq"] == 162 and first["member_count"] == 1
    assert first["record_sequence"] == 0 and first["flags"] == 0
    assert second["start_seq"] == 160 and second["end_seq"] == 164 and second["trial_first"] == 10
    assert second["snr"] == 1300 and second["member_count"] == 2 and second["record_sequence"] == 1
    assert second["flags"] == 1 << 2


def test_continuation_and_table_full():
    clustering = pmt_model_detect.Clustering(1)
    settings = pmt_model_detect.DetectSettings(trigger_threshold=0x7FFF)
    clustering.block(0, 5, True, _result([(10, 31, 1000, 0)]), settings)
    clustering.block(0, 6, False, _result([(10, sample, 900, 0) for sample in range(32)]), settings)
    assert len(clustering.records[0]) == 1
    assert clustering.records[0][0]["end_seq"] == 223 and clustering.records[0][0]["member_count"] == 33
    # An event next to the closed cluster opens a continuation
    clustering.block(0, 7, False, _result([(11, 0, 1000, 0)]), settings)
    clustering.block(0, 8, False, _result([]), settings)
    assert clustering.records[0][1]["flags"] == 1 << 0
    # Seventeen events that match nothing: the last finds all 16 slots open
    events = [(trial, sample, 1000, 0) for sample in (0, 20) for trial in range(0, 130, 10)][:17]
    clustering.block(0, 9, False, _result(events, trials=128), settings)
    assert clustering.events_dropped[0] == 1
    clustering.block(0, 10, False, _result([], trials=128), settings)
    records = clustering.records[0][2:]
    assert len(records) == 16
    assert records[0]["flags"] == 1 << 4 and all(record["flags"] == 0 for record in records[1:])
    # Arrival order is trial by trial, so trial 120 at sample 0 is the one dropped
    assert [record["peak_seq"] for record in records] == [288] * 12 + [308] * 4
    assert [record["record_sequence"] for record in records] == list(range(2, 18))


# ------------------------------------------------------------------------------
# Coincidence veto and trigger messages
# ------------------------------------------------------------------------------
def _record(beam, peak, trial, flags=1 << 2, sequence=0):
    return dict(peak_seq=peak, start_seq=peak - 3, end_seq=peak + 2, peak_trial=trial, trial_first=trial - 2,
                trial_last=trial + 5, snr=0x0A00, beam=beam, width_index=2, min_valid_fraction=200,
                flags=flags, coincidence_count=0, drop_count=0, member_count=9, record_sequence=sequence)


def test_cell_address():
    # Reduced size: 128 trials, so a trial bin is at least 2 trials; time bins of 8 spectra
    settings = pmt_model_coi.CoincidenceSettings(time_shift=1, trial_shift=0)
    coincidence = pmt_model_coi.Coincidence(4, 128, settings)
    # seq 0x1234567D: block 0x91A2B3 (slot 3), sample 29 (bin 3); trial 77: bin 38
    assert coincidence.address(0x1234567D, 77) == 512 * 3 + 64 * 3 + 38
    # Full size: trial bins of at least 16 trials, and 64 bins wrap
    coincidence = pmt_model_coi.Coincidence(32, 1024, pmt_model_coi.CoincidenceSettings(trial_shift=2))
    assert coincidence.address(32 * 6 + 4, 1023) == 512 * 2 + 64 * 1 + 63


def test_veto_above_threshold_only():
    settings = pmt_model_coi.CoincidenceSettings(veto_beams=2, trigger_holdoff=0)
    coincidence = pmt_model_coi.Coincidence(4, 128, settings)
    # Block 10: beams 0 to 2 mark the cell of (330, 40); beam 3 marks another bin
    for beam in range(4):
        coincidence.beam_block(beam, 10, [], [(330, 40)] if beam < 3 else [(330, 60)])
    # Block 11 releases the records; beam 3's waits for nobody once every beam has reached 11
    for beam in range(4):
        peak, trial = (331, 41) if beam < 3 else (330, 60)
        coincidence.beam_block(beam, 11, [_record(beam, peak, trial, sequence=beam)], [])
    records = [coincidence.records[beam][0] for beam in range(4)]
    assert [record["coincidence_count"] for record in records] == [3, 3, 3, 1]
    assert [record["flags"] for record in records] == [1 << 1, 1 << 1, 1 << 1, 1 << 2]
    assert len(coincidence.messages) == 1
    assert coincidence.counts == {(0, 0): 1, (0, 1): 1, (0, 2): 1, (1, 3): 1}


def test_decision_waits_for_every_beam():
    coincidence = pmt_model_coi.Coincidence(2, 128, pmt_model_coi.CoincidenceSettings())
    coincidence.beam_block(0, 11, [_record(0, 330, 40)], [(330, 40)])
    assert coincidence.records[0] == []
    # Beam 1 marks the same cell before it finishes block 11
    coincidence.beam_block(1, 11, [], [(329, 40)])
    assert coincidence.records[0][0]["coincidence_count"] == 2


def test_newer_block_takes_the_cell():
    coincidence = pmt_model_coi.Coincidence(1, 128, pmt_model_coi.CoincidenceSettings())
    coincidence.beam_block(0, 10, [], [(330, 40)])
    # Block 14 uses slot 2 again; a record of block 10 released later finds the cell stale
    coincidence.beam_block(0, 14, [_record(0, 330, 40)], [(458, 40)])
    record = coincidence.records[0][0]
    assert record["flags"] == 1 << 6 and record["coincidence_count"] == 0
    assert coincidence.messages == [] and coincidence.counts == {(5, 0): 1}
    # A mark of an older block never overwrites a newer one
    coincidence.mark(0, 330, 40)
    assert coincidence.map[coincidence.address(458, 40)].block == 14


def test_holdoff_and_full_queue():
    settings = pmt_model_coi.CoincidenceSettings(veto_beams=2, trigger_holdoff=20)
    coincidence = pmt_model_coi.Coincidence(1, 128, settings, stalled=True)
    peaks = [100, 119, 120, 200, 300, 400, 410]
    for index, peak in enumerate(peaks):
        coincidence.beam_block(0, (peak >> 5) + 1, [_record(0, peak, 40, sequence=index)], [(peak, 40)])
    coincidence.finish()
    flags = [record["flags"] for record in coincidence.records[0]]
    # 119 is held off by 100; 120 is not; 400 and 410 find the queue full, and
    # a dropped message starts no holdoff, so 410 is dropped too
    assert flags == [4, 0, 4, 4, 4, 0, 0]
    assert [message["sequence"] for message in coincidence.messages] == [0, 1, 2, 3]
    assert coincidence.message_sequence == 6
    assert coincidence.counts == {(1, 0): 4, (2, 0): 1, (3, 0): 2}


def _continuation(beam, peak, trial, chain, snr, offered=True, sequence=0):
    record = _record(beam, peak, trial, flags=(1 << 2 if offered else 0) | 1, sequence=sequence)
    return dict(record, snr=snr, chain=chain, end_seq=peak + 2)


def test_chain_suppresses_a_weaker_tail_within_the_span():
    settings = pmt_model_coi.CoincidenceSettings(veto_beams=2, trigger_holdoff=0)
    coincidence = pmt_model_coi.Coincidence(1, 128, settings)
    # Head ends at 332, so 390 lies within its span and moves the chain's end
    # to 392; 450 lies beyond the head's span but within the moved one, and
    # 520 lies 68 samples past 452
    coincidence.beam_block(0, 11, [_record(0, 330, 40)], [(330, 40)])
    coincidence.beam_block(0, 12, [_continuation(0, 390, 40, 0, 0x0A00, sequence=1)], [(390, 40)])
    coincidence.beam_block(0, 14, [_continuation(0, 450, 40, 0, 0x0900, sequence=2)], [(450, 40)])
    coincidence.beam_block(0, 16, [_continuation(0, 520, 40, 0, 0x0900, sequence=3)], [(520, 40)])
    assert [record["flags"] for record in coincidence.records[0]] == [1 << 2, 1, 1, 1 | 1 << 2]
    assert [message["sequence"] for message in coincidence.messages] == [0, 1]
    assert coincidence.counts == {(1, 0): 2, (2, 0): 2}


def test_chain_passes_through_a_continuation_not_offered():
    settings = pmt_model_coi.CoincidenceSettings(veto_beams=2, trigger_holdoff=0)
    coincidence = pmt_model_coi.Coincidence(4, 128, settings)
    # Head vetoed at S/N 30 in every beam; C1 (S/N 9) is not offered, and
    # C2 (S/N 8.5) of C1's chain is marked by beam 0 alone
    for beam in range(4):
        coincidence.beam_block(beam, 10, [], [(330, 40)])
    head = dict(_record(0, 330, 40), snr=30 * 128, end_seq=340)
    coincidence.beam_block(0, 11, [head], [(380, 60)])
    for beam in range(1, 4):
        coincidence.beam_block(beam, 11, [], [])
    coincidence.beam_block(0, 12, [_continuation(0, 380, 60, 0, 9 * 128, offered=False, sequence=1)],
                           [(400, 62)])
    for beam in range(1, 4):
        coincidence.beam_block(beam, 12, [], [])
    coincidence.beam_block(0, 13, [_continuation(0, 400, 62, 0, 8 * 128 + 64, sequence=2)], [])
    for beam in range(1, 4):
        coincidence.beam_block(beam, 13, [], [])
    records = coincidence.records[0]
    assert [record["flags"] for record in records] == [1 << 1, 1, 1]
    assert [record["coincidence_count"] for record in records] == [4, 1, 1]
    assert coincidence.messages == []
    assert coincidence.counts == {(0, 0): 1, (2, 0): 1}


def test_stronger_tail_of_a_weak_head_triggers_once():
    settings = pmt_model_coi.CoincidenceSettings(veto_beams=2, trigger_holdoff=0)
    coincidence = pmt_model_coi.Coincidence(1, 128, settings)
    weak = dict(_record(0, 330, 40, flags=0), snr=9 * 128)
    coincidence.beam_block(0, 11, [weak], [(330, 40)])
    coincidence.beam_block(0, 12, [_continuation(0, 360, 40, 0, 12 * 128, sequence=1)], [(360, 40)])
    coincidence.beam_block(0, 13, [_continuation(0, 400, 40, 0, 11 * 128, sequence=2)], [(400, 40)])
    assert [record["flags"] for record in coincidence.records[0]] == [0, 1 | 1 << 2, 1]
    assert len(coincidence.messages) == 1 and coincidence.messages[0]["beats"][0] >> 32 == 360
    assert coincidence.counts == {(1, 0): 1, (2, 0): 1}


def test_held_off_head_settles_its_chain():
    settings = pmt_model_coi.CoincidenceSettings(veto_beams=2, trigger_holdoff=100)
    coincidence = pmt_model_coi.Coincidence(1, 128, settings)
    coincidence.beam_block(0, 11, [_record(0, 300, 40), _record(0, 330, 60, sequence=1)], [])
    coincidence.beam_block(0, 12, [_continuation(0, 380, 60, 1, 0x0A00, sequence=2)], [])
    assert [record["flags"] for record in coincidence.records[0]] == [1 << 2, 0, 1]
    assert len(coincidence.messages) == 1
    assert coincidence.counts == {(1, 0): 1, (2, 0): 2}


def test_missing_and_damaged_chain_entries():
    settings = pmt_model_coi.CoincidenceSettings(veto_beams=2, trigger_holdoff=0)
    coincidence = pmt_model_coi.Coincidence(1, 128, settings)
    # No entry for chain 5: judged on its own
    coincidence.beam_block(0, 11, [_continuation(0, 330, 40, 5, 0x0A00, sequence=6)], [(330, 40)])
    # Chain 70 shares entry 6 with chain 6 (the record above), so its tag differs
    coincidence.beam_block(0, 12, [_continuation(0, 370, 40, 70, 0x0A00, sequence=71)], [(370, 40)])
    assert [record["flags"] for record in coincidence.records[0]] == [1 | 1 << 2] * 2
    # A double-bit error in the entry: no message, settled, logged
    coincidence.chain_faults.add((0, 5))
    coincidence.beam_block(0, 13, [_continuation(0, 420, 40, 5, 0x0B00, sequence=72)], [(420, 40)])
    # The rewritten entry suppresses a weaker tail
    coincidence.beam_block(0, 14, [_continuation(0, 450, 40, 5, 0x0A00, sequence=73)], [(450, 40)])
    # Map and chain errors on one record: the chain_read entry is dropped
    coincidence.chain_faults.add((0, 5))
    coincidence.corrupt.add(coincidence.address(520, 40))
    coincidence.beam_block(0, 16, [_continuation(0, 520, 40, 5, 0x0A00, sequence=74)], [])
    assert [record["flags"] for record in coincidence.records[0][2:]] == [1, 1, 1 | 1 << 6]
    assert coincidence.counts == {(1, 0): 2, (11, 0): 2, (10, 0): 2, (2, 0): 1, (4, 0): 1}
    assert coincidence.log == [(0x04, 0, 5 << 16 | 13), (0x01, 0, coincidence.address(520, 40) << 16 | 16)]
    assert coincidence.log_dropped == 1 and coincidence.reports == 3


def test_chain_numbers_from_clustering():
    clustering = pmt_model_detect.Clustering(1)
    settings = pmt_model_detect.DetectSettings(trigger_threshold=0x7FFF, cluster_time_gap=2, cluster_trial_gap=2)
    # Record 0 at trial 10 and record 1 at trial 50 close at the end of block 6,
    # and a 64-sample event of block 6 carries record 1 to its end
    clustering.block(0, 5, True, _result([(10, 31, 1000, 0), (50, 31, 1000, 0)]), settings)
    clustering.block(0, 6, False, _result([(50, 31, 900, 6)]), settings)
    # Trial 51 continues record 1, and trial 52 continues that continuation
    clustering.block(0, 7, False, _result([(51, 0, 1000, 0)]), settings)
    clustering.block(0, 8, False, _result([(51, 31, 900, 6)]), settings)
    clustering.block(0, 9, False, _result([(52, 0, 1000, 0)]), settings)
    clustering.block(0, 10, False, _result([]), settings)
    records = clustering.records[0]
    assert [(record["flags"] & 1, record["chain"]) for record in records] == [(0, 0), (0, 1), (1, 1), (1, 1)]


def test_damaged_descriptor_forced():
    settings = pmt_model_coi.CoincidenceSettings(veto_beams=2, trigger_holdoff=0)
    coincidence = pmt_model_coi.Coincidence(2, 128, settings)
    coincidence.damaged.add((1, 11))
    coincidence.beam_block(0, 10, [], [])
    coincidence.beam_block(1, 10, [], [])
    # (1, 11) is forced at the head although beam 0 has not reached block 11,
    # its two records are lost, and the decided block stays at 10
    coincidence.beam_block(1, 11, [_record(1, 330, 40), _record(1, 340, 60, sequence=1)], [(330, 40)])
    assert coincidence.records[1] == []
    assert coincidence.log == [(0x03, 1, 0), (0x03, 1, 0)]
    assert coincidence.decided_block == 10
    coincidence.beam_block(0, 11, [_record(0, 331, 40, sequence=2)], [(331, 40)])
    coincidence.beam_block(1, 12, [_record(1, 400, 40, sequence=3)], [(400, 40)])
    coincidence.beam_block(0, 12, [], [])
    assert [record["record_sequence"] for record in coincidence.records[0]] == [2]
    assert [record["record_sequence"] for record in coincidence.records[1]] == [3]
    assert coincidence.records[0][0]["coincidence_count"] == 2
    assert coincidence.counts == {(9, 1): 1, (6, 1): 2, (1, 0): 1, (1, 1): 1}
    assert coincidence.counter_values()[(9, 1)] == 1


def test_message_layout():
    record = _record(3, 0x00012345, 100, flags=(1 << 2) | 1, sequence=0xBEEF)
    record["coincidence_count"] = 1
    beats = pmt_model_coi.message_beats(record, 0x1234)
    assert beats[0] == 0x00012345_01031234
    assert beats[1] == 0x0001_05_02_0A00_0064
    assert beats[2] == 0x00012347_00012342
    # dump start 0x12342 - 2 x 105 = 0x12270, sweep 200
    assert beats[3] == 0xBEEF_00C8_00012270


# ------------------------------------------------------------------------------
# DRAM faults at the ports
# ------------------------------------------------------------------------------
def test_window_guard_after_lowered_delay():
    # Block 20, base 217: X = 640 - 232 = 408, a = 8, first sequence 400 in block 12,
    # 8 blocks back, beyond D = 7. Base 194: first sequence 416 in block 13, 7 back.
    config = pmt_model.Config(max_delay_after_load=7)
    memory = pmt_model_mem.Memory(config, 0, [])
    base = np.zeros((1, 8), dtype=np.int64)
    base[0, 0], base[0, 1] = 217, 194
    delays = pmt_model_dd.DelayTable(np.zeros((1, 8), dtype=np.int64), np.zeros((8, 8), dtype=np.int64), base)
    assert memory.window_reads(1, 20, 4, delays, None) == {0}
    assert memory.counts == {(pmt_model_mem.UNIT_MEM, pmt_model_mem.WINDOW_GUARD, 1): 1}
    assert memory.read_counts == {(pmt_model_mem.UNIT_SB2, pmt_model_mem.INVALID_READS, 1): 1}
    assert [(entry.code, entry.beam, entry.info) for entry in memory.log] == [(pmt_model_mem.WINDOW_GUARD, 1, 12)]


def test_ring_out_of_range():
    # K = 17 at the reduced size: both series writes rejected, only the first log entry required.
    # Block 20 with base 217 reads from sequence 400 (block 12, 4 beats), with base 194 from 416
    # (block 13, 4 beats) and with base 0 from 624 (X = 625, a = 1, 3 beats).
    config = pmt_model.Config(ring_blocks=17)
    memory = pmt_model_mem.Memory(config, 0, [])
    assert memory.ring_out_of_range and not pmt_model_mem.Memory(pmt_model.Config(), 0, []).ring_out_of_range
    memory.series_writes(2, 20, 3, [(0, 5), (1, 7)])
    assert memory.counts == {(pmt_model_mem.UNIT_MEM, pmt_model_mem.SERIES_REJECTED, 2): 2}
    assert [(entry.code, entry.beam, entry.info, entry.subset) for entry in memory.log] == \
        [(pmt_model_mem.SERIES_REJECTED, 2, 20, False), (pmt_model_mem.SERIES_REJECTED, 2, 20, True)]
    assert memory.accesses == {}
    base = np.zeros((1, 8), dtype=np.int64)
    base[0, 0], base[0, 1] = 217, 194
    delays = pmt_model_dd.DelayTable(np.zeros((1, 8), dtype=np.int64), np.zeros((8, 8), dtype=np.int64), base)
    memory.log.clear()
    assert memory.window_reads(2, 20, 3, delays, None) == {0}
    assert memory.counts[(pmt_model_mem.UNIT_MEM, pmt_model_mem.WINDOW_GUARD, 2)] == 8
    assert [entry.info for entry in memory.log[:2]] == [12, 13]
    assert memory.read_counts == {(pmt_model_mem.UNIT_SB2, pmt_model_mem.INVALID_READS, 2): 4 + 4 + 6 * 3}


def test_slow_tile_read_overruns():
    spec = dict(client="tile", beam=1, block=5, spectrum=-65, tile=1, resp="SLOW", delay=27000)
    config = pmt_model.Config(response_timeout=65535)
    memory = pmt_model_mem.Memory(config, 0, [spec])
    assert memory.tile_reads(1, 5, 5, [81, 65], None) == set()
    assert memory.counts == {(pmt_model_mem.UNIT_SB1, pmt_model_mem.SB1_OVERRUNS, 1): 1}
    assert memory.fault_lines()[0].endswith(" 1 LATE 27000") and memory.fault_beams() == set()

    # Tile 0, a delay under two block periods or past the timeout leave the outcome to timing
    for change in (dict(tile=0, spectrum=-81), dict(delay=20000)):
        try:
            pmt_model_mem.Memory(config, 0, [dict(spec, **change)]).tile_reads(1, 5, 5, [81, 65], None)
        except ValueError:
            continue
        raise AssertionError(f"SLOW fault {change} accepted")
    # A delay too short to make the compute overrun only holds the reads back
    memory = pmt_model_mem.Memory(config, 0, [dict(spec, tile=0, spectrum=-81, delay=2800)])
    assert memory.tile_reads(1, 5, 5, [81, 65], None, 3868) == set() and memory.counts == {}
    try:
        pmt_model_mem.Memory(pmt_model.Config(), 0, [spec]).tile_reads(1, 5, 5, [81, 65], None)
    except ValueError:
        return
    raise AssertionError("SLOW fault past the response timeout accepted")


def test_held_write_times_out_alone():
    spec = dict(client="input", beam=2, block=3, spectrum=6, resp="HOLD", delay=250, outstanding=1)
    config = pmt_model.Config(response_timeout=174)
    memory = pmt_model_mem.Memory(config, 0, [spec])
    memory.input_write(2, 3, 3, 3 * 32 + 6)
    assert memory.input_bad[2] == {3}
    assert memory.counts == {(pmt_model_mem.UNIT_MEM, pmt_model_mem.INPUT_WRITE_ERROR, 2): 1,
                             (pmt_model_mem.UNIT_MEM, pmt_model_mem.TIMEOUT_ID0, 0): 1,
                             (pmt_model_mem.UNIT_MEM, pmt_model_mem.LATE_ID0, 0): 1}
    assert memory.fault_lines()[0].endswith(" 1 HOLD 250")

    # The hold must end after the timeout and early enough to avoid the second one
    for delay in (174, 300):
        try:
            pmt_model_mem.Memory(config, 0, [dict(spec, delay=delay)])
        except ValueError:
            continue
        raise AssertionError(f"HOLD of {delay} cycles accepted")


def test_fault_windows_and_invalid_reads():
    spec = dict(client="input", beams=[0, 1], block=5, spectrum=10, spectra=2, resp="SLVERR")
    memory = pmt_model_mem.Memory(pmt_model.Config(), 0, [spec])
    assert [(fault.beam, fault.spectrum) for fault in memory.faults] == [(0, 10), (0, 11), (1, 10), (1, 11)]

    # A bad slot in the current block fails its 32 requests of each tile, four beats each
    memory = pmt_model_mem.Memory(pmt_model.Config(), 0, [])
    memory.input_bad[1].add(5)
    assert memory.tile_reads(1, 5, 5, [81, 65], None) == {0, 1}
    assert memory.counts == {(pmt_model_mem.UNIT_MEM, pmt_model_mem.TILE_BAD_SLOT, 1): 64}
    assert memory.read_counts == {(pmt_model_mem.UNIT_SB1, pmt_model_mem.INVALID_READS, 1): 256}


# ------------------------------------------------------------------------------
# Arithmetic
# ------------------------------------------------------------------------------
def test_inv_sqrt_hand_cases():
    # x = 1: p = 0, e = 0, m = 2^30, mh = 16384, y0 = SEED[16] = 32268
    # q = 1041223824 >> 15 = 31775, t = 16384 * 31775 >> 14 = 31775
    # c = 98304 - 31775 = 66529, y = 32268 * 66529 >> 16 = 32756
    assert pmt_arith.inv_sqrt(1) == (32756, 0)
    assert pmt_arith.inv_sqrt(0) == (0, 0)
    # x = 4: p = 2, e = 1, same mantissa path as x = 1
    assert pmt_arith.inv_sqrt(4) == (32756, 1)
    mantissa, shift = pmt_arith.inv_sqrt(1000)
    assert abs(mantissa * 2.0 ** (-15 - shift) * 1000 ** 0.5 - 1) < 4e-4


if __name__ == "__main__":
    failures = 0
    for name, function in sorted(globals().items()):
        if name.startswith("test_") and callable(function):
            try:
                function()
                print(f"PASS {name}")
            except AssertionError as error:
                failures += 1
                print(f"FAIL {name}: {error}")
    print("TEST FAILED" if failures else "TEST PASSED")
    sys.exit(1 if failures else 0)
