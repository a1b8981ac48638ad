# =============================================================================
# pmt_pulses.py : noise spectra, dispersed pulses, brute-force search
# =============================================================================
"""Noise spectra with injected dispersed pulses, and the floating-point search.

Spectra are unsigned 8-bit Stokes I, indexed [spectrum, beam, channel]. Each
channel has its own mean and standard deviation (a smooth bandpass), and
quantization clips at 0 and 255.

A pulse at fine trial t has a sweep of 2t samples between the band edges,
spread over the channels by the cold-plasma law (delay proportional to
f^-2). Its arrival is the sample at which its leading edge reaches the low
edge of the band. Channel c carries the pulse over samples
[arrival - lead_c, arrival - lead_c + width) with lead_c = round(2t u(f_c)),
rounded half up, u(f) = (f_low^-2 - f^-2) / (f_low^-2 - f_high^-2) and f_c the
centre of channel c (channel 0 at the low edge).

The brute-force search dedisperses every trial with the same integer delays,
normalizes with the true noise, sums boxcars of 1 to 64 samples ending at each
sample and reports S/N = sum / sqrt(channels * width) and the sample at which
the best box ends.
"""

import dataclasses
import math
from typing import List, Optional, Sequence

import numpy as np

WIDTHS = (1, 2, 4, 8, 16, 32, 64)
DISPERSION_MS = 4.148808
SAMPLE_TIME_MS = 0.131072


# ------------------------------------------------------------------------------
# Band
# ------------------------------------------------------------------------------
@dataclasses.dataclass
class Band:
    """Channel centre frequencies in MHz between the band edges."""

    frequencies: np.ndarray
    f_low: float
    f_high: float

    @classmethod
    def edges(cls, f_low: float, f_high: float, num_channels: int) -> "Band":
        """Channel c centred at f_low + (c + 0.5) (f_high - f_low) / channels."""
        width = (f_high - f_low) / num_channels
        return cls(f_low + (np.arange(num_channels) + 0.5) * width, f_low, f_high)

    def fraction(self) -> np.ndarray:
        """u(f) per channel: 0 at the low edge, 1 at the high edge, in proportion to f^-2."""
        low = self.f_low ** -2
        return (low - self.frequencies ** -2) / (low - self.f_high ** -2)

    def lead(self, trial: float) -> np.ndarray:
        """Samples by which each channel leads the low edge, rounded half up."""
        return np.floor(2.0 * trial * self.fraction() + 0.5).astype(np.int64)

    def dm(self, trial: float) -> float:
        """Dispersion measure (pc cm^-3) of a fine trial."""
        span = (self.f_low / 1000.0) ** -2 - (self.f_high / 1000.0) ** -2
        return 2.0 * trial * SAMPLE_TIME_MS / (DISPERSION_MS * span)


# ------------------------------------------------------------------------------
# Noise and pulses
# ------------------------------------------------------------------------------
@dataclasses.dataclass
class Pulse:
    beam: int
    trial: float        # fine trial (sweep = 2 * trial samples)
    width: int          # samples, 1 to 64
    arrival: int        # sample index at the bottom of the band
    snr: float          # ideal matched S/N with true noise

    def amplitude(self, num_channels: int) -> float:
        """Per channel and sample, in noise standard deviations."""
        return self.snr / math.sqrt(num_channels * self.width)


@dataclasses.dataclass
class Noise:
    mean: np.ndarray     # [beam, channel]
    sigma: np.ndarray    # [beam, channel]


def bandpass(num_beams: int, num_channels: int, rng: np.random.Generator) -> Noise:
    """Smooth bandpass with a mean near 90 codes and a spread near 12 codes."""
    position = np.linspace(0.0, 1.0, num_channels)
    mean = np.empty((num_beams, num_channels))
    for beam in range(num_beams):
        tilt = rng.uniform(-15, 15)
        ripple = rng.uniform(2, 8)
        phase = rng.uniform(0, 2 * math.pi)
        mean[beam] = 90 + tilt * (position - 0.5) + ripple * np.sin(6 * math.pi * position + phase)
        edge = np.minimum(position, 1 - position)
        mean[beam] *= 0.7 + 0.3 * np.minimum(edge / 0.05, 1.0)
    sigma = mean / 7.5
    return Noise(mean, sigma)


