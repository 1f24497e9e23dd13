#!/usr/bin/env python3
"""Writes the tracking engine's case folders under dv/tests/cases/ from the model."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from mrj_trk_model import cases, program, signal, sources  # noqa: E402
from mrj_trk_model.engine import REG, Op  # noqa: E402

CASES = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases")
FS = 2.046e6


def write_ca_short(folder):
    """One C/A channel at 2.046 Msps for 32 ms, with a TIC every millisecond."""
    bits = np.random.default_rng(21).integers(0, 2, 4)
    sat = signal.Satellite(chips=sources.ca_chips(5), code_phase=811.4 + 1023 * 3, doppler=-2150.0,
                           bits=bits, carrier_phase=0.6, cn0=48.0)
    samples = signal.make_samples(int(0.032 * FS), FS, [sat], seed=22)
    start = 700
    cfg = program.ca_config(5, FS, sat.doppler + 40.0, sat.position(start / FS) + 0.2, start, coh=1)
    ops = program.ca_setup(2, tic_period=31)
    ops += program.config_ops(5, 1, cfg)
    ops += [program.start_op(6, 1), Op(7, "R", REG["ID"]), Op(7, "R", 0x2000 + 128 + 0x24),
            Op(8, "W", 0x2000 + 128 + 0x24, 0x0404)]
    result, refused = cases.write_case(folder, samples, ops, rate=2, channels=8, lanes=20,
                                       generator="dv/trk_model/gen_trk_cases.py")
    assert len(refused) == 1
    return result


def main():
    write_ca_short(os.path.join(CASES, "trk_ca_short"))


if __name__ == "__main__":
    main()
