#!/usr/bin/env python3
# =============================================================================
# cnd_model.py : clustering reference model and test vectors
# =============================================================================
"""Reference model of the clustering unit, written from the detection chapter
of the datapath specification, and the writer of the unit-test vectors.

Usage: cnd_model.py SCENARIO OUTDIR
Writes OUTDIR/cfg.txt, OUTDIR/stim.txt and OUTDIR/expect.txt.
"""

import functools
import random
import sys

NUM_BEAMS = 4
NUM_TRIALS = 128
BLOCK = 32
SLOTS = 16
MASK32 = 0xFFFFFFFF

FREE, OPEN, CLOSED = 0, 1, 2

FLAG_CONTINUATION = 1 << 0
FLAG_TRIGGERED = 1 << 2
FLAG_SATURATED = 1 << 3
FLAG_TABLE_FULL = 1 << 4

COUNT_OPENED = 0
COUNT_DROPPED = 1
COUNT_RECORDS = 2
COUNT_LOST = 3
LOG_TABLE_FULL = 1
LOG_TABLE_ECC = 2


def serial(a, b):
    """(a - b) modulo 2^32 as a signed number."""
    value = (a - b) & MASK32
    return value - (1 << 32) if value & 0x80000000 else value


class Bank:
    def __init__(self, candidate=896, trigger=1280, trial_gap=2, time_gap=2):
        self.candidate = candidate
        self.trigger = trigger
        self.trial_gap = trial_gap
        self.time_gap = time_gap

    def line(self):
        return "%d %d 128 4 %d %d 0 1025" % (self.candidate & 0xFFFF, self.trigger & 0xFFFF,
                                             self.trial_gap, self.time_gap)


class Slot:
    def __init__(self):
        self.state = FREE
        self.continuation = 0
        self.start = self.end = self.peak = 0
        self.trial_first = self.trial_last = self.peak_trial = 0
        self.width = self.snr = self.members = self.fraction = 0
        self.chain = 0


