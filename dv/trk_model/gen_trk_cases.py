#!/usr/bin/env python3
"""Writes the tracking engine's case folders under dv/tests/cases/ from the model."""

import argparse
import math
import os
import sys
from dataclasses import dataclass, field, replace

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from mrj_trk_model import cases, program, signal, sources  # noqa: E402
from mrj_trk_model.engine import REG, STATUS_BASE, Engine, Op  # noqa: E402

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


def write_top_ca_coherent(folder):
    """The lock case with 10-epoch coherent intervals once bit sync is found, 0.3 s."""
    fs = program.RATE_HZ[2]
    setup = program.ca_setup(2, tic_period=31 * 50)
    setup = [op for op in setup if op.addr not in (REG["LOCK_CFG"], REG["LOCK_THRESH"], REG["CN0_THRESH"])]
    setup += program.lock_ops(0, pl_shift=3, cn0_log2=5, loss_count=50, lock=math.floor(0.8 * 2 ** 15),
                              loss=math.floor(0.3 * 2 ** 15), cn0_thresh=0)
    track = Track(3, 7, 1234.0, 300.3, 150.0, 0.5, 1000, dict(bit_count=3, bit_margin=2, coh=10))
    result, _ = ca_case(folder, [track], 2, PNR, int(0.3 * fs), seed=41, cn0=None, setup=setup, bits_seed=5)
    assert "BIT_SYNC" in [name for _, name, _ in result.channel_events(3)]
    assert any(interval.epochs == 10 for interval in result.intervals)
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


def code_address(base, stride, slot, word):
    return base + stride * slot + 4 * word


def write_top_code_rams(folder):
    """Memory-code and secondary-code words written with full and partial strobes and read back, on
    noise with no channel running."""
    fs = program.RATE_HZ[2]
    rng = np.random.default_rng(80)
    memcode = [code_address(0x8000, 512, slot, word) for slot in (0, 15) for word in (0, 64, 127)]
    seccode = [code_address(0xA000, 256, slot, word) for slot in (0, 7) for word in (0, 32, 63)]
    written = memcode + seccode

    def value():
        return int(rng.integers(0, 2 ** 32))

    # Full words
    ops = [Op(0, "W", REG["RATE"], 2)]
    ops += [Op(100, "W", address, value()) for address in memcode]
    ops += [Op(200, "W", address, value()) for address in seccode]

    # Partial strobes over known words, then over words never written since reset
    merged = [(memcode[1], 0x5), (memcode[5], 0x2), (seccode[3], 0xC), (seccode[2], 0x1)]
    ops += [Op(300, "W", address, value(), strobe) for address, strobe in merged]
    unknown = [code_address(0x8000, 512, 0, 1), code_address(0xA000, 256, 7, 1)]
    ops += [Op(400, "W", unknown[0], value(), 0x3), Op(400, "W", unknown[1], value(), 0x8)]

    # Back-to-back reads, alternating the two RAMs
    order = [address for pair in zip(memcode, seccode) for address in pair] + unknown
    ops += [Op(500, "R", address) for address in order]

    # Each write read at once
    for address, strobe in ((memcode[4], 0xF), (seccode[1], 0xF), (memcode[0], 0x9), (seccode[5], 0x6)):
        ops += [Op(600, "W", address, value(), strobe), Op(600, "R", address)]

    # Unknown bytes completed by a full write
    ops += [Op(700, "W", unknown[0], value()), Op(700, "R", unknown[0])]

    # Everything again late in the run
    ops += [Op(5000, "R", address) for address in written + unknown]

    samples = signal.make_samples(int(0.003 * fs), fs, [], seed=81)
    result, refused = cases.write_case(folder, samples, ops, rate=2, generator=GENERATOR, **PNR)
    assert not refused, refused

    # Independent byte bookkeeping, None for a byte never written
    memory = {}
    for op, _, read in result.responses:
        if op.kind == "W":
            stored = memory.setdefault(op.addr, [None] * 4)
            for byte in range(4):
                if (op.strobe >> byte) & 1:
                    stored[byte] = (op.data >> (8 * byte)) & 0xFF
        elif op.addr != REG["RATE"]:
            stored = memory[op.addr]
            known = None if None in stored else sum(value << (8 * byte) for byte, value in enumerate(stored))
            assert read == known, (hex(op.addr), read, known)
    return result


MEAS_OFFSETS = range(0x20, 0x44, 4)
EVENT_BITS = {"START_LATE": 0, "BIT_SYNC": 1, "SEC_SYNC": 2, "PHASE_LOCK": 3, "LOSS_OF_LOCK": 4,
              "RECORD_OVERRUN": 5, "LOOP_OVERRUN": 6, "STOPPED": 7}


