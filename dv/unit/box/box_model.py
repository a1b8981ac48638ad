#!/usr/bin/env python3
# =============================================================================
# box_model.py : boxcar S/N reference model and test vectors
# =============================================================================
"""Reference model of the boxcar unit, written from the detection chapter of
the datapath specification, and the writer of the unit-test vectors.

Usage: box_model.py SCENARIO OUTDIR
Writes OUTDIR/cfg.txt, OUTDIR/stim.txt and OUTDIR/expect.txt.
"""

import math
import random
import sys

# Reduced size
NUM_BEAMS = 4
NUM_CHANNELS = 256
LC = 8
NUM_TRIALS = 128
BLOCK = 32
WIDTHS = 7
VARIANCE_MIN = 16

# Counter ids and log codes
COUNT_HISTORY_LOST = 0
COUNT_STATISTICS_RESET = 1
COUNT_INVALID_TRIALS = 2
COUNT_EPOCH_STARTS = 3
LOG_HISTORY_ECC = 1
LOG_STATISTICS_ECC = 2


def seed(index):
    return int(math.floor(32768.0 / math.sqrt((index + 0.5) / 16.0) + 0.5))


SEED = [0] * 16 + [seed(i) for i in range(16, 64)]


def inv_sqrt(x):
    """Inverse square root steps of the datapath specification."""
    if x == 0:
        return 0, 0
    p = x.bit_length() - 1
    e = p // 2
    m = (x << (30 - 2 * e)) % (1 << 32)
    mh = m >> 16
    y0 = SEED[mh >> 10]
    q = (y0 * y0) >> 15
    t = ((mh * q) >> 14) % (1 << 19)
    c = 0 if t >= 98304 else 98304 - t
    y = min((y0 * c) >> 16, 65535)
    return y, e


def rnd(value, shift):
    return (value + (1 << (shift - 1))) >> shift


def clamp(value, low, high):
    return max(low, min(high, value))


def signed16(value):
    value &= 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


class Bank:
    def __init__(self, candidate=896, trigger=1280, min_fraction=128, shift=4,
                 trial_gap=2, time_gap=2, mean_reset=0, variance_reset=1025, hold_limit=0):
        self.candidate = candidate
        self.trigger = trigger
        self.min_fraction = min_fraction
        self.shift = shift
        self.trial_gap = trial_gap
        self.time_gap = time_gap
        self.mean_reset = mean_reset
        self.variance_reset = variance_reset
        self.hold_limit = hold_limit

    def line(self):
        return "%d %d %d %d %d %d %d %d %d" % (
            self.candidate & 0xFFFF, self.trigger & 0xFFFF, self.min_fraction, self.shift,
            self.trial_gap, self.time_gap, self.mean_reset & 0xFFFF, self.variance_reset,
            self.hold_limit)