class CndModel:
    def __init__(self, banks):
        self.banks = banks
        self.tables = [[Slot() for _ in range(SLOTS)] for _ in range(NUM_BEAMS)]
        self.sequence = [0] * NUM_BEAMS
        self.full_mark = [0] * NUM_BEAMS
        self.loaded = None
        self.records = []
        self.offers = []
        self.marks = []
        self.done = []
        self.counts = {}
        self.logs = []

    def count(self, counter, beam, amount=1):
        key = (counter, beam)
        self.counts[key] = self.counts.get(key, 0) + amount

    def release(self, beam, indices, bank):
        table = self.tables[beam]

        def order(a, b):
            d = serial(table[a].peak, table[b].peak)
            if d != 0:
                return d
            return table[a].peak_trial - table[b].peak_trial

        for i in sorted(indices, key=functools.cmp_to_key(order)):
            c = table[i]
            triggered = c.snr >= bank.trigger
            flags = (FLAG_CONTINUATION if c.continuation else 0) | \
                    (FLAG_TRIGGERED if triggered else 0) | \
                    (FLAG_SATURATED if c.snr == 32767 else 0) | \
                    (FLAG_TABLE_FULL if self.full_mark[beam] else 0)
            self.full_mark[beam] = 0
            if not c.continuation:
                c.chain = self.sequence[beam]
            self.records.append((c.peak, c.start, c.end, c.peak_trial, c.trial_first,
                                 c.trial_last, c.snr & 0xFFFF, beam, c.width, c.fraction, flags,
                                 c.members, self.sequence[beam], c.chain))
            self.sequence[beam] = (self.sequence[beam] + 1) & 0xFFFF
            self.count(COUNT_RECORDS, beam)
            if triggered:
                self.offers.append((beam, c.peak, c.peak_trial, c.width, c.snr & 0xFFFF))

    def beam_block(self, beam, block, bank_index, epoch, results, lost_slots=(), end=True):
        bank = self.banks[bank_index]
        table = self.tables[beam]
        if self.loaded != beam:
            mask = 0
            for i in lost_slots:
                table[i] = Slot()
                mask |= 1 << i
                self.count(COUNT_LOST, beam)
            if mask:
                self.logs.append((LOG_TABLE_ECC, beam, (mask << 16) | (block & 0xFFFF)))
            self.loaded = beam
        if epoch:
            self.release(beam, [i for i in range(SLOTS) if table[i].state == OPEN], bank)
            for i in range(SLOTS):
                table[i] = Slot()
        drops = 0
        for trial, sample, width, snr, snr_valid, fraction in results:
            if not snr_valid or snr < bank.candidate:
                continue
            peak = (block * BLOCK + sample) & MASK32
            start = (peak - ((1 << width) - 1)) & MASK32
            self.marks.append((beam, peak, trial))
            matches = []
            for i, c in enumerate(table):
                if c.state == FREE:
                    continue
                time_ok = serial(c.end, start - bank.time_gap) >= 0 and \
                    serial(peak + bank.time_gap, c.start) >= 0
                trial_ok = trial - bank.trial_gap <= c.trial_last and \
                    trial + bank.trial_gap >= c.trial_first
                if time_ok and trial_ok:
                    matches.append(i)
            joined = [i for i in matches if table[i].state == OPEN]
            if joined:
                c = table[joined[0]]
                if serial(start, c.start) < 0:
                    c.start = start
                if serial(peak, c.end) > 0:
                    c.end = peak
                c.trial_first = min(c.trial_first, trial)
                c.trial_last = max(c.trial_last, trial)
                if snr > c.snr:
                    c.peak, c.peak_trial, c.width, c.snr = peak, trial, width, snr
                c.members = min(c.members + 1, 65535)
                c.fraction = min(c.fraction, fraction)
                continue
            free = [i for i in range(SLOTS) if table[i].state == FREE]
            closed = [i for i in range(SLOTS) if table[i].state == CLOSED]
            if not free and not closed:
                drops += 1
                self.full_mark[beam] = 1
                self.count(COUNT_DROPPED, beam)
                continue
            slot = Slot()
            slot.state = OPEN
            parents = [i for i in matches if table[i].state == CLOSED]
            slot.continuation = int(bool(parents))
            if parents:
                slot.chain = table[parents[0]].chain
            slot.start, slot.end, slot.peak = start, peak, peak
            slot.trial_first = slot.trial_last = slot.peak_trial = trial
            slot.width, slot.snr, slot.members, slot.fraction = width, snr, 1, fraction
            table[(free or closed)[0]] = slot
            self.count(COUNT_OPENED, beam)
        if not end:
            return
        # End of the beam-block
        for i in range(SLOTS):
            if table[i].state == CLOSED:
                table[i] = Slot()
        closing = [i for i in range(SLOTS)
                   if table[i].state == OPEN and (table[i].peak >> 5) != (block & (MASK32 >> 5))]
        self.release(beam, closing, bank)
        for i in closing:
            table[i].state = CLOSED
        self.done.append((beam, block))
        if drops:
            self.logs.append((LOG_TABLE_FULL, beam, (min(drops, 65535) << 16) | (block & 0xFFFF)))


# -----------------------------------------------------------------------------
# Stimulus
# -----------------------------------------------------------------------------
class Field:
    """Box results of one beam-block: background plus planted events."""

    def __init__(self, rng, noise_rate=0.0005):
        self.rng = rng
        self.noise_rate = noise_rate
        self.values = {}

    def put(self, trial, sample, snr, width=0, fraction=255):
        if 0 <= trial < NUM_TRIALS and 0 <= sample < BLOCK:
            old = self.values.get((trial, sample))
            if old is None or old[1] < snr:
                self.values[(trial, sample)] = (width, min(snr, 32767), fraction)

    def results(self):
        rng = self.rng
        out = []
        for trial in range(NUM_TRIALS):
            for sample in range(BLOCK):
                if (trial, sample) in self.values:
                    width, snr, fraction = self.values[(trial, sample)]
                    out.append((trial, sample, width, snr, 1, fraction))
                    continue
                roll = rng.random()
                if roll < 0.03:
                    out.append((trial, sample, 0, 0, 0, 0))
                elif roll < 0.03 + self.noise_rate:
                    out.append((trial, sample, rng.randint(0, 6), rng.randint(896, 1100), 1,
                                rng.randint(128, 255)))
                else:
                    out.append((trial, sample, rng.randint(0, 6), rng.randint(-600, 895), 1,
                                rng.randint(128, 255)))
        return out


