"""Self-tests of the reference model against independent facts and a literal re-implementation."""

import math
import os
import sys
import time

import numpy as np
import pytest

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import mrj_model  # noqa: E402
from mrj_model import Job, codes, dsp, engine  # noqa: E402

FS = 2.046e6
CHIP_RATE = 1.023e6

# First ten chips of every C/A code in octal, IS-GPS-200 table 3-Ia
CA_FIRST_CHIPS = [
    0o1440, 0o1620, 0o1710, 0o1744, 0o1133, 0o1455, 0o1131, 0o1454,
    0o1626, 0o1504, 0o1642, 0o1750, 0o1764, 0o1772, 0o1775, 0o1776,
    0o1156, 0o1467, 0o1633, 0o1715, 0o1746, 0o1763, 0o1063, 0o1706,
    0o1743, 0o1761, 0o1770, 0o1774, 0o1127, 0o1453, 0o1625, 0o1712,
]


# Codes

@pytest.mark.parametrize("prn", range(1, 33))
def test_ca_first_chips(prn):
    chips = codes.ca_chips(prn)
    assert chips.size == 1023
    assert int("".join(str(int(c)) for c in chips[:10]), 2) == CA_FIRST_CHIPS[prn - 1]
    assert int(chips.sum()) == 512


def test_ca_cross_correlation_is_three_valued():
    a = 1 - 2 * codes.ca_chips(1).astype(np.int64)
    b = 1 - 2 * codes.ca_chips(2).astype(np.int64)
    values = {int(np.dot(a, np.roll(b, k))) for k in range(1023)}
    assert values <= {-65, -1, 63}


def test_lfsr_short_reload():
    job = Job(code_len=40, lfsr_a_taps=0x204, lfsr_a_init=0x3FF, lfsr_a_out=0x200, lfsr_a_short=7,
              lfsr_b_taps=0, lfsr_b_init=0, lfsr_b_out=0)
    chips = codes.lfsr_chips(job)
    assert np.array_equal(chips[7:14], chips[:7])
    full = codes.lfsr_chips(Job(code_len=7, **{**codes.ca_lfsr(1), "lfsr_b_out": 0}))
    assert np.array_equal(chips[:7], full)


