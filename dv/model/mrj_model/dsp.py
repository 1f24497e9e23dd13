"""Bit-true arithmetic of one pass: wipe-off, code NCO, correlation, FFT and power."""

import math

import numpy as np

COS_TABLE = np.array([2, 1, -1, -2, -2, -1, 1, 2], dtype=np.int64)
SIN_TABLE = np.array([1, 2, 2, 1, -1, -2, -2, -1], dtype=np.int64)

SUBCARRIER_QUARTERS = {
    0: np.array([1, 1, 1, 1], dtype=np.int64),
    1: np.array([1, 1, -1, -1], dtype=np.int64),
    2: np.array([1, -1, -1, 1], dtype=np.int64),
}

T64 = [(round(1024 * math.cos(2 * math.pi * j / 64)), -round(1024 * math.sin(2 * math.pi * j / 64)))
       for j in range(64)]

CELL_MAX = 65535
COH_MAX = 127


def decode_samples(samples):
    """Split 4-bit samples into I and Q values of -3, -1, +1 or +3."""
    samples = np.asarray(samples, dtype=np.int64)

    def component(bits):
        value = np.where(bits & 1, 3, 1)
        return np.where(bits & 2, -value, value)

    return component(samples & 3), component((samples >> 2) & 3)


def carrier_sector(s, word):
    return ((s * word) & 0xFFFF_FFFF) >> 29


def quarter_count(s, word):
    """Q(s): quarter-chips stepped before sample s, equal to the accumulator's carries."""
    return (s * word) >> 30


def wipe_off(i_val, q_val, sector):
    cos = COS_TABLE[sector]
    sin = SIN_TABLE[sector]
    return i_val * cos + q_val * sin, q_val * cos - i_val * sin


def replica_quarters(chips, subcarrier):
    """Replica value of quarter m for m below 4C."""
    values = 1 - 2 * np.asarray(chips, dtype=np.int64)
    return (values[:, None] * SUBCARRIER_QUARTERS[subcarrier][None, :]).reshape(-1)


def window_mix(i_all, q_all, start, count, s0, carr_word):
    s = np.arange(s0, s0 + count, dtype=np.int64)
    i_val = i_all[start:start + count]
    q_val = q_all[start:start + count]
    return wipe_off(i_val, q_val, carrier_sector(s, carr_word))


def correlate_all(mix_i, mix_q, quarters, seg_len, seg_count, replica):
    """Segment sums against every quarter offset o of the replica.

    Returns integer arrays (L, 4C) of sum Im(s) rep((Q(s) + o) mod 4C) and the same for Qm.
    The samples are first folded by Q(s) mod 4C and then circularly correlated with an
    FFT, which is exact after rounding because every true value is an integer and the
    float error stays far below one half; the error is checked to be sure.
    """
    period = replica.size
    residue = quarters % period
    index = (np.arange(seg_count, dtype=np.int64).repeat(seg_len) * period + residue)
    folded_i = np.bincount(index, weights=mix_i, minlength=seg_count * period).reshape(seg_count, period)
    folded_q = np.bincount(index, weights=mix_q, minlength=seg_count * period).reshape(seg_count, period)
    folded = folded_i + 1j * folded_q
    spectrum = np.fft.fft(replica.astype(np.float64))
    corr = np.fft.ifft(spectrum[None, :] * np.fft.ifft(folded, axis=1) * period, axis=1)
    sum_i = np.rint(corr.real)
    sum_q = np.rint(corr.imag)
    error = max(np.max(np.abs(corr.real - sum_i)), np.max(np.abs(corr.imag - sum_q)))
    if error > 0.25:
        raise ArithmeticError(f"correlation rounding error {error}")
    return sum_i.astype(np.int64), sum_q.astype(np.int64)


def requantize(x, shift):
    """Coherent requantization and clamp; returns the values and the clamp mask."""
    if shift > 0:
        x = (x + (1 << (shift - 1))) >> shift
    clamped = (x > COH_MAX) | (x < -COH_MAX)
    return np.clip(x, -COH_MAX, COH_MAX), clamped


_BIT_LENGTH = np.array([v.bit_length() for v in range(256)], dtype=np.int64)


def sign_bits(x):
    """Bits below the sign bit equal to it, for 8-bit two's complement values."""
    x = np.asarray(x, dtype=np.int64)
    magnitude = np.where(x < 0, ~x, x)
    return 7 - _BIT_LENGTH[magnitude]


def frame_exponent(v_i, v_q):
    """Exponent of each frame, whose zero padding never lowers it."""
    return np.minimum(sign_bits(v_i).min(axis=-1), sign_bits(v_q).min(axis=-1))


def fft_bit_true(re, im):
    """Radix-2 DIF FFT over the last axis; output position p holds bin bitrev(p).

    Returns re, im and a per-row mask of saturated outputs. Every intermediate value
    stays below 2^28 in magnitude, so 32-bit arithmetic is exact.
    """
    re = np.array(re, dtype=np.int32)
    im = np.array(im, dtype=np.int32)
    size = re.shape[-1]
    lead = re.shape[:-1]
    saturated = np.zeros(lead, dtype=bool)
    n = size
    while n >= 2:
        half = n // 2
        shape = lead + (size // n, n)
        re = re.reshape(shape)
        im = im.reshape(shape)
        new_re = np.empty_like(re)
        new_im = np.empty_like(im)
        top_re, bot_re = re[..., :half], re[..., half:]
        top_im, bot_im = im[..., :half], im[..., half:]
        new_re[..., :half] = (top_re + bot_re + 1) >> 1
        new_im[..., :half] = (top_im + bot_im + 1) >> 1
        v_re, v_im = top_re - bot_re, top_im - bot_im
        w_re = np.array([T64[(64 // n) * i][0] for i in range(half)], dtype=np.int32)
        w_im = np.array([T64[(64 // n) * i][1] for i in range(half)], dtype=np.int32)
        out_re = (v_re * w_re - v_im * w_im + 1024) >> 11
        out_im = (v_re * w_im + v_im * w_re + 1024) >> 11
        over = (out_re > 32767) | (out_re < -32768) | (out_im > 32767) | (out_im < -32768)
        saturated |= over.reshape(lead + (-1,)).any(axis=-1)
        np.clip(out_re, -32768, 32767, out=new_re[..., half:])
        np.clip(out_im, -32768, 32767, out=new_im[..., half:])
        re = new_re.reshape(lead + (size,))
        im = new_im.reshape(lead + (size,))
        n = half
    return re.astype(np.int64), im.astype(np.int64), saturated


def bit_reverse(value, bits):
    result = 0
    for _ in range(bits):
        result = (result << 1) | (value & 1)
        value >>= 1
    return result


def position_bins(fft_size):
    """Signed bin held by each output position."""
    bits = fft_size.bit_length() - 1
    beta = np.array([bit_reverse(p, bits) for p in range(fft_size)], dtype=np.int64)
    return np.where(beta < fft_size // 2, beta, beta - fft_size)


def power(re, im, shift):
    """Rounded power; shift is K per row. Returns the values and the clamp mask."""
    p = re * re + im * im
    k = np.asarray(shift, dtype=np.int64)[..., None]
    rounding = np.where(k > 0, np.left_shift(1, np.maximum(k - 1, 0)), 0)
    p = (p + rounding) >> k
    clamped = p > CELL_MAX
    return np.minimum(p, CELL_MAX), clamped