def meas_word(entry, offset):
    """Value of one MEAS_* register from a model measurement entry, None where a field is unknown."""
    fields = {
        0x20: (entry.valid, entry.loop_state, entry.tic_index, entry.cn0),
        0x24: (entry.epoch,), 0x28: (entry.chip,), 0x2C: (entry.frac,), 0x30: (entry.carr_cycles,),
        0x34: (entry.carr_phase,), 0x38: (entry.carr_word,), 0x3C: (entry.code_word,),
        0x40: (entry.code_word,),
    }[offset]
    if any(value is None for value in fields):
        return None
    if offset == 0x20:
        valid, loop_state, tic_index, cn0 = fields
        return valid | loop_state << 1 | tic_index << 8 | cn0 << 16
    if offset == 0x3C:
        return fields[0] & 0xFFFF_FFFF
    if offset == 0x40:
        return fields[0] >> 32
    return fields[0] & 0xFFFF_FFFF


def write_top_readback(folder):
    """Measurements, TIC registers, events and data words read back over APB on three strong channels.
    Channel 1 loses its signal after it has locked and channel 5 makes a data word every 32 ms (one bit
    an epoch).

    The model leaves these reads open, so we fill them in from its TIC entries, events and data words,
    and only where the value is settled: a measurement read lies after the visits of its TIC block and
    before the next TIC block, and an event or data read at least half a millisecond from the sample
    of any event, word or refusal that it shows."""
    fs = program.RATE_HZ[2]
    size = 2 * 33  # samples a block
    start = 1000
    ends = int(0.09 * fs)
    rng = np.random.default_rng(90)

    # Channel, PRN, Doppler, code phase, errors, bit length
    specs = [(1, 7, 1234.0, 300.3, 8.0, 0.1, 20), (2, 21, -1500.0, 611.8, -6.0, -0.1, 20),
             (5, 19, 3050.0, 95.1, 5.0, 0.1, 1)]
    satellites = {}
    for channel, prn, doppler, phase, _, _, _ in specs:
        satellites[channel] = signal.Satellite(
            chips=sources.ca_chips(prn), code_phase=phase + 1023 * prn, doppler=doppler,
            bits=rng.integers(0, 2, 400), carrier_phase=rng.random(), cn0=55.0)

    # Channel 1's satellite drops out at sample ends
    t_end = ends / fs
    remaining = [replace(sat, code_phase=sat.position(t_end),
                         carrier_phase=(sat.carrier_phase + sat.doppler * t_end) % 1.0)
                 for channel, sat in satellites.items() if channel != 1]
    stream = np.concatenate([signal.make_samples(ends, fs, list(satellites.values()), seed=91),
                             signal.make_samples(int(0.125 * fs) - ends, fs, remaining, seed=92)])

    setup = program.ca_setup(2, tic_period=31)
    ops = [op for op in setup if op.addr not in (REG["LOCK_CFG"], REG["LOCK_THRESH"], REG["CN0_THRESH"])]
    ops += program.lock_ops(0, pl_shift=2, cn0_log2=5, loss_count=8, lock=math.floor(0.6 * 2 ** 15),
                            loss=math.floor(0.3 * 2 ** 15), cn0_thresh=0)
    event_mask = 1 << EVENT_BITS["LOSS_OF_LOCK"]
    ops.append(Op(0, "W", REG["EVENT_MASK"], event_mask))
    for channel, prn, doppler, phase, freq_error, code_error, bit_len in specs:
        sat = satellites[channel]
        cfg = program.ca_config(prn, fs, doppler + freq_error, sat.position(start / fs) + code_error, start,
                                coh=1, bit_len=bit_len, bit_count=3, bit_margin=2)
        ops += program.config_ops(2, channel, cfg) + [program.start_op(2, channel)]
    plan = Engine(**PNR).run(stream, ops)

    expected = {}

    def read(time, addr, value):
        op = Op(time, "R", addr)
        expected[id(op)] = value
        return op

    tics = {count: (first, table) for count, first, table in plan.tics}
    refusal = tics[1][0] + 1023

    # Event bits, their summary and IRQ_STATUS, None within half a millisecond of a change
    margin = 1023

    def settled(times, time):
        return all(abs(when - time) >= margin for when in times)

    def events(channel, time):
        raised = [(when, name) for number, name, when in plan.events if number == channel]
        if not settled([when for when, _ in raised], time):
            return None
        return sum(1 << EVENT_BITS[name] for when, name in set(raised) if when < time)

    def summary(time):
        bits = [events(channel, time) for channel in (1, 2, 5)]
        if None in bits:
            return None
        return sum(1 << channel for channel, value in zip((1, 2, 5), bits) if value & event_mask)

    def irq_status(time):
        causes = [(tics[1][0], 0), (plan.data_words[0].cut_sample, 1), (refusal, 3)]
        channel = summary(time)
        if channel is None or not settled([when for when, _ in causes], time):
            return None
        return sum(1 << bit for when, bit in causes if when < time) | (channel != 0) << 2

    # Measurements, TIC registers and events, early in one TIC period and late in another
    for count, early in ((3, True), (5, False), (40, True), (75, False), (105, True), (120, False)):
        first, table = tics[count]
        time = first + 2 * size + 8 if early else tics[count + 1][0] - 8
        ops.append(read(time, REG["TIC_COUNT"], count))
        ops.append(read(time, REG["TIC_SAMPLE"], first))
        for channel in (1, 2, 5):
            ops += [read(time + 1, STATUS_BASE + 128 * channel + offset, meas_word(table[channel], offset))
                    for offset in MEAS_OFFSETS]
            ops.append(read(time + 1, STATUS_BASE + 128 * channel + 0x04, events(channel, time + 1)))
        ops.append(read(time + 1, REG["CH_EVENT_SUM0"], summary(time + 1)))
        ops.append(read(time + 1, REG["IRQ_STATUS"], irq_status(time + 1)))

    # A channel that never ran has measurement words that were never written, which the simulator
    # reads as x and the testbench refuses, so we read one above NCH instead
    ops.append(Op(refusal, "R", STATUS_BASE + 128 * PNR["channels"] + 0x20))

    # Data FIFO: the first word waits for the second, so one pop shows the next word
    def word_reads(time, word):
        if word is None:
            values = (0, 0, 0)
        else:
            values = (word.channel | word.tag << 8 | 1 << 31, word.epoch, word.bits)
        names = ("DATA_INFO", "DATA_EPOCH", "DATA_WORD")
        return [read(time, REG[name], value) for name, value in zip(names, values)]

    def pop(time):
        return Op(time, "W", REG["CTRL"], 1)

    words = plan.channel_words(5)
    assert len(words) == 3 and len(plan.data_words) == 3, plan.data_words
    ready = [word.cut_sample + 2046 for word in words]
    ops += word_reads(ready[0], words[0])
    ops += word_reads(ready[1], words[0]) + [pop(ready[1])]
    ops += word_reads(ready[1] + 1, words[1]) + [pop(ready[1] + 1)]
    ops += word_reads(ready[1] + 2, None)
    ops += word_reads(ready[2], words[2]) + [pop(ready[2])]
    ops += word_reads(ready[2] + 1, None)

    result, refused = cases.write_case(folder, stream, ops, rate=2, generator=GENERATOR, **PNR)
    assert [op.addr for op, _ in refused] == [STATUS_BASE + 128 * PNR["channels"] + 0x20], refused

    # Lock, sync and loss where the reads expect them
    for channel in (1, 2):
        names = {name for _, name, _ in result.channel_events(channel)}
        assert {"BIT_SYNC", "PHASE_LOCK"} <= names, (channel, names)
    loss = [time for channel, name, time in result.events if name == "LOSS_OF_LOCK"]
    assert [channel for channel, name, _ in result.events if name == "LOSS_OF_LOCK"] == [1]
    locked = [time for channel, name, time in result.events if channel == 1 and name == "PHASE_LOCK"]
    assert locked[-1] < ends < loss[0], (locked, loss)
    assert [word.line() for word in result.data_words] == [word.line() for word in words]

    # Fill in the settled reads and write expected.txt again
    result.responses = [(op, code, expected.get(id(op), value)) for op, code, value in result.responses]
    with open(os.path.join(folder, "expected.txt"), "w") as handle:
        handle.write(f"// generated by {GENERATOR}\n")
        handle.writelines(line + "\n" for line in cases.expected_lines(None, result))
    return result


WRITERS = {
    "trk_ca_short": write_ca_short,
    "trk_top_ca_lock": write_top_ca_lock,
    "trk_top_ca_coherent": write_top_ca_coherent,
    "trk_top_several": write_top_several,
    "trk_top_full": write_top_full,
    "trk_top_doppler": write_top_doppler,
    "trk_top_few_1": lambda folder: write_top_few(folder, 1, 0),
    "trk_top_few_2": lambda folder: write_top_few(folder, 2, 1),
    "trk_top_few_3": lambda folder: write_top_few(folder, 3, 2),
    "trk_top_formal": lambda folder: write_top_few(folder, 3, 2, FORMAL),
    "trk_top_update_offsets": write_top_update_offsets,
    "trk_top_code_rams": write_top_code_rams,
    "trk_top_readback": write_top_readback,
}

# Long cases are written into the test's build folder when the test runs, to keep megabytes of
# samples out of the repository
RUN_TIME = {"trk_top_ca_lock", "trk_top_ca_coherent", "trk_top_doppler", "trk_top_update_offsets"}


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