class BoxModel:
    """Per-beam age, per-trial history of two blocks and statistics."""

    def __init__(self, banks):
        self.banks = banks
        self.reset()
        self.counts = {}
        self.logs = []

    def reset(self):
        self.age = [0] * NUM_BEAMS
        self.seen = [False] * NUM_BEAMS
        self.previous = {}
        self.before = {}
        self.stats = {}

    def count(self, counter, beam):
        key = (counter, beam)
        self.counts[key] = self.counts.get(key, 0) + 1

    @staticmethod
    def clean(sample):
        total, count, invalid = sample
        if invalid or count > NUM_CHANNELS:
            return (0, 0, 1)
        return (total, count, 0)

    def box_snr(self, totals, end, index, mu, v, bank):
        """Box of width 2^index ending at window position end - 1, from prefix totals."""
        width = 1 << index
        s, n, bad = (totals[k][end] - totals[k][end - width] for k in range(3))
        fraction = min(255, n >> (index + LC - 8))
        valid = bad == 0 and n >= 1 and 256 * n >= bank.min_fraction * width * NUM_CHANNELS
        if not valid:
            return None
        d = s * 2048 - mu * n
        dq = rnd(d, 9)
        x = v * n
        assert 16 <= x < (1 << 32)
        m, e = inv_sqrt(x)
        p = dq * m
        snr = clamp(rnd(p, 6 + e), -32768, 32767)
        return snr, fraction

    def block(self, beam, block, bank_index, epoch_start, samples, lost=(), stats_lost=(),
              copy_lost=None):
        """samples[trial][s] = (sum, count, invalid); returns results in order.

        copy_lost maps a trial to the box index and first sample that a double-bit
        error in its trial copy makes invalid."""
        copy_lost = copy_lost or {}
        bank = self.banks[bank_index]
        age = 0 if (epoch_start or not self.seen[beam]) else self.age[beam]
        if age == 0:
            self.count(COUNT_EPOCH_STARTS, beam)
        results = []
        flagged = [(0, 0, 0)] * BLOCK
        for trial in range(NUM_TRIALS):
            key = (beam, trial)
            newer = self.previous.get(key, flagged) if age >= 1 else flagged
            older = self.before.get(key, flagged) if age >= 2 else flagged
            history = older + newer
            if trial in lost and age >= 1:
                history = [(0, 0, 1)] * 64
                self.count(COUNT_HISTORY_LOST, beam)
                self.logs.append((LOG_HISTORY_ECC, beam, (trial << 16) | (block & 0xFFFF)))
            if age == 0 or (trial in stats_lost):
                mu = signed16(bank.mean_reset)
                v = clamp(bank.variance_reset, VARIANCE_MIN, 65535)
                hold = 0
                if age != 0:
                    self.count(COUNT_STATISTICS_RESET, beam)
                    self.logs.append((LOG_STATISTICS_ECC, beam, (trial << 16) | (block & 0xFFFF)))
            else:
                mu, v, hold = self.stats[key]
            current = [self.clean(x) for x in samples[trial]]
            window = list(history) + current
            totals = [[0], [0], [0]]
            for x in window:
                for k in range(3):
                    totals[k].append(totals[k][-1] + x[k])
            event = False
            for s in range(BLOCK):
                best = None
                spoiled = copy_lost.get(trial)
                for index in range(WIDTHS):
                    if spoiled and index == spoiled[0] and s >= spoiled[1]:
                        continue
                    value = self.box_snr(totals, 65 + s, index, mu, v, bank)
                    if value is None:
                        continue
                    if best is None or value[0] > best[1]:
                        best = (index, value[0], value[1])
                first = trial == 0 and s == 0
                last = trial == NUM_TRIALS - 1 and s == BLOCK - 1
                if best is None:
                    results.append((beam, block, trial, s, 0, 0, 0, 0, int(first), int(last)))
                else:
                    results.append((beam, block, trial, s, 1, best[0], best[1], best[2],
                                    int(first), int(last)))
                    event = event or best[1] >= signed16(bank.candidate)
            # Statistics update from this block
            big_l = 5 + LC + bank.shift
            a = q = c = 0
            for total, count, _ in current:
                r = total * 2048 - mu * count
                e = clamp(rnd(r, 11), -32767, 32767)
                a += r
                q += e * e
                c += count
            mu_next = clamp(mu + rnd(a, big_l), -32768, 32767)
            v_next = clamp(v + rnd(q * 256 - v * c, big_l), VARIANCE_MIN, 65535)
            # A trial with an event keeps the statistics it used, for at most
            # hold_limit blocks in a row
            if event and hold < bank.hold_limit:
                self.stats[key] = (mu, v, hold + 1)
            else:
                self.stats[key] = (mu_next, v_next, 0)
            if any(x[2] for x in current):
                self.count(COUNT_INVALID_TRIALS, beam)
            self.before[key] = self.previous.get(key, flagged)
            self.previous[key] = current
        self.age[beam] = min(age + 1, 2)
        self.seen[beam] = True
        return results


# -----------------------------------------------------------------------------
# Stimulus
# -----------------------------------------------------------------------------
class Series:
    """Noise with per-trial offsets, flagged channels, invalid data and pulses."""

    def __init__(self, rng):
        self.rng = rng
        self.offset = {}
        self.pulses = []

    def block(self, beam, block, invalid_group=None, flag_rate=0.05, invalid_rate=0.002,
              empty_rate=0.01, big_rate=0.002):
        rng = self.rng
        data = []
        for trial in range(NUM_TRIALS):
            offset = self.offset.setdefault((beam, trial), rng.uniform(-0.05, 0.05))
            row = []
            for s in range(BLOCK):
                roll = rng.random()
                invalid = 0
                if roll < empty_rate:
                    count = 0
                elif roll < empty_rate + flag_rate:
                    count = rng.randint(1, NUM_CHANNELS - 1)
                else:
                    count = NUM_CHANNELS
                total = 0
                if count:
                    total = rng.gauss(offset * count, math.sqrt(4.0 * count))
                    for p_beam, p_seq, p_trial, p_width, p_amp in self.pulses:
                        seq = block * BLOCK + s
                        if p_beam == beam and abs(p_trial - trial) <= 1 and \
                                p_seq - p_width < seq <= p_seq:
                            total += p_amp * count / NUM_CHANNELS
                    total = int(round(total))
                if rng.random() < invalid_rate:
                    invalid = 1
                    total = rng.randint(-16384, 16383)
                    count = rng.randint(0, 2047)
                elif rng.random() < big_rate:
                    count = rng.randint(NUM_CHANNELS + 1, 2047)
                if invalid_group is not None and trial // 8 == invalid_group:
                    invalid = 1
                total = clamp(total, -16384, 16383)
                row.append((total, count, invalid))
            data.append(row)
        return data


