#!/usr/bin/env python3
"""Detection and false-alarm trials of two search setups on the reference model."""

import argparse
import json
import math
import multiprocessing
import os
import sys
import time
from dataclasses import dataclass

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import mrj_model  # noqa: E402
from mrj_model import codes  # noqa: E402

FS = 2.046e6
CHIP_RATE = 1.023e6
L1_HZ = 1575.42e6
CODE_LEN = 1023
SPAN_HZ = 42000.0
CN0 = 38.0
PRN = 11
FALSE_ALARM_PERCENT = 1
EULER_GAMMA = 0.5772156649
SEED_STRIDE = 20_000


@dataclass
class Setup:
    name: str
    seg_len: int
    seg_count: int
    fft_size: int
    step: int
    coh_shift: int
    nc_shift: int
    excl_phase: int
    excl_bin: int
    calibration: int

    @property
    def bin_hz(self):
        return FS / (self.seg_len * self.fft_size)

    @property
    def tiled(self):
        return self.step == self.fft_size

    def plan(self):
        """Point count and the frequency of bin 0 of point 0, covering +-SPAN_HZ."""
        point_hz = self.step * self.bin_hz
        points = math.ceil(2 * SPAN_HZ / point_hz)
        first = -points * point_hz / 2 + self.step / 2 * self.bin_hz
        return points, first

    def job(self, thresh_pn, thresh_12):
        points, first = self.plan()
        point_hz = self.step * self.bin_hz

        def code(freq):
            return mrj_model.code_word(CHIP_RATE * (1 + freq / L1_HZ), FS)

        return mrj_model.Job(
            code_len=CODE_LEN, seg_len=self.seg_len, seg_count=self.seg_count, fft_size=self.fft_size,
            freq_step_bins=self.step, freq_count=points, repeats=1,
            carr_start=mrj_model.carrier_word(first, FS), carr_step=mrj_model.carrier_word(point_hz, FS),
            code_start=code(first), code_step=code(first + point_hz) - code(first),
            phase_start=0, phase_count=2 * CODE_LEN, coh_shift=self.coh_shift, nc_shift=self.nc_shift,
            excl_phase=self.excl_phase, excl_bin=self.excl_bin, thresh_pn=thresh_pn, thresh_12=thresh_12,
            **codes.ca_lfsr(PRN))


SETUPS = {
    "a": Setup("a: M 512, L 32, N 64, S 32", 512, 32, 64, 32, 3, 6, 3, 4, 100),
    "b": Setup("b: M 1023, L 16, N 16, S 16 tiled", 1023, 16, 16, 16, 3, 10, 3, 2, 5000),
}


def one_search(args):
    setup_key, kind, seed, thresh_pn, thresh_12 = args
    setup = SETUPS[setup_key]
    rng = np.random.default_rng(seed)
    code_phase = rng.uniform(0, CODE_LEN)
    doppler = rng.uniform(-SPAN_HZ, SPAN_HZ)
    n = setup.seg_len * setup.seg_count
    amplitude = 0.0 if kind == "noise" else None
    samples = mrj_model.signal.make_samples(n, FS, codes.ca_chips(PRN), CHIP_RATE, code_phase, doppler,
                                            CN0, seed, amplitude=amplitude)
    start = time.time()
    result = mrj_model.run_job(samples, setup.job(thresh_pn, thresh_12))
    seconds = time.time() - start

    _, first = setup.plan()
    top = result.peaks[0]
    found_hz = first + (top.point * setup.step + top.bin) * setup.bin_hz
    distance = abs(top.phase - 2 * code_phase) % (2 * CODE_LEN)
    close = abs(found_hz - doppler) <= 125.0 and min(distance, 2 * CODE_LEN - distance) <= 1.0
    second = result.peaks[1].value if len(result.peaks) > 1 else 0
    return {
        "detected": bool(result.detected), "close": close, "saturated": bool(result.saturated),
        "ratio_pn": top.value * 65536 / result.noise if result.noise else math.inf,
        "ratio_12": top.value * 256 / second if second else math.inf,
        "peak": top.value, "noise": result.noise / 256, "cells": result.details["total_count"],
        "seconds": seconds,
    }


def threshold(ratios):
    """Smallest Tpn that fewer than FALSE_ALARM_PERCENT of the noise-only searches reach."""
    allowed = math.ceil(len(ratios) * FALSE_ALARM_PERCENT / 100) - 1
    return min(0xFFFF, int(sorted(ratios, reverse=True)[allowed]) + 1)