@pytest.mark.parametrize("p", [3, 5, 7, 11, 101, 1031, 10223])
def test_legendre_euler(p):
    table = codes.legendre_table(p)
    expected = [0] + [1 if pow(k, (p - 1) // 2, p) == 1 else 0 for k in range(1, p)]
    assert table.tolist() == expected


def euler_weil(p, w, k):
    def t(x):
        x %= p
        return 0 if x == 0 else int(pow(x, (p - 1) // 2, p) == 1)
    return t(k) ^ t(k + w)


def test_weil_insertion():
    p, w, pos = 10223, 5111, 181
    job = Job(code_src=1, code_len=p + 7, weil_prime=p, weil_index=w, weil_pos=pos, weil_mode=0)
    chips = codes.weil_chips(job)
    assert chips[pos - 1:pos + 6].tolist() == [0, 1, 1, 0, 1, 0, 0]
    for n in (0, 17, pos - 2, pos + 6, 5000, p + 6):
        k = n if n < pos - 1 else n - 7
        assert chips[n] == euler_weil(p, w, k)


def test_weil_truncation():
    p, w, pos = 1031, 77, 300
    job = Job(code_src=1, code_len=1023, weil_prime=p, weil_index=w, weil_pos=pos, weil_mode=1)
    chips = codes.weil_chips(job)
    assert [int(c) for c in chips] == [euler_weil(p, w, n + pos - 1) for n in range(1023)]


# Words and samples

def test_words():
    assert mrj_model.carrier_word(FS / 8, FS) == 1 << 29
    assert mrj_model.carrier_word(-FS / 8, FS) == (1 << 32) - (1 << 29)
    assert mrj_model.code_word(CHIP_RATE, FS) == 1 << 31


def test_sample_format():
    chips = codes.ca_chips(3)
    strong = mrj_model.signal.make_samples(4000, FS, chips, CHIP_RATE, 0.0, 0.0, None, 1)
    assert strong.dtype == np.uint8 and strong.max() <= 15
    assert np.all(strong & 1) and np.all(strong & 4)
    noise = mrj_model.signal.make_samples(200000, FS, chips, CHIP_RATE, 0.0, 0.0, -100.0, 2)
    high = np.mean(noise & 1)
    assert abs(high - 0.3173) < 0.005
    assert abs(np.mean((noise >> 1) & 1) - 0.5) < 0.005


def test_sample_code_phase_and_sign():
    chips = codes.ca_chips(7)
    samples = mrj_model.signal.make_samples(2046, FS, chips, CHIP_RATE, 10.0, 0.0, None, 3)
    i_val, q_val = dsp.decode_samples(samples)
    expected = 1 - 2 * chips[(10 + np.arange(2046) // 2) % 1023].astype(np.int64)
    product = (i_val + 1j * q_val) * expected
    # One carrier rotation for the whole run, so the code stripped samples are all alike
    assert np.all(product == product[0])


# FFT and arithmetic

def test_twiddles_have_no_halves():
    for j in range(64):
        for value in (1024 * math.cos(2 * math.pi * j / 64), 1024 * math.sin(2 * math.pi * j / 64)):
            assert abs(abs(value - math.floor(value)) - 0.5) > 1e-6


def sign_run(v):
    bits = format(v & 0xFF, "08b")
    count = 0
    for bit in bits[1:]:
        if bit != bits[0]:
            break
        count += 1
    return count


def test_sign_bits():
    values = np.arange(-128, 128)
    assert dsp.sign_bits(values).tolist() == [sign_run(int(v)) for v in values]
    assert dsp.sign_bits(np.array([0, -1, 64, 127, -65, -127])).tolist() == [7, 7, 0, 0, 0, 0]


@pytest.mark.parametrize("size", [16, 32, 64])
def test_fft_against_numpy(size):
    rng = np.random.default_rng(size)
    rows = 200
    count = size // 2
    x = rng.integers(-127, 128, size=(rows, count)) + 1j * rng.integers(-127, 128, size=(rows, count))
    x = np.pad(x, ((0, 0), (0, size - count)))
    a = x * 128
    out_re, out_im, saturated = dsp.fft_bit_true(a.real.astype(np.int64), a.imag.astype(np.int64))
    assert not saturated.any()
    bins = dsp.position_bins(size) % size
    reference = np.fft.fft(a, axis=1)[:, bins] / size
    error = np.abs(out_re + 1j * out_im - reference)
    assert error.max() < 4 + 2e-3 * np.abs(reference).max()


def test_fft_single_tone_lands_on_its_bin():
    size = 32
    n = np.arange(size)
    tone = np.round(100 * np.exp(2j * np.pi * 5 * n / size))
    out_re, out_im, _ = dsp.fft_bit_true((tone.real * 128).astype(np.int64)[None],
                                         (tone.imag * 128).astype(np.int64)[None])
    power = out_re[0] ** 2 + out_im[0] ** 2
    assert dsp.position_bins(size)[int(np.argmax(power))] == 5


def test_requantize_and_power_rounding():
    v, clamped = dsp.requantize(np.array([-1000, -5, -4, -3, 3, 4, 5, 1000]), 3)
    assert v.tolist() == [-125, -1, 0, 0, 0, 1, 1, 125]
    v, clamped = dsp.requantize(np.array([1016, 1020, -1020, -1029]), 3)
    assert v.tolist() == [127, 127, -127, -127] and clamped.tolist() == [False, True, False, True]
    p, clamped = dsp.power(np.array([[3, 300, 4]]), np.array([[4, 0, 0]]), np.array([2]))
    assert p[0].tolist() == [6, 22500, 4]
    p, clamped = dsp.power(np.array([[300]]), np.array([[0]]), np.array([0]))
    assert p[0].tolist() == [65535] and clamped.all()


# Coherent sums against the literal NCO description

def literal_coherent(samples, chips, sub, hb, nb, seg_len, seg_count, carr_word, code_word, s0, accumulators):
    c_len = len(chips)
    quarters = {0: (1, 1, 1, 1), 1: (1, 1, -1, -1), 2: (1, -1, -1, 1)}[sub]
    phase, acc, q_count = accumulators
    sums = [[[0, 0] for _ in range(seg_count)] for _ in range(nb)]
    for j in range(seg_len * seg_count):
        bits = int(samples[s0 + j])
        i_val = (3 if bits & 1 else 1) * (-1 if bits & 2 else 1)
        q_val = (3 if bits & 4 else 1) * (-1 if bits & 8 else 1)
        sector = phase >> 29
        cos = [2, 1, -1, -2, -2, -1, 1, 2][sector]
        sin = [1, 2, 2, 1, -1, -2, -2, -1][sector]
        mix_i = i_val * cos + q_val * sin
        mix_q = q_val * cos - i_val * sin
        for k in range(nb):
            m = (2 * hb + 2 * k + q_count) % (4 * c_len)
            rep = (1 - 2 * int(chips[m // 4])) * quarters[m % 4]
            sums[k][j // seg_len][0] += mix_i * rep
            sums[k][j // seg_len][1] += mix_q * rep
        phase = (phase + carr_word) % (1 << 32)
        t = acc + code_word
        q_count += t >> 30
        acc = t % (1 << 30)
    return sums, (phase, acc, q_count)


@pytest.mark.parametrize("code_word,sub", [(1 << 31, 0), (0xC000_0000, 1), (0x5123_4567, 2), (0x0FED_CBA9, 0)])
def test_coherent_sums(code_word, sub):
    rng = np.random.default_rng(code_word & 0xFFFF)
    chips = rng.integers(0, 2, 37)
    samples = rng.integers(0, 16, 400)
    seg_len, seg_count, nb, hb = 40, 3, 12, 50
    carr_word = 0x1357_9BDF
    replica = dsp.replica_quarters(chips, sub)
    i_all, q_all = dsp.decode_samples(samples)
    state = (0, 0, 0)
    for r in range(2):
        s0 = r * seg_len * seg_count
        expected, state = literal_coherent(samples, chips, sub, hb, nb, seg_len, seg_count,
                                           carr_word, code_word, s0, state)
        mix_i, mix_q = dsp.window_mix(i_all, q_all, s0, seg_len * seg_count, s0, carr_word)
        quarters = dsp.quarter_count(np.arange(s0, s0 + seg_len * seg_count), code_word)
        sum_i, sum_q = dsp.correlate_all(mix_i, mix_q, quarters, seg_len, seg_count, replica)
        offsets = (2 * hb + 2 * np.arange(nb)) % (4 * len(chips))
        assert sum_i[:, offsets].T.tolist() == [[e[0] for e in row] for row in expected]
        assert sum_q[:, offsets].T.tolist() == [[e[1] for e in row] for row in expected]


def literal_fft(a):
    """Plain DIF FFT of a list of (re, im) pairs; returns the outputs and whether any clamped."""
    a = list(a)
    size = len(a)
    over = False

    def sat16(x):
        nonlocal over
        if x > 32767 or x < -32768:
            over = True
        return max(-32768, min(32767, x))

    n = size
    while n >= 2:
        for base in range(0, size, n):
            for i in range(n // 2):
                (pr, pi), (qr, qi) = a[base + i], a[base + i + n // 2]
                angle = 2 * math.pi * ((64 // n) * i) / 64
                wr, wi = round(1024 * math.cos(angle)), -round(1024 * math.sin(angle))
                vr, vi = pr - qr, pi - qi
                a[base + i] = ((pr + qr + 1) >> 1, (pi + qi + 1) >> 1)
                a[base + i + n // 2] = (sat16((vr * wr - vi * wi + 1024) >> 11),
                                        sat16((vr * wi + vi * wr + 1024) >> 11))
        n //= 2
    return a, over


@pytest.mark.parametrize("size", [16, 32, 64])
def test_fft_exact_over_full_range(size):
    rng = np.random.default_rng(100 + size)
    re = rng.integers(-32768, 32768, size=(40, size))
    im = rng.integers(-32768, 32768, size=(40, size))
    re[0], im[0] = 32767, -32768
    re[1, ::2], im[1, 1::2] = -32768, -32768
    out_re, out_im, saturated = dsp.fft_bit_true(re, im)
    flags = []
    for row in range(40):
        expected, over = literal_fft(list(zip(re[row].tolist(), im[row].tolist())))
        assert list(zip(out_re[row].tolist(), out_im[row].tolist())) == expected
        flags.append(over)
    assert saturated.tolist() == flags
    assert any(flags)


# Whole jobs against a plain re-implementation

def literal_job(samples, job, nb, chips):
    c_len, size, segs, seg_len = job.code_len, job.fft_size, job.seg_count, job.seg_len
    step, points_count = job.freq_step_bins, job.freq_count
    tiled = step == size
    points = list(range(-1, points_count + 1)) if tiled else list(range(points_count))
    groups = -(-job.phase_count // nb)
    bits = size.bit_length() - 1
    saturated = False

    def bitrev(p):
        return int(format(p, f"0{bits}b")[::-1], 2)

    def signed_bin(p):
        beta = bitrev(p)
        return beta if beta < size // 2 else beta - size

    def fft(a):
        nonlocal saturated
        out, over = literal_fft(a)
        saturated |= over
        return out

    def requant(x):
        nonlocal saturated
        c = job.coh_shift
        v = (x + (1 << (c - 1))) >> c if c > 0 else x
        if v > 127 or v < -127:
            saturated = True
        return max(-127, min(127, v))

    entries = []
    total_sum = total_count = window_sum = window_count = 0

    def matches(e, phase, u):
        dh = abs(phase - e["phase"])
        du = abs(u - e["u"]) % size
        return min(dh, 2 * c_len - dh) <= job.excl_phase and min(du, size - du) <= job.excl_bin

    for g in range(groups):
        hb = (job.phase_start + nb * g) % (2 * c_len)
        previous_edge = None
        for f in points:
            carr_word = (job.carr_start + f * job.carr_step) % (1 << 32)
            code_word = (job.code_start + f * job.code_step) % (1 << 32)
            cells = [[0] * size for _ in range(nb)]
            first = True
            for h in range(2 if job.scpc else 1):
                sub = (1, 2)[h] if job.scpc else job.subcarrier
                state = (0, 0, 0)
                for r in range(job.repeats):
                    s0 = r * segs * seg_len
                    window = samples[job.window_offset:]
                    sums, state = literal_coherent(window, chips, sub, hb, nb, seg_len, segs,
                                                   carr_word, code_word, s0, state)
                    for k in range(nb):
                        entries_k = [(requant(x), requant(y)) for x, y in sums[k]]
                        e = min(sign_run(v) for pair in entries_k for v in pair)
                        frame = [((x << e) * 128, (y << e) * 128) for x, y in entries_k]
                        frame += [(0, 0)] * (size - segs)
                        out = fft(frame)
                        for p, (x, y) in enumerate(out):
                            shift = 2 * e + job.nc_shift
                            value = x * x + y * y
                            if shift > 0:
                                value = (value + (1 << (shift - 1))) >> shift
                            if value > 65535:
                                saturated = True
                                value = 65535
                            if not first:
                                value += cells[k][p]
                                if value > 65535:
                                    saturated = True
                                    value = 65535
                            cells[k][p] = value
                    first = False

            edge = [p for p in range(size) if signed_bin(p) == -size // 2][0]
            kept = []
            if tiled:
                own = [cells[k][edge] for k in range(nb)]
                if f >= 0:
                    for k in range(nb):
                        for p in range(size):
                            if f == points_count and p != edge:
                                continue
                            value = min(cells[k][p], previous_edge[k]) if p == edge else cells[k][p]
                            kept.append((k, p, value))
                previous_edge = own
            else:
                kept = [(k, p, cells[k][p]) for k in range(nb) for p in range(size)
                        if -step // 2 <= signed_bin(p) < step // 2]
            kept = [c for c in kept if nb * g + c[0] < job.phase_count]

            for k, p, value in kept:
                cell = {"value": value, "phase": (hb + k) % (2 * c_len), "u": f * step + signed_bin(p),
                        "point": f, "bin": signed_bin(p), "branch": k, "block": (g, f)}
                near = [e for e in entries if matches(e, cell["phase"], cell["u"])]
                if any(e["value"] >= value for e in near):
                    continue
                entries = [e for e in entries if all(e is not m for m in near)]
                position = len([e for e in entries if e["value"] >= value])
                entries = (entries[:position] + [cell] + entries[position:])[:4]
            total_sum += sum(c[2] for c in kept)
            total_count += len(kept)
            if entries and entries[0]["block"] == (g, f):
                top = entries[0]
                window = []
                for k, p, value in kept:
                    du = abs(f * step + signed_bin(p) - top["u"]) % size
                    if abs(k - top["branch"]) <= job.excl_phase and min(du, size - du) <= job.excl_bin:
                        window.append(value)
                window_sum, window_count = sum(window), len(window)

    n = total_count - window_count
    noise = 0 if n == 0 else min(256 * (total_sum - window_sum) // n, (1 << 32) - 1)
    peak1 = entries[0]["value"] if entries else 0
    peak2 = entries[1]["value"] if len(entries) > 1 else 0
    detected = bool(entries) and peak1 * 65536 >= job.thresh_pn * noise and peak1 * 256 >= job.thresh_12 * peak2
    peaks = [(e["value"], e["point"], e["bin"], e["phase"]) for e in entries]
    return peaks, noise, int(detected), int(saturated)


SMALL_JOBS = {
    "tiled": dict(code_len=31, seg_len=32, seg_count=16, fft_size=16, freq_step_bins=16, freq_count=2,
                  repeats=2, phase_start=50, phase_count=20, coh_shift=2, nc_shift=6, excl_phase=1, excl_bin=1),
    "stepped": dict(code_len=29, seg_len=33, seg_count=5, fft_size=32, freq_step_bins=10, freq_count=2,
                    repeats=1, phase_start=3, phase_count=58, coh_shift=1, nc_shift=3, excl_phase=2, excl_bin=3,
                    window_offset=7),
    "scpc": dict(code_len=25, seg_len=40, seg_count=16, fft_size=16, freq_step_bins=16, freq_count=1,
                 repeats=2, phase_start=45, phase_count=12, coh_shift=1, nc_shift=9, excl_phase=0, excl_bin=0,
                 subcarrier=2, scpc=1),
    "loud": dict(code_len=31, seg_len=64, seg_count=16, fft_size=16, freq_step_bins=16, freq_count=1,
                 repeats=3, phase_start=0, phase_count=10, coh_shift=0, nc_shift=0, excl_phase=40, excl_bin=0),
}


@pytest.mark.parametrize("name", sorted(SMALL_JOBS))
def test_small_job_matches_literal(name, monkeypatch):
    rng = np.random.default_rng(len(name))
    fields = SMALL_JOBS[name]
    chips = rng.integers(0, 2, fields["code_len"])
    memcode = np.zeros(4096, dtype=np.uint8)
    memcode[: fields["code_len"]] = chips
    job = Job(code_src=2, tag=0x1234, carr_start=0x0300_0000, carr_step=0x1110_0000,
              code_start=0x6000_0000, code_step=0xFFF0_0000, thresh_pn=300, thresh_12=260, **fields)
    if name == "loud":
        job.carr_step = 0
        job.code_step = 0
    if name == "scpc":
        job.code_start = 0x5000_0000
    assert job.push_error() == 0
    length = job.window_offset + job.repeats * job.seg_len * job.seg_count
    if name == "loud":
        samples = mrj_model.signal.make_samples(length, FS, chips, CHIP_RATE * 0.75, 3.0, 0.0, None, 4)
    else:
        samples = rng.integers(0, 16, length).astype(np.uint8)
    nb = 8
    peaks, noise, detected, saturated = literal_job(samples, job, nb, chips)
    result = mrj_model.run_job(samples, job, nb=nb, memcode=memcode)
    assert [tuple(p) for p in result.peaks] == peaks
    assert (result.noise, result.detected, result.saturated) == (noise, detected, saturated)
    if name == "loud":
        assert saturated

    # Same answer when the groups are run in chunks
    monkeypatch.setattr(engine, "CELL_BUDGET", 1)
    again = mrj_model.run_job(samples, job, nb=nb, memcode=memcode)
    assert again.peaks == result.peaks and again.noise == result.noise


# Peak list

def entry(value, phase, u, block=(0, 0)):
    return engine.Entry(value, phase, u, 0, u, 0, block)


def test_peak_list_rules():
    peaks = engine.PeakList(code_len=100, fft_size=16, excl_phase=2, excl_bin=1)
    peaks.offer(entry(10, 0, 0))
    peaks.offer(entry(10, 50, 0))
    peaks.offer(entry(12, 100, 0))
    peaks.offer(entry(10, 150, 0))
    assert [(e.value, e.phase) for e in peaks.entries] == [(12, 100), (10, 0), (10, 50), (10, 150)]
    peaks.offer(entry(10, 120, 0))
    assert len(peaks.entries) == 4 and peaks.entries[-1].phase == 150
    # Matching entry of equal value keeps its place
    peaks.offer(entry(10, 52, 0))
    assert [e.phase for e in peaks.entries] == [100, 0, 50, 150]
    # Phase distance wraps at 2C, bin distance at N
    peaks.offer(entry(11, 199, 16))
    assert [(e.value, e.phase) for e in peaks.entries] == [(12, 100), (11, 199), (10, 50), (10, 150)]


def test_peak_list_shrinks():
    peaks = engine.PeakList(code_len=100, fft_size=16, excl_phase=2, excl_bin=1)
    for cell in (entry(10, 50, 0), entry(9, 52, 2), entry(5, 10, 0)):
        peaks.offer(cell)
    assert [(e.value, e.phase) for e in peaks.entries] == [(10, 50), (9, 52), (5, 10)]
    peaks.offer(entry(20, 51, 1))
    assert [(e.value, e.phase) for e in peaks.entries] == [(20, 51), (5, 10)]
    peaks.offer(entry(4, 90, 5))
    peaks.offer(entry(4, 95, 9))
    peaks.offer(entry(3, 97, 12))
    assert [(e.value, e.phase) for e in peaks.entries] == [(20, 51), (5, 10), (4, 90), (4, 95)]


def test_offer_block_equals_cell_by_cell():
    rng = np.random.default_rng(5)
    for trial in range(20):
        fast = engine.PeakList(code_len=40, fft_size=16, excl_phase=int(rng.integers(0, 4)),
                               excl_bin=int(rng.integers(0, 3)))
        slow = engine.PeakList(40, 16, fast.excl_phase, fast.excl_bin)
        for block in range(3):
            n = 200
            values = rng.integers(0, 30, n)
            phases = rng.integers(0, 80, n)
            bins = rng.integers(-8, 8, n)
            fast.offer_block(values, phases, bins, phases, bins, 0, (0, block))
            for j in range(n):
                slow.offer(engine.Entry(int(values[j]), int(phases[j]), int(bins[j]), 0, int(bins[j]),
                                        int(phases[j]), (0, block)))
            assert fast.entries == slow.entries


# Jobs, registers and push checks

def test_job_registers():
    job = Job(tag=0xBEEF, code_src=1, subcarrier=2, scpc=1, weil_mode=1, code_len=10230,
              seg_len=4096, seg_count=64, fft_size=64, repeats=255, window_offset=0xFFFF,
              carr_start=0xFFFF_FFFF, code_step=-5, freq_count=127, freq_step_bins=64,
              phase_start=0x7FFF, phase_count=20460, coh_shift=15, nc_shift=31, excl_phase=255,
              excl_bin=63, thresh_pn=0x1234, thresh_12=0xABCD, lfsr_b_short=0x3FFF)
    regs = dict(job.registers())
    assert sorted(regs) == list(range(0x040, 0x0A8, 4))
    assert regs[0x040] == 0xBEEF
    assert regs[0x044] == 0b111001
    assert regs[0x048] == 10230
    assert regs[0x068] == 0x3FFF
    assert regs[0x078] == 4096 | 64 << 16 | 2 << 24
    assert regs[0x07C] == 255 and regs[0x080] == 0xFFFF
    assert regs[0x084] == 0xFFFF_FFFF and regs[0x090] == 0xFFFF_FFFB
    assert regs[0x094] == 127 | 64 << 8
    assert regs[0x098] == 0x7FFF | 20460 << 16
    assert regs[0x09C] == 15 | 31 << 8
    assert regs[0x0A0] == 255 | 63 << 8
    assert regs[0x0A4] == 0xABCD_1234
    assert Job.from_registers(regs).registers() == job.registers()


def gps_job(**changes):
    fields = dict(code_len=1023, seg_len=1023, seg_count=16, fft_size=16, freq_step_bins=16, freq_count=42,
                  code_start=1 << 31, code_step=0, phase_start=0, phase_count=2046, repeats=1)
    fields.update(codes.ca_lfsr(1))
    fields.update(changes)
    return Job(**fields)


@pytest.mark.parametrize("changes,error", [
    ({}, 0),
    ({"code_src": 3}, 2), ({"subcarrier": 3}, 2), ({"scpc": 1}, 2),
    ({"scpc": 1, "subcarrier": 1, "code_start": 0x6000_0000}, 0),
    ({"scpc": 1, "subcarrier": 1}, 3),
    ({"code_len": 0, "phase_count": 1}, 2), ({"code_len": 16384}, 2),
    ({"code_src": 2, "code_len": 4097}, 2), ({"code_src": 2, "code_len": 4096}, 0),
    ({"code_src": 1, "weil_prime": 1}, 2), ({"code_src": 1, "weil_prime": 1030}, 2),
    ({"code_src": 1, "weil_prime": 1031}, 0), ({"weil_prime": 4}, 0),
    ({"seg_len": 31}, 2), ({"seg_len": 4097}, 2), ({"seg_len": 32}, 0),
    ({"seg_count": 0}, 2), ({"seg_count": 17}, 2), ({"seg_count": 64, "fft_size": 64}, 0),
    ({"fft_size": 8}, 2), ({"repeats": 0}, 2), ({"freq_count": 0}, 2), ({"freq_count": 128}, 2),
    ({"freq_step_bins": 15}, 2), ({"freq_step_bins": 0}, 2), ({"freq_step_bins": 18}, 2),
    ({"phase_start": 2046}, 2), ({"phase_start": 2045, "phase_count": 2046}, 0),
    ({"phase_count": 0}, 2), ({"phase_count": 2047}, 2),
    ({"code_start": 0xC000_0000}, 0), ({"code_start": 0xC000_0001}, 3),
    # Guard points count for the code-word limit only when tiled
    ({"code_start": 99, "code_step": 100}, 3), ({"code_start": 99, "code_step": 100, "freq_step_bins": 8}, 0),
    ({"code_start": 0xBFFF_0000, "code_step": 0x100, "freq_count": 2}, 0),
    ({"code_start": 0xBFFF_0000, "code_step": 0x10000, "freq_count": 2}, 3),
    ({"code_len": 0, "code_start": 0xFFFF_FFFF}, 2),
])
def test_push_error(changes, error):
    assert gps_job(**changes).push_error() == error


@pytest.mark.parametrize("size", [16, 32, 64])
def test_tiled_needs_full_segments(size):
    job = gps_job(seg_len=256, fft_size=size, freq_count=4)
    assert job.copy(seg_count=size - 1, freq_step_bins=size).push_error() == 2
    assert job.copy(seg_count=4, freq_step_bins=size).push_error() == 2
    assert job.copy(seg_count=size, freq_step_bins=size).push_error() == 0
    assert job.copy(seg_count=size - 1, freq_step_bins=size // 2).push_error() == 0
    assert job.copy(seg_count=4, freq_step_bins=size // 2).push_error() == 0


def test_result_registers():
    result = mrj_model.Result(status=0, detected=1, saturated=1, noise=0x1234_5678, tag=0xCAFE,
                              peaks=[mrj_model.Peak(4000, 43, -8, 2045), mrj_model.Peak(300, 0, 7, 0)])
    regs = result.registers()
    assert sorted(regs) == [0x100, 0x104] + list(range(0x10C, 0x12C, 4))
    assert regs[0x100] == 0xCAFE | 1 << 20 | 1 << 21 | 1 << 31
    assert regs[0x104] == 0x1234_5678
    assert regs[0x10C] == 4000 | 1 << 31 and regs[0x110] == 2045 | 0x78 << 16 | 43 << 24
    assert regs[0x114] == 300 | 1 << 31 and regs[0x118] == 7 << 16
    assert regs[0x11C] == regs[0x120] == regs[0x124] == regs[0x128] == 0


def test_no_capture_and_bad_window():
    job = gps_job(tag=77)
    result = mrj_model.run_job(None, job)
    assert (result.status, result.tag, result.peaks, result.noise, result.detected) == (3, 77, [], 0, 0)
    assert result.registers()[0x100] == 77 | 3 << 16 | 1 << 31
    buffer = np.zeros(16 * 1023 + 5, dtype=np.uint8)
    assert mrj_model.run_job(buffer, gps_job(window_offset=6, freq_count=1)).status == 2
    assert mrj_model.run_job(buffer, gps_job(window_offset=5, freq_count=1, phase_count=4)).status == 0
    assert mrj_model.run_job(buffer, gps_job(freq_count=1, phase_count=4), cap_count=16 * 1023 - 1).status == 2
    with pytest.raises(ValueError):
        mrj_model.run_job(buffer, gps_job(seg_len=5))


# Acquisition of synthetic signals

def search_job(prn, first_hz, points, **changes):
    fields = dict(
        carr_start=mrj_model.carrier_word(first_hz, FS), carr_step=mrj_model.carrier_word(2000.0, FS),
        code_start=mrj_model.code_word(CHIP_RATE * (1 + first_hz / 1575.42e6), FS),
        code_step=mrj_model.code_word(CHIP_RATE * (1 + (first_hz + 2000.0) / 1575.42e6), FS)
        - mrj_model.code_word(CHIP_RATE * (1 + first_hz / 1575.42e6), FS),
        freq_count=points, coh_shift=3, nc_shift=10, excl_phase=3, excl_bin=2, thresh_pn=256 * 8, thresh_12=300,
    )
    fields.update(changes)
    return gps_job(**{**codes.ca_lfsr(prn), **fields})


@pytest.mark.parametrize("prn,code_phase,doppler", [(5, 123.25, 1234.0), (17, 1000.5, -30100.0), (30, 0.0, 41900.0)])
def test_strong_signal_found(prn, code_phase, doppler):
    samples = mrj_model.signal.make_samples(16 * 1023, FS, codes.ca_chips(prn), CHIP_RATE, code_phase,
                                            doppler, 50.0, prn)
    job = search_job(prn, -41000.0, 42, phase_start=int(2 * code_phase + 2046 - 40) % 2046, phase_count=80,
                     coh_shift=4, nc_shift=12)
    result = mrj_model.run_job(samples, job)
    top = result.peaks[0]
    assert result.detected and result.status == 0 and not result.saturated
    assert abs(-41000.0 + 125.0 * (16 * top.point + top.bin) - doppler) <= 125.0
    distance = abs(top.phase - 2 * code_phase) % 2046
    assert min(distance, 2046 - distance) <= 1.0


def test_full_search_time():
    samples = mrj_model.signal.make_samples(16 * 1023, FS, codes.ca_chips(1), CHIP_RATE, 0.0, 0.0, 38.0, 9)
    job = search_job(1, -41000.0, 42, phase_count=256)
    start = time.time()
    mrj_model.run_job(samples, job)
    assert time.time() - start < 20.0


@pytest.mark.parametrize("sub,scpc", [(1, 0), (2, 0), (1, 1)])
def test_boc_weil_signal_found(sub, scpc):
    fs = 4.092e6
    job = Job(code_src=1, code_len=1023, weil_prime=1031, weil_index=200, weil_pos=9, weil_mode=1,
              subcarrier=sub, scpc=scpc, seg_len=1023, seg_count=8, fft_size=16, freq_step_bins=8, freq_count=1,
              carr_start=mrj_model.carrier_word(-1500.0, fs), code_start=mrj_model.code_word(CHIP_RATE, fs),
              phase_start=400, phase_count=100, coh_shift=5, nc_shift=14, excl_phase=2, excl_bin=1)
    chips = codes.weil_chips(job)
    samples = mrj_model.signal.make_samples(8 * 1023, fs, chips, CHIP_RATE, 222.6, -1500.0 + 250.0, 45.0, 11,
                                            subcarrier=("sine", "cosine")[sub - 1])
    result = mrj_model.run_job(samples, job)
    top = result.peaks[0]
    assert (top.phase, top.point, top.bin) == (445, 0, 1)
    assert top.value > 4 * result.peaks[1].value