def make_spectra(num_spectra: int, num_beams: int, num_channels: int, pulses: Sequence[Pulse],
                 band: Band, rng: np.random.Generator, noise: Optional[Noise] = None):
    """(spectra uint8 [spectrum, beam, channel], noise) with the pulses added."""
    if noise is None:
        noise = bandpass(num_beams, num_channels, rng)
    level = rng.standard_normal((num_spectra, num_beams, num_channels))
    for pulse in pulses:
        lead = band.lead(pulse.trial)
        amplitude = pulse.amplitude(num_channels)
        for channel in range(num_channels):
            start = pulse.arrival - lead[channel]
            first = max(start, 0)
            last = min(start + pulse.width, num_spectra)
            if last > first:
                level[first:last, pulse.beam, channel] += amplitude
    values = noise.mean[None] + noise.sigma[None] * level
    spectra = np.clip(np.rint(values), 0, 255).astype(np.uint8)
    return spectra, noise


def spaced_pulses(num_pulses: int, num_beams: int, num_trials: int, first_sample: int, spacing: int,
                  rng: np.random.Generator, snr_range=(12.0, 30.0)) -> List[Pulse]:
    """Pulses across the trial range and the seven widths, spaced in time per beam.

    The dispersion measure is drawn uniformly between the first and last
    trial, so most pulses fall between two trials as real ones do.
    """
    pulses = []
    for index in range(num_pulses):
        beam = index % num_beams
        slot = index // num_beams
        trial = round(float(rng.uniform(0, num_trials - 1)), 3)
        width = int(rng.choice(WIDTHS)) if rng.random() < 0.5 else int(rng.integers(1, 65))
        arrival = first_sample + slot * spacing + int(rng.integers(0, spacing // 4 + 1))
        snr = float(rng.uniform(*snr_range))
        pulses.append(Pulse(beam, trial, width, arrival, snr))
    return pulses


# ------------------------------------------------------------------------------
# Brute-force search
# ------------------------------------------------------------------------------
def dedisperse(normalized: np.ndarray, band: Band, trial: float, first: int, last: int) -> np.ndarray:
    """Sum over channels of normalized[sample, channel] aligned to the band bottom.

    Returns samples first..last-1; samples before the data count as zero.
    """
    lead = band.lead(trial)
    num_spectra, num_channels = normalized.shape
    times = np.arange(first, last)
    index = times[None, :] - lead[:, None]
    inside = (index >= 0) & (index < num_spectra)
    values = normalized[np.clip(index, 0, num_spectra - 1), np.arange(num_channels)[:, None]]
    return np.where(inside, values, 0.0).sum(axis=0)


def brute_force(spectra: np.ndarray, noise: Noise, band: Band, pulse: Pulse, num_trials: int,
                margin: int = 96):
    """Best (S/N, trial, width, end sample) near one pulse over every trial and width."""
    normalized = (spectra[:, pulse.beam, :].astype(np.float64) - noise.mean[pulse.beam]) / noise.sigma[pulse.beam]
    num_spectra, num_channels = normalized.shape
    first = max(pulse.arrival - margin, 0)
    last = min(pulse.arrival + pulse.width + margin, num_spectra)

    # Every trial at once: series[trial, time] for times first-64 .. last-1
    leads = np.stack([band.lead(trial) for trial in range(num_trials)])
    times = np.arange(first - 64, last)
    index = times[None, None, :] - leads[:, :, None]
    inside = (index >= 0) & (index < num_spectra)
    values = normalized[np.clip(index, 0, num_spectra - 1), np.arange(num_channels)[None, :, None]]
    series = np.where(inside, values, 0.0).sum(axis=1)
    running = np.concatenate([np.zeros((num_trials, 1)), np.cumsum(series, axis=1)], axis=1)

    best = (-math.inf, 0, 0, 0)
    for width in WIDTHS:
        box = running[:, 64:] - running[:, 64 - width:running.shape[1] - width]
        snr = box / math.sqrt(num_channels * width)
        trial, peak = np.unravel_index(int(np.argmax(snr)), snr.shape)
        if snr[trial, peak] > best[0]:
            best = (float(snr[trial, peak]), int(trial), width, first + int(peak) - 1)
    return best


def sensitivity(pulses: Sequence[Pulse], references: Sequence[float], found: Sequence[Optional[float]],
                fraction: float = 0.9, required: float = 0.9):
    """(passed, share reaching the fraction, misses) for found S/N against references."""
    misses = []
    hits = 0
    for pulse, reference, value in zip(pulses, references, found):
        if value is not None and value >= fraction * reference:
            hits += 1
        else:
            misses.append((pulse, reference, value))
    share = hits / max(len(pulses), 1)
    return share >= required, share, misses
