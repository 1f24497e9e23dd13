#!/usr/bin/env python3
"""Writes the tracking engine's case folders under dv/tests/cases/ from the model."""

import argparse
import math
import os
import sys
from dataclasses import dataclass, field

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


# Top-level cases of dv/trk_tb

GENERATOR = "dv/trk_model/gen_trk_cases.py"
PRODUCT = dict(channels=64, lanes=20)
PNR = dict(channels=8, lanes=20)
FORMAL = dict(channels=4, lanes=2)


@dataclass
class Track:
    """One channel on one C/A satellite, with the acquisition's errors and its start sample."""
    channel: int
    prn: int
    doppler: float
    phase: float
    freq_error: float = 0.0
    code_error: float = 0.0
    start: int = 0
    fields: dict = field(default_factory=dict)


def ca_case(folder, tracks, rate, build, samples, seed, cn0=48.0, tic_period=31, setup=None, bits_seed=None):
    """C/A satellites and the channels that track them; returns the model result. Tracks with the
    same PRN, phase and Doppler share a satellite."""
    fs = program.RATE_HZ[rate]
    rng = np.random.default_rng(seed if bits_seed is None else bits_seed)
    satellites = {}
    for track in tracks:
        if (track.prn, track.phase, track.doppler) not in satellites:
            satellites[(track.prn, track.phase, track.doppler)] = signal.Satellite(
                chips=sources.ca_chips(track.prn), code_phase=track.phase + 1023 * track.prn,
                doppler=track.doppler, bits=rng.integers(0, 2, 400), carrier_phase=rng.random(), cn0=cn0)
    stream = signal.make_samples(samples, fs, list(satellites.values()), seed=seed)
    ops = list(setup) if setup is not None else program.ca_setup(rate, tic_period=tic_period)
    for index, track in enumerate(tracks):
        sat = satellites[(track.prn, track.phase, track.doppler)]
        values = dict(coh=1)
        values.update(track.fields)
        cfg = program.ca_config(track.prn, fs, sat.doppler + track.freq_error,
                                sat.position(track.start / fs) + track.code_error, track.start, **values)
        ops += program.config_ops(2 + index // 8, track.channel, cfg)
        ops.append(program.start_op(2 + index // 8, track.channel))
    result, refused = cases.write_case(folder, stream, ops, rate=rate, generator=GENERATOR, **build)
    assert not refused, refused
    return result, satellites


def ca_tracks(count, first_channel, start, seed, spread, phase_at_start=None, fs=20.46e6):
    """count channels on distinct PRNs with small acquisition errors, phases placed within spread chips."""
    rng = np.random.default_rng(seed)
    tracks = []
    for index in range(count):
        prn = 1 + (index % 32)
        doppler = float(rng.uniform(-4000.0, 4000.0))
        target = (phase_at_start if phase_at_start is not None else rng.uniform(0, 1023)) + rng.uniform(0, spread)
        # Code phase at t = 0 that puts the replica at target chips on the start sample
        rate = 1.023e6 * (1 + doppler / signal.L1_HZ)
        phase = (target - rate * start / fs) % 1023
        tracks.append(Track(first_channel + index, prn, doppler, phase, float(rng.uniform(-40, 40)),
                            float(rng.uniform(-0.2, 0.2)), start))
    return tracks


def write_top_ca_lock(folder):
    """One channel from 150 Hz and half a chip off to phase lock, bit sync and a data word. The lock
    filter and the bit-sync count and margin are set low so that both come within 0.2 s of the start."""
    fs = program.RATE_HZ[2]
    setup = program.ca_setup(2, tic_period=31 * 50)
    setup = [op for op in setup if op.addr not in (REG["LOCK_CFG"], REG["LOCK_THRESH"], REG["CN0_THRESH"])]
    setup += program.lock_ops(0, pl_shift=3, cn0_log2=5, loss_count=50, lock=math.floor(0.8 * 2 ** 15),
                              loss=math.floor(0.3 * 2 ** 15), cn0_thresh=0)
    start = 1000
    track = Track(3, 7, 1234.0, 300.3, 150.0, 0.5, start, dict(bit_count=3, bit_margin=2))
    result, satellites = ca_case(folder, [track], 2, PNR, int(0.76 * fs), seed=41, cn0=None, setup=setup,
                                 bits_seed=5)
    names = [name for _, name, _ in result.channel_events(3)]
    assert names == ["BIT_SYNC", "PHASE_LOCK"], names
    assert result.channel_words(3)

    # Bits start where the signal's bits start
    first_period = int(np.floor(satellites[(7, 300.3, 1234.0)].position(start / fs) / 1023))
    run = result.runs[0]
    assert (run.sync.epoch0 - run.sync.pos0) % 20 == (-first_period) % 20
    return result


def write_top_several(folder):
    """Five channels on different satellites at 4.092 Msps."""
    fs = program.RATE_HZ[1]
    tracks = ca_tracks(5, 1, 900, seed=43, spread=1023.0, fs=fs)
    for track, channel in zip(tracks, (0, 2, 3, 5, 7)):
        track.channel = channel
    tracks[2].start = 1200
    return ca_case(folder, tracks, 1, PNR, int(0.03 * fs), seed=44)[0]


def write_top_full(folder):
    """64 channels at 20.46 Msps whose epochs all end in one block."""
    fs = program.RATE_HZ[0]
    start = 24_000
    tracks = ca_tracks(64, 0, start, seed=45, spread=4.0, phase_at_start=500.0, fs=fs)
    result = ca_case(folder, tracks, 0, PRODUCT, start + int(0.006 * fs), seed=46, tic_period=31)[0]
    blocks = {(record.cut_sample - start) // 660 for record in result.records}
    assert len(blocks) <= 6, blocks
    return result


def write_top_doppler(folder):
    """C/A at plus and minus 42 kHz with code Doppler, long enough for the window's extra and missed steps."""
    fs = program.RATE_HZ[0]
    tracks = ca_tracks(2, 0, 800, seed=47, spread=1023.0, fs=fs)
    tracks[0].doppler, tracks[0].freq_error = 42_000.0, 30.0
    tracks[1].doppler, tracks[1].freq_error = -42_000.0, -30.0
    tracks[1].channel = 5
    return ca_case(folder, tracks, 0, PNR, int(0.045 * fs), seed=48)[0]


def write_top_few(folder, count, rate, build=PNR):
    """One, two or three channels, where a channel's next fetch follows its own write-back closely."""
    fs = program.RATE_HZ[rate]
    tracks = ca_tracks(count, 0, 700, seed=50 + count, spread=1023.0, fs=fs)
    for index, track in enumerate(tracks):
        track.channel = (index * 3) % build["channels"]
    return ca_case(folder, tracks, rate, build, int(0.014 * fs), seed=60 + count)[0]


def write_top_update_offsets(folder):
    """Loop writes landing across their channel's fetch-to-write-back window.

    A write reaches its own channel's next visit only behind a backlog of about 20 updates, so 21
    channels (16 to 36) end their epochs in one block. Of channels 37 to 63 every fourth one ends
    its epoch in that block too and the others in the next block or later. An update then takes
    a few cycles longer than the four visits between two such channels, so their writes step
    through the window. Channels 15 down to 0 start one a millisecond, each in front of all the
    others. One that ends its epochs in the next block moves the later writes closer to their
    visits, and one that ends them in the same block adds an update to the backlog. The
    testbench delays strobes at random in this case, which moves each block's visits against the
    writes of the block before."""
    fs = program.RATE_HZ[0]
    rng = np.random.default_rng(70)
    block_chips = 33.0
    first = 20_000
    targets = {}
    for channel in range(16, 37):
        targets[channel] = 500.0
    for channel in range(37, 64):
        if (channel - 37) % 4 == 0:
            targets[channel] = 500.0
        else:
            targets[channel] = 500.0 - block_chips * (1 if rng.random() < 0.5 else 5)
    tracks = []
    for channel in range(64):
        start = first if channel >= 16 else first + (16 - channel) * 20_460
        if channel < 16:
            targets[channel] = 500.0 if rng.random() < 0.25 else 500.0 - block_chips
        track = ca_tracks(1, channel, start, seed=71 + channel, spread=2.0, phase_at_start=targets[channel],
                          fs=fs)[0]
        track.prn = 1 + channel % 32
        tracks.append(track)
    return ca_case(folder, tracks, 0, PRODUCT, first + 60 * 20_460, seed=72)[0]


WRITERS = {
    "trk_ca_short": write_ca_short,
    "trk_top_ca_lock": write_top_ca_lock,
    "trk_top_several": write_top_several,
    "trk_top_full": write_top_full,
    "trk_top_doppler": write_top_doppler,
    "trk_top_few_1": lambda folder: write_top_few(folder, 1, 0),
    "trk_top_few_2": lambda folder: write_top_few(folder, 2, 1),
    "trk_top_few_3": lambda folder: write_top_few(folder, 3, 2),
    "trk_top_formal": lambda folder: write_top_few(folder, 3, 2, FORMAL),
    "trk_top_update_offsets": write_top_update_offsets,
}

# Long cases are written into the test's build folder when the test runs, to keep megabytes of
# samples out of the repository
RUN_TIME = {"trk_top_ca_lock", "trk_top_doppler", "trk_top_update_offsets"}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("names", nargs="*", help="cases to write, all committed cases when none")
    parser.add_argument("--out", help="folder for the one named case instead of dv/tests/cases/NAME")
    options = parser.parse_args()
    names = options.names or [name for name in WRITERS if name not in RUN_TIME]
    if options.out and len(names) != 1:
        parser.error("--out takes exactly one case name")
    for name in names:
        WRITERS[name](options.out or os.path.join(CASES, name))


if __name__ == "__main__":
    main()
