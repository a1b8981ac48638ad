#!/usr/bin/env python3
# =============================================================================
# make_cases.py : normalization test spectra and expected results
# =============================================================================
"""Writes the slot tokens and expected spectra of the normalization unit test.

Usage: make_cases.py OUTPUT_FOLDER [--channels N] [--seed N] [--no-zero-dm]

The expected values come from the model below, written from the
normalization specification (statistics, inverse square root, clip, zero-DM
mean with its reciprocal table, flagging rules, counters and log).

stimulus.txt holds one command per line (hexadecimal unless stated):
  K bank mean_shift variance_shift clip zero_dm initial_variance mask
        configuration of a bank, applied while the unit is idle; mask has
        one hex digit per four channels, channel 0 in the last digit
  T beam seq epoch bank has_buffer buffer present error_word
        a slot token; error_word is the word whose pool read reports an
        error (ffff for none); with a buffer, NUM_CHANNELS/8 lines "D word"
        follow, channel 8w+k in bits 8k+7:8k of word w
  S beam pair      double-bit error in a statistics word, injected while idle
  U                double-bit error in beat 6 of the next spectrum's buffer
  W cycles         wait until idle, then the given number of cycles (decimal)
  R cycles         reset in mid-traffic for the given cycles (decimal), with the
                   last token still inside the unit; its spectrum is skipped
  L held           wait until idle, then hold the log port (1) or release it (0)
spectra.txt: per spectrum "S beam seq epoch bank invalid_from counters"
  (invalid_from = first invalid beat, ff for none; counters = bit mask of the
  counter ids the spectrum increments), then NUM_CHANNELS/32 lines of 64 hex
  digits, or "X" for a beat whose data is not checked.
log.txt: code beam info, in any order.
lost.txt: LOG_LOST increments (decimal), which are not tied to a spectrum.
"""

import argparse
import math
import os
import sys

import numpy as np

NUM_BEAMS = 4
SEQ_MASK = 0xFFFFFFFF
VARIANCE_FLOOR = 256
FLAG = -128

SPECTRA, NO_BUFFER, MISSING_BLOCKS, NO_VALID_CHANNELS, READ_ERROR, STATISTICS_ECC, \
    BUFFER_ECC, EPOCH_CLEAR, LOG_LOST = range(9)
LOG_STATISTICS_ECC, LOG_READ_ERROR, LOG_BUFFER_ECC = 1, 2, 3
UE_BEAT = 6


# ------------------------------------------------------------------------------
# Shared inverse square root, as its datapath section defines it
# ------------------------------------------------------------------------------
SEED = [0 if i < 16 else int(math.floor(32768.0 / math.sqrt((i + 0.5) / 16.0) + 0.5))
        for i in range(64)]


def inv_sqrt(x):
    if x == 0:
        return 0, 0
    e = (x.bit_length() - 1) // 2
    m = (x << (30 - 2 * e)) & 0xFFFFFFFF
    mh = m >> 16
    y0 = SEED[mh >> 10]
    q = (y0 * y0) >> 15
    t = ((mh * q) >> 14) & ((1 << 19) - 1)
    c = 0 if t >= 98304 else 98304 - t
    return min((y0 * c) >> 16, 65535), e


def reciprocal(n):
    return ((1 << 25) + n) // (2 * n)


def clamp(value, low, high):
    return max(low, min(high, value))


# ------------------------------------------------------------------------------
# Model
# ------------------------------------------------------------------------------
class Bank:
    def __init__(self, channels, mean_shift, variance_shift, clip, zero_dm, initial_variance,
                 mask=None):
        self.mean_shift = mean_shift
        self.variance_shift = variance_shift
        self.clip = clip
        self.zero_dm = zero_dm
        self.initial_variance = initial_variance
        self.mask = [False] * channels if mask is None else list(mask)


