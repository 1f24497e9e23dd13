"""Bit-true FFT of the interface specification, written from its arithmetic."""

import math

OUT_MIN = -32768
OUT_MAX = 32767


def twiddle_table():
    table = []
    for j in range(64):
        angle = 2 * math.pi * j / 64
        table.append((round(1024 * math.cos(angle)), -round(1024 * math.sin(angle))))
    return table


T64 = twiddle_table()


def sat(value):
    return min(OUT_MAX, max(OUT_MIN, value))


def fft(points, size, stats=None):
    """points: list of (re, im) 8-bit inputs, already shifted by the exponent.

    Returns the list of (re, im) at output positions 0 to size-1, plus the
    number of saturated components when stats is a dict.
    """
    assert len(points) == size
    a = [(re * 128, im * 128) for re, im in points]
    n = size
    while n >= 2:
        half = n // 2
        nxt = list(a)
        for base in range(0, size, n):
            for i in range(half):
                p_re, p_im = a[base + i]
                q_re, q_im = a[base + i + half]
                u_re, u_im = p_re + q_re, p_im + q_im
                v_re, v_im = p_re - q_re, p_im - q_im
                nxt[base + i] = ((u_re + 1) >> 1, (u_im + 1) >> 1)
                w_re, w_im = T64[(64 // n) * i]
                t_re = v_re * w_re - v_im * w_im
                t_im = v_re * w_im + v_im * w_re
                r_re = (t_re + 1024) >> 11
                r_im = (t_im + 1024) >> 11
                if stats is not None:
                    stats["sat"] = stats.get("sat", 0) + (sat(r_re) != r_re) + (sat(r_im) != r_im)
                nxt[base + i + half] = (sat(r_re), sat(r_im))
        a = nxt
        n = half
    return a


def bit_reverse(value, bits):
    result = 0
    for _ in range(bits):
        result = (result << 1) | (value & 1)
        value >>= 1
    return result


def self_check():
    """The model against a direct DFT on a small case, with loose tolerance."""
    import cmath
    size = 16
    points = [((7 * i) % 31 - 15, (3 * i) % 17 - 8) for i in range(size)]
    out = fft(points, size)
    for p in range(size):
        k = bit_reverse(p, 4)
        ref = sum(complex(re, im) * 128 * cmath.exp(-2j * math.pi * i * k / size)
                  for i, (re, im) in enumerate(points)) / size
        assert abs(complex(*out[p]) - ref) < 8, (p, out[p], ref)


if __name__ == "__main__":
    self_check()
    print("model self-check passed")
