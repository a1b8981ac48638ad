# =============================================================================
# pmt_arith.py : bit-exact integer helpers shared by the model
# =============================================================================

import math

import numpy as np


def seed(index: int) -> int:
    if index < 16:
        return 0
    return int(math.floor(32768.0 / math.sqrt((index + 0.5) / 16.0) + 0.5))


SEED = np.array([seed(index) for index in range(64)], dtype=np.int64)


# ------------------------------------------------------------------------------
# Inverse square root
# ------------------------------------------------------------------------------
def inv_sqrt(x: int):
    """(mantissa, shift) with 1/sqrt(x) ~ mantissa * 2^-15 * 2^-shift; (0, 0) for x = 0."""
    x &= 0xFFFFFFFF
    if x == 0:
        return 0, 0
    position = x.bit_length() - 1
    shift = position // 2
    m = (x << (30 - 2 * shift)) & 0xFFFFFFFF
    mh = m >> 16
    y0 = int(SEED[mh >> 10])
    q = (y0 * y0) >> 15
    t = ((mh * q) >> 14) & 0x7FFFF
    c = 0 if t >= 98304 else 98304 - t
    return min((y0 * c) >> 16, 65535), shift


def inv_sqrt_array(x: np.ndarray):
    """Vector form of inv_sqrt for int64 arrays of values below 2^32."""
    x = np.asarray(x, dtype=np.int64) & 0xFFFFFFFF
    zero = x == 0
    safe = np.where(zero, 1, x)
    _, exponent = np.frexp(safe.astype(np.float64))
    position = exponent.astype(np.int64) - 1
    shift = position // 2
    m = np.left_shift(safe, 30 - 2 * shift) & 0xFFFFFFFF
    mh = m >> 16
    y0 = SEED[mh >> 10]
    q = (y0 * y0) >> 15
    t = ((mh * q) >> 14) & 0x7FFFF
    c = np.where(t >= 98304, 0, 98304 - t)
    y = np.minimum((y0 * c) >> 16, 65535)
    return np.where(zero, 0, y), np.where(zero, 0, shift)


# ------------------------------------------------------------------------------
# Rounding and limits
# ------------------------------------------------------------------------------
def rnd(value, bits):
    """Round half up of value / 2^bits, bits >= 1 (scalars or int64 arrays)."""
    return (value + (1 << (bits - 1))) >> bits


def rnd_array(value: np.ndarray, bits: np.ndarray) -> np.ndarray:
    """Round half up with a shift per element."""
    return np.right_shift(value + np.left_shift(np.int64(1), bits - 1), bits)


def clamp(value, low, high):
    return np.minimum(np.maximum(value, low), high) if isinstance(value, np.ndarray) \
        else min(max(value, low), high)


def serial(a: int, b: int, bits: int = 32) -> int:
    """(a - b) modulo 2^bits read as a signed number."""
    difference = (a - b) & ((1 << bits) - 1)
    return difference - (1 << bits) if difference >> (bits - 1) else difference
