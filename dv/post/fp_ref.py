"""Binary32 and FP8 reference arithmetic for the post-processing models."""

import struct

import numpy as np
import ml_dtypes

CANONICAL_NAN = 0x7FC00000
E4M3_NAN = 0x7F
E5M2_NAN = 0x7E
E4M3_MAX = 0x7E
E5M2_MAX = 0x7B
OUT_FP32 = 2
OUT_E4M3 = 3
OUT_E5M2 = 4


def to_f32(bits):
    return np.float32(struct.unpack("<f", struct.pack("<I", bits & 0xFFFFFFFF))[0])


def to_bits(value):
    value = np.float32(value)
    if np.isnan(value):
        return CANONICAL_NAN
    return struct.unpack("<I", struct.pack("<f", float(value)))[0]


def is_nan(bits):
    return (bits & 0x7F800000) == 0x7F800000 and (bits & 0x7FFFFF) != 0


def add(a, b):
    with np.errstate(all="ignore"):
        return to_bits(to_f32(a) + to_f32(b))


def mul(a, b):
    with np.errstate(all="ignore"):
        return to_bits(to_f32(a) * to_f32(b))


def order_key(bits):
    """Signed key with -0 just below +0, as the clamp orders binary32 values."""
    bits &= 0xFFFFFFFF
    if bits & 0x80000000:
        return -((bits & 0x7FFFFFFF) + 1)
    return bits


def relu(bits):
    if is_nan(bits):
        return bits
    return 0 if bits & 0x80000000 else bits


def clamp(bits, low, high):
    """min(max(x, low), high) on binary32 values. NaN passes, and a NaN bound is not applied."""
    if is_nan(bits):
        return bits
    if low is not None and not is_nan(low) and order_key(bits) < order_key(low):
        bits = low
    if high is not None and not is_nan(high) and order_key(bits) > order_key(high):
        bits = high
    return bits


def to_fp8(bits, fmt):
    """Round to E4M3 or E5M2 with the saturation and NaN codes of the specification."""
    if is_nan(bits):
        return E4M3_NAN if fmt == OUT_E4M3 else E5M2_NAN
    sign = 0x80 if bits & 0x80000000 else 0
    dtype = ml_dtypes.float8_e4m3fn if fmt == OUT_E4M3 else ml_dtypes.float8_e5m2
    largest = E4M3_MAX if fmt == OUT_E4M3 else E5M2_MAX
    with np.errstate(all="ignore"):
        code = int(np.array([to_f32(bits)], dtype=np.float32).astype(dtype).view(np.uint8)[0])
    # ml-dtypes gives NaN (e4m3fn) or infinity (e5m2) for overflow, the engine saturates
    if (code & 0x7F) > largest:
        return sign | largest
    return code


def output(bits, fmt):
    if fmt == OUT_FP32:
        return CANONICAL_NAN if is_nan(bits) else bits
    return to_fp8(bits, fmt)


def special_words(rng):
    """Binary32 values at the edges: zeros, subnormals, infinities, NaNs, FP8 limits."""
    picks = [
        0x00000000, 0x80000000, 0x00000001, 0x80000001, 0x007FFFFF, 0x807FFFFF, 0x00800000,
        0x80800000, 0x7F7FFFFF, 0xFF7FFFFF, 0x7F800000, 0xFF800000, 0x7FC00000, 0xFFC00001,
        0x7F800001, 0x3F800000, 0xBF800000, 0x43E00000, 0xC3E00000, 0x43F00000, 0x43E80000,
        0x47600000, 0x47700000, 0x47680000, 0xC7700000, 0x3B000000, 0x3A800000, 0x37800000,
        0x37000000, 0x36800000, 0x3B100000, 0x3A900000, 0x37C00000, 0x37400000,
    ]
    return picks[rng.randrange(len(picks))]


def random_word(rng):
    pick = rng.random()
    if pick < 0.15:
        return special_words(rng)
    if pick < 0.3:
        return rng.getrandbits(32)
    if pick < 0.45:
        # FP8-sized magnitudes, so conversions round at every position
        exp = rng.randint(127 - 20, 127 + 17)
        return (rng.getrandbits(1) << 31) | (exp << 23) | rng.getrandbits(23)
    if pick < 0.55:
        # subnormal range and just above it
        exp = rng.randint(0, 3)
        return (rng.getrandbits(1) << 31) | (exp << 23) | rng.getrandbits(23)
    exp = rng.randint(100, 154)
    return (rng.getrandbits(1) << 31) | (exp << 23) | rng.getrandbits(23)


def tie_word(rng, fmt):
    """A binary32 value exactly half way between two neighbours of the output format."""
    if fmt == OUT_FP32:
        raise ValueError("binary32 ties come from the adder and multiplier")
    man = 3 if fmt == OUT_E4M3 else 2
    bias = 7 if fmt == OUT_E4M3 else 15
    emax = 8 if fmt == OUT_E4M3 else 15
    exp = rng.randint(1 - bias - man, emax)
    if exp < 1 - bias:
        # subnormal step of 2^(1 - bias - man), a tie is an odd multiple of half of it
        step_exp = 1 - bias - man
        k = rng.randint(0, (1 << man) - 1)
        value = (2 * k + 1) * 2.0 ** (step_exp - 1)
    else:
        frac = rng.randint(0, (1 << man) - 1)
        value = (1 + (2 * frac + 1) / (1 << (man + 1))) * 2.0 ** exp
    if rng.random() < 0.5:
        value = -value
    return to_bits(np.float32(value))


def _as_f32(words):
    return np.asarray(words, dtype=np.uint64).astype(np.uint32).view(np.float32)


def _as_words(values):
    words = np.asarray(values, dtype=np.float32).view(np.uint32).astype(np.int64)
    words[np.isnan(values)] = CANONICAL_NAN
    return words


def add_row(a, b):
    with np.errstate(all="ignore"):
        return _as_words(_as_f32(a) + _as_f32(b))


def mul_row(a, b):
    with np.errstate(all="ignore"):
        return _as_words(_as_f32(a) * _as_f32(b))


def output_row(words, fmt):
    return [output(int(w), fmt) for w in words]
