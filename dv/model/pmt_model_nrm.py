# =============================================================================
# pmt_model_nrm.py : normalization model, per-channel statistics
# =============================================================================

import dataclasses

import numpy as np

from pmt_arith import inv_sqrt_array

FLAG = -128


@dataclasses.dataclass
class NormalizeSettings:
    mean_shift: int = 6
    variance_shift: int = 6
    clip_level: int = 127
    zero_dm_enable: int = 0
    initial_variance: int = 256 << 16
    channel_mask: int = 0           # bit c masks channel c


def reciprocal(count: int) -> int:
    return ((1 << 25) + count) // (2 * count) if count else 0


class Normalize:
    """Running statistics per (beam, channel) and the output spectrum."""

    def __init__(self, num_beams: int, num_channels: int, zero_dm_built: bool = True):
        self.num_channels = num_channels
        self.zero_dm_built = zero_dm_built
        self.seeded = np.zeros((num_beams, num_channels), dtype=bool)
        self.mean = np.zeros((num_beams, num_channels), dtype=np.int64)
        self.variance = np.zeros((num_beams, num_channels), dtype=np.int64)
        self.counters = {}

    def _count(self, name, beam):
        self.counters[(name, beam)] = self.counters.get((name, beam), 0) + 1

    def spectrum(self, beam: int, raw, valid: np.ndarray, epoch_start: bool,
                 settings: NormalizeSettings) -> np.ndarray:
        """Normalized int array of one slot; raw is uint8 (or None), valid a bool mask."""
        if epoch_start:
            self.seeded[beam] = False
            self._count("EPOCH_CLEAR", beam)
        if settings.channel_mask:
            mask = np.array([(settings.channel_mask >> c) & 1 for c in range(self.num_channels)], dtype=bool)
            valid = valid & ~mask
        out = np.full(self.num_channels, FLAG, dtype=np.int64)
        if not valid.any():
            self._count("NO_VALID_CHANNELS", beam)
            self._count("SPECTRA", beam)
            return out
        x = raw.astype(np.int64)
        seeded = self.seeded[beam]
        mean = self.mean[beam]
        variance = self.variance[beam]

        # Seeding samples
        seed = valid & ~seeded
        z = np.zeros(self.num_channels, dtype=np.int64)

        # Normalization against the old statistics
        update = valid & seeded
        d = (x << 16) - mean
        e = d >> 8
        w = np.maximum(variance, 256)
        m, s = inv_sqrt_array(w)
        p = e * m
        z0 = (p + np.left_shift(np.int64(1), 10 + s)) >> (11 + s)
        clip = settings.clip_level
        z = np.where(update, np.clip(z0, -clip, clip), z)
        new_mean = mean + (d >> settings.mean_shift)
        q = e * e
        new_variance = variance + ((q - variance) >> settings.variance_shift)

        # Statistics write
        self.mean[beam] = np.where(update, new_mean, np.where(seed, x << 16, mean))
        self.variance[beam] = np.where(update, new_variance, np.where(seed, settings.initial_variance, variance))
        self.seeded[beam] = seeded | seed

        # Zero-DM
        y = z
        if self.zero_dm_built and settings.zero_dm_enable:
            total = int(z[valid].sum())
            count = int(valid.sum())
            zdm = (total * reciprocal(count) + (1 << 23)) >> 24
            y = np.clip(z - zdm, -clip, clip)
        out = np.where(valid, y, FLAG)
        self._count("SPECTRA", beam)
        return out