def blob(field, trial, sample, peak_snr, trial_span=3, time_span=3, width=2):
    for dt in range(-trial_span, trial_span + 1):
        for ds in range(-time_span, time_span + 1):
            snr = peak_snr - 128 * (abs(dt) + abs(ds))
            if snr >= 900:
                field.put(trial + dt, sample + ds, snr, width, 200 + abs(dt))


def write_scenario(name, outdir):
    rng = random.Random(sum(ord(c) for c in name) * 7)
    banks = [Bank(), Bank(candidate=1100, trigger=2000, trial_gap=4, time_gap=1)]
    model = CndModel(banks)
    stim = []
    earlier = []
    counters_checked = True

    def emit_block(beam, block, field, bank=0, epoch=0, lost_slots=(), trials=NUM_TRIALS):
        results = field.results()[:trials * BLOCK]
        for trial, sample, width, snr, valid, fraction in results:
            stim.append("S %d %d %d %d %d %d %d %d %d %d %d %d" % (
                beam, block, bank, epoch, trial, sample, width, snr & 0xFFFF, valid, fraction,
                int(trial == 0 and sample == 0),
                int(trial == NUM_TRIALS - 1 and sample == BLOCK - 1)))
        model.beam_block(beam, block, bank, epoch, results, lost_slots=lost_slots,
                         end=trials == NUM_TRIALS)

    if name == "basic":
        order = [0, 1, 2, 3]
        for block in range(1000, 1006):
            rng.shuffle(order)
            for beam in order:
                field = Field(rng)
                for _ in range(rng.randint(1, 6)):
                    blob(field, rng.randint(0, 127), rng.randint(0, 31),
                         rng.choice([1000, 1300, 2500, 6000, 40000]),
                         rng.randint(0, 3), rng.randint(0, 3), rng.randint(0, 6))
                # Pulses that straddle the block boundary
                if block % 2 == 0:
                    blob(field, 64, 31, 3000, 2, 2, 1)
                else:
                    blob(field, 64, 0, 2600, 2, 2, 1)
                epoch = int(block == 1000 or (beam == 3 and block == 1003))
                bank = 1 if (beam == 2 and block >= 1004) else 0
                emit_block(beam, block, field, bank=bank, epoch=epoch)
        emit_block(1, 1006, Field(rng))
        emit_block(1, 1007, Field(rng))
    elif name == "smear":
        # A strong low-DM impulse smears across every higher trial over several blocks,
        # and a real pulse arrives inside the smear three blocks later
        base = 2000
        for step in range(5):
            block = base + step
            field = Field(rng, noise_rate=0.0)
            if step == 0:
                for trial in range(0, 3):
                    field.put(trial, 4, 20000, 0)
            for trial in range(3, NUM_TRIALS):
                sample = 4 + trial - 32 * step
                for ds in range(-1, 2):
                    field.put(trial, sample + ds, 1000 + (trial % 7) * 10, 3, 180)
            if step == 3:
                for dt in range(-1, 2):
                    field.put(100 + dt, 4 + 100 - 96, 4000 - 300 * abs(dt), 1, 250)
            emit_block(0, block, field, epoch=int(step == 0))
            emit_block(1, block, Field(rng), epoch=int(step == 0))
        real = [r for r in model.records if r[7] == 0 and r[3] in (99, 100, 101) and
                r[6] == 4000]
        offered = [o for o in model.offers if o[0] == 0 and o[4] == 4000]
        if len(real) != 1 or len(offered) != 1:
            raise SystemExit("smear scenario does not isolate the real pulse")
    elif name == "storm":
        # More separate events than slots in one beam-block
        for block in range(300, 304):
            for beam in (2, 0):
                field = Field(rng)
                if beam == 2 and block in (301, 302):
                    for k in range(40):
                        field.put((k * 3) % NUM_TRIALS, (k * 7) % BLOCK, 1500 + k, 0)
                emit_block(beam, block, field, epoch=int(block == 300))
    elif name == "ecc":
        for block in range(40, 43):
            for beam in range(2):
                field = Field(rng)
                blob(field, 20 + beam, 31, 3000, 1, 1, 0)
                blob(field, 90, 31, 2000, 1, 1, 0)
                emit_block(beam, block, field, epoch=int(block == 40))
        # Beam 1 is saved when beam 0 is restored; its words are then corrupted
        emit_block(0, 43, Field(rng))
        table = model.tables[1]
        open_slots = [i for i in range(SLOTS) if table[i].state == OPEN]
        if len(open_slots) < 2:
            raise SystemExit("ecc scenario needs two open slots")
        stim.append("D 1 %d 2" % open_slots[0])
        stim.append("D 1 %d 1" % open_slots[1])
        emit_block(1, 43, Field(rng), lost_slots=(open_slots[0],))
        emit_block(0, 44, Field(rng))
        emit_block(1, 44, Field(rng))
    elif name == "order":
        # A cluster spanning samples 100 to 164 with its peak at 110, and a short one at
        # 130 to 131 on another trial: records must still leave in peak-time order
        long_cluster = {}
        for seq in range(100, 165):
            long_cluster[seq] = 2000 if seq == 110 else 1000
        for block in range(3, 7):
            field = Field(rng, noise_rate=0.0)
            for seq, snr in long_cluster.items():
                if seq // BLOCK == block:
                    field.put(50, seq % BLOCK, snr, 0)
            for seq in (130, 131):
                if seq // BLOCK == block:
                    field.put(90, seq % BLOCK, 1500, 0)
            emit_block(0, block, field, epoch=int(block == 3))
        peaks = [r[0] for r in model.records if r[7] == 0]
        if peaks != sorted(peaks) or 110 not in peaks or 131 not in peaks and 130 not in peaks:
            raise SystemExit("order scenario does not give the expected records")
    elif name == "gap":
        # Events that reach a cluster only through the time gap G_S = 2, before its
        # start and after its end, and one event a sample too early to join
        for step in range(3):
            block = 700 + step
            field = Field(rng, noise_rate=0.0)
            if step == 0:
                for sample in (10, 11, 12):
                    field.put(40, sample, 1500, 0)
                field.put(41, 8, 1400, 0)
                field.put(42, 6, 1300, 0)
                field.put(43, 14, 1200, 0)
                field.put(90, 20, 1500, 0)
                field.put(91, 17, 1400, 0)
            emit_block(0, block, field, epoch=int(step == 0))
        if len(model.records) != 3:
            raise SystemExit("gap scenario does not give three records")
    elif name == "reset":
        # Reset in mid-traffic, inside a beam-block, then a fresh start
        counters_checked = False
        for block in range(500, 502):
            for beam in range(3):
                field = Field(rng)
                blob(field, 30 + 20 * beam, 31, 2500, 1, 1, 0)
                blob(field, 100, 5, 1500, 1, 1, 0)
                emit_block(beam, block, field, epoch=int(block == 500))
        field = Field(rng, noise_rate=0.01)
        blob(field, 10, 3, 3000, 2, 2, 0)
        emit_block(1, 502, field, trials=40)
        stim.append("R 5")
        earlier.append(model)
        model = CndModel(banks)
        for block in range(503, 505):
            for beam in range(3):
                field = Field(rng)
                blob(field, 64, 31, 2500, 1, 1, 0)
                emit_block(beam, block, field)
    else:
        raise SystemExit("unknown scenario " + name)

    with open(outdir + "/cfg.txt", "w", encoding="ascii") as handle:
        for bank in banks:
            handle.write(bank.line() + "\n")
    with open(outdir + "/stim.txt", "w", encoding="ascii") as handle:
        handle.write("\n".join(stim) + "\nX\n")
    with open(outdir + "/expect.txt", "w", encoding="ascii") as handle:
        for part in earlier + [model]:
            for r in part.records:
                handle.write("R " + " ".join(str(v) for v in r) + "\n")
            for o in part.offers:
                handle.write("O " + " ".join(str(v) for v in o) + "\n")
            for m in part.marks:
                handle.write("M " + " ".join(str(v) for v in m) + "\n")
            for d in part.done:
                handle.write("K %d %d\n" % d)
            if part is not model:
                handle.write("Z\n")
        if counters_checked:
            for (counter, beam), value in sorted(model.counts.items()):
                handle.write("C %d %d %d\n" % (counter, beam, value))
            for code, beam, info in model.logs:
                handle.write("L %d %d %d\n" % (code, beam, info))
        handle.write("X\n")


if __name__ == "__main__":
    write_scenario(sys.argv[1], sys.argv[2])