def write_scenario(name, outdir):
    global NUM_BEAMS, NUM_CHANNELS, LC, NUM_TRIALS
    if name == "full":
        NUM_BEAMS, NUM_CHANNELS, LC, NUM_TRIALS = 32, 1024, 10, 1024
    rng = random.Random(sum(ord(c) for c in name))
    # Statistics hold limits of the two banks: off in one bank of the fraction
    # scenario, the largest limit in the other
    limits = {"fraction": (0, 3), "basic": (2, 1)}.get(name, (2, 2))
    banks = [Bank(shift=2, hold_limit=limits[0]),
             Bank(min_fraction=200, shift=3, mean_reset=-300, variance_reset=900, hold_limit=limits[1])]
    model = BoxModel(banks)
    series = Series(rng)
    stim = []
    expect = []
    counters_checked = True

    def emit_block(beam, block, bank=0, epoch=0, **kwargs):
        lost = kwargs.pop("lost", ())
        stats_lost = kwargs.pop("stats_lost", ())
        copy_faults = kwargs.pop("copy_faults", {})
        queue_fault = kwargs.pop("queue_fault", None)
        data = series.block(beam, block, **kwargs)
        copy_lost = {}
        for trial, (half, word) in copy_faults.items():
            # Word p of the older half leaves the 64-sample box from sample 4p, and of
            # the newer half the 32-sample box
            copy_lost[trial] = (6 - half, 4 * word)
        for trial in range(NUM_TRIALS):
            if trial in copy_faults:
                stim.append("C %d %d" % copy_faults[trial])
            for s in range(BLOCK):
                if queue_fault == (trial, s):
                    stim.append("Q")
                total, count, invalid = data[trial][s]
                stim.append("S %d %d %d %d %d %d %d %d %d %d %d" % (
                    beam, block, bank, epoch, trial, s, total & 0x7FFF, count, invalid,
                    int(trial == 0 and s == 0), int(trial == NUM_TRIALS - 1 and s == BLOCK - 1)))
        for r in model.block(beam, block, bank, epoch, data, lost=lost, stats_lost=stats_lost,
                             copy_lost=copy_lost):
            expect.append("E " + " ".join(str(v & 0xFFFF) if i == 6 else str(v)
                                          for i, v in enumerate(r)))

    if name == "basic":
        # Pulses of several widths and amplitudes on beams 0 and 1
        for k in range(12):
            series.pulses.append((k % 2, 100 * 32 + 40 + 9 * k, 10 + 9 * k, 1 << (k % 7),
                                  rng.choice([200, 400, 800, 1600, 6000])))
        series.pulses.append((2, 101 * 32 + 5, 60, 64, 30000))
        # Events in every block of one trial, so its hold reaches the limit
        series.pulses.append((0, 105 * 32 + 31, 90, 192, 600))
        # A bright pulse inside a trial group made invalid by a double-bit error upstream
        series.pulses.append((3, 101 * 32 + 10, 42, 4, 8000))
        order = [0, 1, 2, 3]
        for block in range(99, 104):
            rng.shuffle(order)
            for beam in order:
                epoch = 1 if block == 99 else 0
                if beam == 2 and block == 102:
                    epoch = 1
                bank = 1 if (beam == 1 and block >= 102) else 0
                group = 5 if (beam == 3 and block == 101) else None
                emit_block(beam, block, bank=bank, epoch=epoch, invalid_group=group)
        suppressed = [e for e in expect if e.split()[1:3] == ["3", "101"] and
                      40 <= int(e.split()[3]) < 48 and e.split()[5] == "1"]
        if suppressed:
            raise SystemExit("invalid trial group gives an S/N")
        # Same beam twice in a row, and a block jump without an epoch start
        emit_block(0, 104)
        emit_block(0, 105)
        emit_block(3, 110)
    elif name == "full":
        series.pulses.append((5, 61 * 32 + 20, 700, 8, 3000))
        series.pulses.append((31, 62 * 32 + 3, 1023, 32, 900))
        for block in range(60, 63):
            for beam in (5, 31):
                emit_block(beam, block, epoch=int(block == 60), flag_rate=0.2)
    elif name == "fraction":
        # Heavy flagging to exercise the valid-fraction rule
        for block in range(7, 11):
            for beam in range(2):
                emit_block(beam, block, bank=block % 2, epoch=int(block == 7), flag_rate=0.5,
                           empty_rate=0.2)
    elif name == "ecc":
        # Double-bit errors in the history and the statistics between blocks
        for block in range(20, 23):
            for beam in range(2):
                emit_block(beam, block, epoch=int(block == 20))
        # D H beam trial newest word bits: flip bits in the half holding the newest
        # block (1) or the block before it (0)
        stim.append("D H 0 17 1 3 2")
        stim.append("D H 0 40 0 0 2")
        stim.append("D H 1 9 1 5 1")
        stim.append("D T 1 77 2")
        stim.append("D T 0 3 1")
        emit_block(0, 23, lost=(17, 40))
        emit_block(1, 23, stats_lost=(77,))
        # A double-bit error in a result waiting in the queue (Q), placed by the testbench
        emit_block(0, 24, lost=(17,), queue_fault=(60, 10))
        # Double-bit errors in the trial copy: word 3 of the older half of trial 30
        # and word 5 of the newer half of trial 31 (C half word before sample 0)
        emit_block(1, 24, copy_faults={30: (0, 3), 31: (1, 5)})
    elif name == "log_hold":
        # Three history errors logged while the log port is held. Two queued entries
        # leave room for a trial, so the unit must go on to trial 49 and then hold
        # sample 0 of trial 50, whose history read queued the third. The testbench
        # releases the port once the results have stopped there (W beam block trial).
        for block in range(20, 23):
            for beam in range(2):
                emit_block(beam, block, epoch=int(block == 20))
        stim.append("P 1")
        stim.append("D H 0 17 1 3 2")
        stim.append("D H 0 40 0 0 2")
        stim.append("D H 0 50 0 2 2")
        stim.append("D H 0 51 0 1 2")
        stim.append("D T 0 52 2")
        stim.append("W 0 23 50")
        emit_block(0, 23, lost=(17, 40, 50, 51), stats_lost=(52,))
        emit_block(1, 23)
        stim.append("P 0")
        emit_block(0, 24, lost=(17,))
        emit_block(1, 24)
    elif name == "reset":
        counters_checked = False
        for block in range(50, 52):
            for beam in range(3):
                emit_block(beam, block, epoch=int(block == 50))
        # Part of a beam-block, then reset in mid-traffic
        data = series.block(1, 52)
        for trial in range(40):
            for s in range(BLOCK):
                total, count, invalid = data[trial][s]
                stim.append("S %d %d %d %d %d %d %d %d %d %d %d" % (
                    1, 52, 0, 0, trial, s, total & 0x7FFF, count, invalid,
                    int(trial == 0 and s == 0), 0))
        partial = model.block(1, 52, 0, 0, data)[:40 * BLOCK]
        for r in partial:
            expect.append("E " + " ".join(str(v & 0xFFFF) if i == 6 else str(v)
                                          for i, v in enumerate(r)))
        stim.append("R 5")
        expect.append("R")
        model.reset()
        for block in range(53, 55):
            for beam in range(3):
                emit_block(beam, block)
    else:
        raise SystemExit("unknown scenario " + name)

    with open(outdir + "/cfg.txt", "w", encoding="ascii") as handle:
        for bank in banks:
            handle.write(bank.line() + "\n")
    with open(outdir + "/stim.txt", "w", encoding="ascii") as handle:
        handle.write("\n".join(stim) + "\nX\n")
    with open(outdir + "/expect.txt", "w", encoding="ascii") as handle:
        handle.write("\n".join(expect) + "\n")
        if counters_checked:
            for (counter, beam), value in sorted(model.counts.items()):
                handle.write("C %d %d %d\n" % (counter, beam, value))
            for code, beam, info in model.logs:
                handle.write("L %d %d %d\n" % (code, beam, info))
        handle.write("X\n")


if __name__ == "__main__":
    write_scenario(sys.argv[1], sys.argv[2])