class Model:
    def __init__(self, channels, zero_dm_build):
        self.channels = channels
        self.zero_dm_build = zero_dm_build
        # entry per (beam, channel): None = not seeded, else [mean, variance]
        self.stats = [[None] * channels for _ in range(NUM_BEAMS)]
        self.banks = [None, None]
        self.ecc_words = set()
        self.spectra = []
        self.counts = {}
        self.log = []
        self.log_held = False
        self.log_fill = 0
        self.lost = 0

    def count(self, ident, beam):
        self.counts[(ident, beam)] = self.counts.get((ident, beam), 0) + 1
        self.spectrum_counters |= 1 << ident

    def event(self, code, beam, info):
        """An error-log event. While the port is held the four-entry FIFO fills,
        and every later event is lost and counted."""
        if self.log_held and self.log_fill == 4:
            self.lost += 1
            return
        self.log_fill += self.log_held
        self.log.append((code, beam, info))

    def hold_log(self, held):
        self.log_held = held
        self.log_fill = 0

    def reset(self):
        self.stats = [[None] * self.channels for _ in range(NUM_BEAMS)]
        self.ecc_words = set()

    def normalize(self, beam, channel, x, bank):
        entry = self.stats[beam][channel]
        if entry is None:
            self.stats[beam][channel] = [x << 16, bank.initial_variance]
            return 0
        mean, variance = entry
        d = (x << 16) - mean
        e = d >> 8
        m, s = inv_sqrt(max(variance, VARIANCE_FLOOR))
        z0 = (e * m + (1 << (10 + s))) >> (11 + s)
        z = clamp(z0, -bank.clip, bank.clip)
        entry[0] = mean + (d >> bank.mean_shift)
        entry[1] = variance + ((e * e - variance) >> bank.variance_shift)
        assert 0 <= entry[0] < (1 << 24) and 0 <= entry[1] < (1 << 32)
        return z

    def token(self, beam, seq, epoch, bank_index, has_buffer, present, error_word, data,
              buffer_ecc):
        bank = self.banks[bank_index]
        n = self.channels
        if epoch:
            self.stats[beam] = [None] * n
            self.ecc_words = {word for word in self.ecc_words if word[0] != beam}
        valid = []
        for c in range(n):
            valid.append(has_buffer and present[c // 256] and not bank.mask[c]
                         and c // 8 != error_word)
        z = [FLAG] * n
        ecc_seen = False
        for p in range(n // 2):
            lanes = (2 * p, 2 * p + 1)
            if not (valid[lanes[0]] or valid[lanes[1]]):
                continue
            if (beam, p) in self.ecc_words:
                self.ecc_words.discard((beam, p))
                ecc_seen = True
                self.event(LOG_STATISTICS_ECC, beam, ((seq & 0xFFFF) << 16) | (2 * p))
                for c in lanes:
                    self.stats[beam][c] = None
            for c in lanes:
                if valid[c]:
                    z[c] = self.normalize(beam, c, int(data[c]), bank)
        total = sum(z[c] for c in range(n) if valid[c])
        count = sum(1 for c in range(n) if valid[c])
        zdm = 0 if count == 0 else (total * reciprocal(count) + (1 << 23)) >> 24
        assert abs(zdm) <= bank.clip
        subtract = self.zero_dm_build and bank.zero_dm
        y = []
        for c in range(n):
            if z[c] == FLAG or not subtract:
                y.append(z[c])
            else:
                y.append(clamp(z[c] - zdm, -bank.clip, bank.clip))
        read_error = has_buffer and error_word < n // 8 and present[error_word * 8 // 256]
        invalid_from = None
        if read_error:
            invalid_from = 0
            self.event(LOG_READ_ERROR, beam, seq)
        elif buffer_ecc:
            invalid_from = UE_BEAT
        if buffer_ecc:
            self.event(LOG_BUFFER_ECC, beam, seq)
        beats = []
        for b in range(n // 32):
            if buffer_ecc and b == UE_BEAT:
                beats.append(None)
                continue
            value = 0
            for k in range(32):
                value |= (y[32 * b + k] & 0xFF) << (8 * k)
            beats.append(value)
        self.spectrum_counters = 0
        self.count(SPECTRA, beam)
        if not has_buffer:
            self.count(NO_BUFFER, beam)
        if has_buffer and not all(present):
            self.count(MISSING_BLOCKS, beam)
        if count == 0:
            self.count(NO_VALID_CHANNELS, beam)
        if read_error:
            self.count(READ_ERROR, beam)
        if ecc_seen:
            self.count(STATISTICS_ECC, beam)
        if buffer_ecc:
            self.count(BUFFER_ECC, beam)
        if epoch:
            self.count(EPOCH_CLEAR, beam)
        self.spectra.append((beam, seq, epoch, bank_index, invalid_from, self.spectrum_counters,
                             beats))


# ------------------------------------------------------------------------------
# Case list
# ------------------------------------------------------------------------------
def build(out, channels, seed, zero_dm_build):
    rng = np.random.default_rng(seed)
    model = Model(channels, zero_dm_build)
    blocks = channels // 256
    words = channels // 8
    lines = []
    base_mean = np.array([40 + (c * 37) % 120 for c in range(channels)], dtype=float)
    base_sigma = np.array([3 + (c % 11) for c in range(channels)], dtype=float)
    seqs = [1000 + 7 * beam for beam in range(NUM_BEAMS)]
    next_buffer = [0]
    pending_ue = [False]

    def configure(index, mean_shift, variance_shift, clip, zero_dm, initial_variance, masked):
        mask = [c in masked for c in range(channels)]
        model.banks[index] = Bank(channels, mean_shift, variance_shift, clip, zero_dm,
                                  initial_variance, mask)
        value = 0
        for c in range(channels):
            if mask[c]:
                value |= 1 << c
        lines.append(f"K {index} {mean_shift:x} {variance_shift:x} {clip:x} {zero_dm:x} "
                     f"{initial_variance:08x} {value:0{channels // 4}x}")

    def spectrum(beam, pulse=0.0, spikes=0):
        data = rng.normal(base_mean + 10 * beam, base_sigma) + pulse
        for _ in range(spikes):
            data[rng.integers(channels)] = 255
        return np.clip(np.rint(data), 0, 255).astype(int)

    def token(beam, epoch=0, bank=0, has_buffer=1, present=None, error_word=0xFFFF, pulse=0.0,
              spikes=0):
        seq = seqs[beam]
        seqs[beam] += 1
        present = [1] * blocks if present is None else present
        data = spectrum(beam, pulse, spikes)
        buffer = next_buffer[0] % 60
        next_buffer[0] += 1
        present_bits = sum(bit << i for i, bit in enumerate(present))
        lines.append(f"T {beam:x} {seq:08x} {epoch:x} {bank:x} {has_buffer:x} {buffer:x} "
                     f"{present_bits:x} {error_word:x}")
        if has_buffer:
            for w in range(words):
                value = 0
                for k in range(8):
                    value |= int(data[8 * w + k]) << (8 * k)
                lines.append(f"D {value:016x}")
        model.token(beam, seq, epoch, bank, has_buffer, present, error_word, data,
                    pending_ue[0])
        pending_ue[0] = False

    # Banks: zero-DM on with a few masked channels, and zero-DM off with other shifts
    configure(0, 4, 5, 100, 1, 64 << 16, {3, 100, 101, channels - 1})
    configure(1, 2, 3, 40, 0, 16 << 16, {0, 1, 2, 77})

    # Epoch start on every beam, then steady noise with spikes and broadband pulses
    for beam in range(NUM_BEAMS):
        token(beam, epoch=1)
    for step in range(40):
        for beam in range(NUM_BEAMS):
            pulse = 25.0 if step % 9 == 5 else 0.0
            token(beam, bank=step % 3 == 2, pulse=pulse, spikes=2 if step % 5 == 1 else 0)

    # Reset in mid-traffic, then a token offered from the first cycle after it
    lines.append("R 10")
    model.reset()
    for beam in range(NUM_BEAMS):
        token(beam)

    # Flagged tokens: no buffer, missing blocks, read errors
    token(0, has_buffer=0)
    token(1, present=[0] * blocks)
    if blocks > 1:
        token(2, present=[1, 0] + [1] * (blocks - 2))
        token(3, present=[0] + [1] * (blocks - 1), error_word=words - 1)
    token(2, error_word=5)
    token(3, error_word=words - 1, bank=1)

    # Double-bit errors in statistics words: both lanes valid, one lane masked
    lines.append("W 20")
    for beam, pair in ((1, 9), (2, 1), (3, 50)):
        lines.append(f"S {beam:x} {pair:x}")
        model.ecc_words.add((beam, pair))
    token(1)
    token(2, bank=1)
    token(3)
    token(3)

    # Six statistics errors of one spectrum while the log port is held: four
    # events wait in the FIFO and two are lost
    lines.append("L 1")
    model.hold_log(True)
    for pair in (4, 11, 17, 30, 45, 70):
        lines.append(f"S 0 {pair:x}")
        model.ecc_words.add((0, pair))
    token(0)
    lines.append("L 0")
    model.hold_log(False)

    # Double-bit error in the spectrum buffer
    lines.append("W 20")
    lines.append("U")
    pending_ue[0] = True
    token(0, pulse=10.0)
    token(1)

    # Every channel masked in bank 1
    lines.append("W 20")
    configure(1, 3, 4, 60, 1, 32 << 16, set(range(channels)))
    token(0, bank=1)
    token(1, bank=1, has_buffer=0)
    token(2, bank=1)

    # New epoch on one beam, then more traffic with clipping at a low level
    lines.append("W 20")
    configure(1, 1, 2, 20, 1, 100 << 16, set(range(0, channels, 16)))
    token(2, epoch=1)
    for step in range(20):
        for beam in range(NUM_BEAMS):
            token(beam, bank=step % 2, spikes=3, pulse=40.0 if step == 7 else 0.0)
    lines.append("W 100")

    os.makedirs(out, exist_ok=True)
    with open(os.path.join(out, "stimulus.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    with open(os.path.join(out, "spectra.txt"), "w") as handle:
        for beam, seq, epoch, bank, invalid_from, counters, beats in model.spectra:
            invalid_text = "ff" if invalid_from is None else f"{invalid_from:x}"
            handle.write(f"S {beam:x} {seq:08x} {epoch:x} {bank:x} {invalid_text} {counters:x}\n")
            for beat in beats:
                handle.write("X\n" if beat is None else f"{beat:064x}\n")
    with open(os.path.join(out, "log.txt"), "w") as handle:
        for code, beam, info in model.log:
            handle.write(f"{code:02x} {beam:02x} {info:08x}\n")
    with open(os.path.join(out, "lost.txt"), "w") as handle:
        handle.write(f"{model.lost}\n")
    print(f"{len(model.spectra)} spectra, {len(model.log)} log events, {model.lost} lost")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out")
    parser.add_argument("--channels", type=int, default=256)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--no-zero-dm", action="store_true")
    args = parser.parse_args()
    build(args.out, args.channels, args.seed, not args.no_zero_dm)
    return 0


if __name__ == "__main__":
    sys.exit(main())