def gumbel_check(calibration):
    """Gumbel law of the largest peak/noise, fitted by its mean and deviation."""
    maxima = np.array([c["ratio_pn"] for c in calibration]) / 256
    mean = np.mean(maxima)
    deviation = np.std(maxima, ddof=1)
    scale = deviation * math.sqrt(6) / math.pi
    location = mean - EULER_GAMMA * scale
    point = location - scale * math.log(-math.log(1 - FALSE_ALARM_PERCENT / 100))
    return mean, deviation, scale, math.exp(location / scale), point


def run_setup(key, options, pool, record):
    setup = SETUPS[key]
    points, first = setup.plan()
    print(f"setup {setup.name}: {points} points from {first:.1f} Hz, bin {setup.bin_hz:.2f} Hz, "
          f"shifts {setup.coh_shift}/{setup.nc_shift}, exclusion W {setup.excl_phase} F {setup.excl_bin}")
    base = options.seed * 1_000_000 + (ord(key) - ord("a")) * 100_000
    count = options.calibration or setup.calibration
    if max(count, options.noise, options.trials) > SEED_STRIDE:
        sys.exit(f"at most {SEED_STRIDE} searches of each kind, or their seeds overlap")

    def searches(name, kind, offset, total, thresh_pn, thresh_12):
        seeds = [base + offset + i for i in range(total)]
        results = pool.map(one_search, [(key, kind, seed, thresh_pn, thresh_12) for seed in seeds])
        if record:
            for seed, result in zip(seeds, results):
                record.write(json.dumps({"setup": key, "set": name, "seed": seed, "thresh_pn": thresh_pn,
                                         "thresh_12": thresh_12, **result}) + "\n")
        return results

    # Thresholds from calibration seeds of their own
    start = time.time()
    calibration = searches("calibration", "noise", 0, count, 0, 0)
    ratios = [c["ratio_pn"] for c in calibration]
    thresh_pn = threshold(ratios)
    thresh_12 = 256
    reached = sum(r >= thresh_pn for r in ratios)
    mean, deviation, scale, effective, point = gumbel_check(calibration)
    print(f"  calibration: {count} noise-only searches in {time.time() - start:.0f} s, "
          f"noise mean {np.mean([c['noise'] for c in calibration]):.0f}, "
          f"largest peak/noise {max(ratios) / 256:.2f}, {reached} of {count} reach Tpn")
    print(f"  Gumbel fit of the largest peak/noise: mean {mean:.2f}, deviation {deviation:.2f}, "
          f"cell scale {scale:.3f}, {effective:,.0f} effective of {calibration[0]['cells']:,} kept cells, "
          f"1% point {point:.2f}")
    print(f"  thresholds: Tpn {thresh_pn} ({thresh_pn / 256:.2f}), T12 {thresh_12} (1.00, no effect)")

    start = time.time()
    noise = searches("noise", "noise", SEED_STRIDE, options.noise, thresh_pn, thresh_12)
    noise_seconds = time.time() - start
    start = time.time()
    signal = searches("signal", "signal", 2 * SEED_STRIDE, options.trials, thresh_pn, thresh_12)
    signal_seconds = time.time() - start

    alarms = sum(r["detected"] for r in noise)
    detections = sum(r["detected"] for r in signal)
    close = sum(r["detected"] and r["close"] for r in signal)
    close_any = sum(r["close"] for r in signal)
    saturated = sum(r["saturated"] for r in signal + noise)
    per_search = np.mean([r["seconds"] for r in calibration + signal + noise])
    print(f"  false alarms: {alarms} of {len(noise)} noise-only searches ({alarms / max(1, len(noise)):.3f} a search)")
    print(f"  detections: {detections} of {len(signal)} at {CN0:.0f} dB-Hz ({detections / max(1, len(signal)):.3f})")
    print(f"  detections within 125 Hz and one half-chip: {close} (peak 1 there without the decision: {close_any})")
    if signal:
        print(f"  peak/noise of signal trials: median {np.median([r['ratio_pn'] for r in signal]) / 256:.1f}, "
              f"saturated results {saturated}")
    print(f"  run time: noise {noise_seconds:.0f} s, signal {signal_seconds:.0f} s, "
          f"{per_search:.2f} s a search in one process")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--setups", default="a,b")
    parser.add_argument("--trials", type=int, default=200)
    parser.add_argument("--noise", type=int, default=200)
    parser.add_argument("--calibration", type=int, default=0,
                        help="noise-only calibration searches, 0 for the setup's own count")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--record", help="file that takes one JSON line a search")
    options = parser.parse_args()
    start = time.time()
    record = open(options.record, "w") if options.record else None
    with multiprocessing.Pool(options.jobs) as pool:
        for key in options.setups.split(","):
            run_setup(key, options, pool, record)
    if record:
        record.close()
    print(f"total {time.time() - start:.0f} s with {options.jobs} processes")


if __name__ == "__main__":
    sys.stdout.reconfigure(line_buffering=True)
    main()
