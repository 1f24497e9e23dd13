#!/usr/bin/env python3
"""Writes the tracking engine's case folders under dv/tests/cases/ from the model."""

import argparse
import math
import os
import sys
from dataclasses import dataclass, field, replace

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from mrj_trk_model import cases, config, engine, program, signal, sources  # noqa: E402
from mrj_trk_model.engine import ERR_BUSY, ERR_FIELD, REG, STATUS_BASE, Engine, Op  # noqa: E402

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


# Channel control, errors and reset

def expected_lines(result, reads=None, phase=None):
    """Expected lines of one run of the model. reads replaces the value of a read op by a token, and
    items that the model marks uncertain get the word."""
    reads = reads or {}
    phase = phase or dict(index=0, time=0)
    lines = []
    for op, code, value in result.responses:
        shown = reads.get(id(op), "x" if value is None else f"0x{value:08X}")
        lines.append(f"RESP {phase['index']} {op.kind} 0x{op.addr:04X} {code} {shown}")
        phase["index"] += 1

    def marked(item):
        return item.line() + (" uncertain" if id(item) in result.uncertain else "")
    lines += [marked(record) for record in result.records]
    lines += [marked(interval) for interval in result.intervals]
    lines += [marked(update) for update in result.updates]
    lines += [word.line() + (" uncertain" if word.uncertain else "") for word in result.data_words]
    lines += [f"EVENT {channel} {name} {time + phase['time']}" for channel, name, time in result.events]
    channels = sorted({run.channel for run in result.runs})
    for count, first, table in result.tics:
        lines.append(f"TIC {count} {first}")
        lines += [table[channel].line(count, channel) for channel in channels]
    return lines


def write_lines(folder, name, lines):
    with open(os.path.join(folder, name), "w") as handle:
        handle.write(f"// generated by {GENERATOR}\n")
        handle.writelines(line + "\n" for line in lines)


class Reads:
    """Reads whose expected value the generator fills in, as a number, a masked value or either of two."""

    def __init__(self):
        self.tokens = {}

    def add(self, time, addr, value, mask=None, other=None):
        op = Op(time, "R", addr)
        if value is None:
            self.tokens[id(op)] = "x"
        elif mask is not None:
            self.tokens[id(op)] = f"0x{value:08X}/0x{mask:08X}"
        elif other is not None and other != value:
            self.tokens[id(op)] = f"0x{value:08X}|0x{other:08X}"
        else:
            self.tokens[id(op)] = f"0x{value:08X}"
        return op


CH_STATUS = 0x00
CH_EVENTS = 0x04
STATE_MASK = 0xF


def status_address(channel, offset):
    return STATUS_BASE + 128 * channel + offset


def config_address(channel, offset):
    return 0x2000 + 128 * channel + offset


def two_rate_stream(satellites, first, fs_first, second, fs_second, seed):
    """Samples at one rate followed by samples at another, the satellites carried across."""
    t_switch = first / fs_first
    later = [replace(sat, code_phase=sat.position(t_switch),
                     carrier_phase=(sat.carrier_phase + sat.doppler * t_switch) % 1.0) for sat in satellites]
    return np.concatenate([signal.make_samples(first, fs_first, satellites, seed=seed),
                           signal.make_samples(second, fs_second, later, seed=seed + 1)])


def write_top_control(folder):
    """Starts mid-block, at a block boundary, at a block's last sample, in the past and with the seek
    not done, stops of running and armed channels, refused writes to an active channel and to the
    global settings, and a rate change once every channel has stopped."""
    fs = program.RATE_HZ[0]
    fs_late = program.RATE_HZ[1]
    size = 660
    switch = 86_000
    total = switch + int(0.004 * fs_late)
    tracks = ca_tracks(8, 0, 0, seed=100, spread=1023.0, fs=fs)
    rng = np.random.default_rng(101)
    satellites = [signal.Satellite(chips=sources.ca_chips(t.prn), code_phase=t.phase + 1023 * t.prn, doppler=t.doppler,
                                   bits=rng.integers(0, 2, 400), carrier_phase=rng.random(), cn0=48.0)
                  for t in tracks]
    stream = two_rate_stream(satellites, switch, fs, total - switch, fs_late, seed=102)
    reads = Reads()

    def config(channel, start, rate_fs=fs, **fields):
        sat = satellites[channel]
        track = tracks[channel]
        return program.ca_config(track.prn, rate_fs, sat.doppler + track.freq_error,
                                 sat.position(start / rate_fs) + track.code_error, start, **fields)

    ops = program.ca_setup(0, tic_period=31)
    ops.append(Op(0, "W", REG["EVENT_MASK"], 0xFF))

    # Starts: lane 17 of word 16, a block's first and last samples, and an armed channel stopped
    starts = {0: 3 * size + 337, 1: 4 * size, 2: 5 * size - 1, 5: 1500, 6: 50_000}
    for channel, start in starts.items():
        ops += program.config_ops(2, channel, config(channel, start))
        ops.append(program.start_op(3, channel))
    ops.append(Op(10, "W", config_address(1, 0x34), 0))
    ops.append(reads.add(10, status_address(1, CH_STATUS), 1 | 1 << 2, STATE_MASK))
    ops.append(program.stop_op(4000, 6))
    ops.append(reads.add(4001, status_address(6, CH_STATUS), 1 << 2, STATE_MASK))

    # Late starts: a start sample already passed, and one whose seek cannot reach chip 1,000 in time
    ops += program.config_ops(2, 3, config(3, 500))
    ops.append(program.start_op(1000, 3))
    ops.append(reads.add(1400, status_address(3, CH_STATUS), 1 << 2, STATE_MASK))
    ops.append(reads.add(1400, status_address(3, CH_EVENTS), 1))
    late = config(4, 7255)
    late.start_chip, late.start_frac = 1000, 0
    ops += program.config_ops(2, 4, late)
    ops.append(program.start_op(7250, 4))
    ops.append(reads.add(7400, status_address(4, CH_STATUS), 1 << 2, STATE_MASK))

    # Start checks, and code slots that an armed channel holds
    checks = 10_000
    bad = config(6, 60_000)
    bad.near = 9
    ops += program.config_ops(checks, 6, bad) + [program.start_op(checks, 6)]
    weil = config(6, 60_000)
    weil.source, weil.weil_index, weil.weil_pos = 1, 5, 7
    ops += program.config_ops(checks + 1, 6, weil) + [program.start_op(checks + 1, 6)]
    chips = np.random.default_rng(103).integers(0, 2, 1023)
    slot_words = sources.chips_to_words(chips, 32)
    ops += [Op(checks + 2, "W", 0x8000 + 512 * 4 + 4 * index, word) for index, word in enumerate(slot_words)]
    ops.append(Op(checks + 2, "W", 0xA000 + 256 * 3, 0x000A_5A5A))
    memory = config(6, 60_000)
    memory.source, memory.mem_slot, memory.sec_len, memory.sec_slot = 2, 4, 20, 3
    ops += program.config_ops(checks + 3, 6, memory) + [program.start_op(checks + 3, 6)]
    ops += [Op(checks + 4, "W", 0x8000 + 512 * 4 + 4 * 7, 0), Op(checks + 4, "W", 0xA000 + 256 * 3, 0),
            Op(checks + 4, "R", 0x8000 + 512 * 4 + 4 * 7), Op(checks + 4, "W", 0x8000 + 512 * 5, 0x55)]
    ops += [program.stop_op(checks + 5, 6), Op(checks + 6, "W", 0xA000 + 256 * 3, 0)]

    # Refusals while channels run
    busy = 25_000
    ops += [Op(busy, "W", config_address(0, 0x34), 0), program.start_op(busy, 0),
            Op(busy, "W", REG["RATE"], 1), Op(busy, "W", REG["RATE"], 3), Op(busy, "W", REG["LOCK_CFG"], 0),
            Op(busy, "W", REG["LOCK_THRESH"], 0), Op(busy, "W", REG["CN0_THRESH"], 5),
            Op(busy, "W", program.PROFILE_BASE + 32 * 2 + 4, 0x1234)]
    ops += [Op(busy + 1, "W", REG["TIC_PERIOD"], 31), Op(busy + 1, "W", REG["IRQ_ENABLE"], 0x01),
            reads.add(busy + 2, status_address(0, CH_STATUS), 2 | 1 << 2, STATE_MASK),
            Op(busy + 2, "R", REG["CH_ACTIVE0"]), Op(busy + 2, "R", config_address(0, 0x34)),
            Op(busy + 2, "R", REG["RATE"])]

    # Stop of a running channel: stopping until the boundary, then stopped and readable
    stop = 40_000
    boundary = (stop // size + 1) * size - 1
    ops += [program.stop_op(stop, 5), reads.add(stop + 1, status_address(5, CH_STATUS), 3 | 1 << 2, STATE_MASK),
            program.stop_op(stop + 2, 5), program.start_op(stop + 3, 5), program.stop_op(stop + 4, 3)]
    ops += [reads.add(boundary + 40, status_address(5, CH_STATUS), 1 << 2, STATE_MASK),
            reads.add(boundary + 40, status_address(5, CH_EVENTS), 0x80, 0x80), Op(boundary + 40, "R", REG["CH_ACTIVE0"])]

    # Restart of channel 5 on the same satellite more than 20,000 cycles after its stop
    ops += program.config_ops(46_000, 5, config(5, 48_000)) + [program.start_op(46_000, 5)]

    # Every channel stops, then the global settings are free again
    last = 80_000
    ops += [program.stop_op(last, channel) for channel in (0, 1, 2, 5)]
    settled = (last // size + 1) * size - 1 + 40
    ops += [Op(settled, "R", REG["CH_ACTIVE0"]), Op(settled, "W", REG["RATE"], 3)]
    quiet = settled + 5_100
    ops += [Op(quiet, "W", REG["LOCK_CFG"], 0x3254), Op(quiet, "R", REG["LOCK_CFG"])]
    ops += [Op(switch, "W", REG["RATE"], 1), Op(switch + 1, "R", REG["SAMPLE_COUNT"]),
            Op(switch + 1, "R", REG["BLOCK_COUNT"]), Op(switch + 1, "R", REG["RATE"])]

    # The new rate: channel 7 from a block's middle, channel 0 again, and channel 1 late
    begin = switch + 300
    ops += program.config_ops(switch + 10, 7, config(7, begin + 70, fs_late))
    ops += program.config_ops(switch + 10, 0, config(0, begin + 400, fs_late))
    ops += program.config_ops(switch + 10, 1, config(1, switch - 5, fs_late))
    ops += [program.start_op(switch + 20, channel) for channel in (7, 0, 1)]
    ops += [Op(switch + 2000, "R", REG["CH_ACTIVE0"]), Op(switch + 2000, "R", REG["BLOCK_COUNT"])]

    result, refused = cases.write_case(folder, stream, ops, rate=0, generator=GENERATOR, **PNR)
    expected = [ERR_BUSY, engine.ERR_CONFIG, engine.ERR_TABLE_INVALID, engine.ERR_SLOT_USED, engine.ERR_SLOT_USED]
    expected += [ERR_BUSY] * 9 + [ERR_FIELD]
    assert [code for _, code in refused] == expected, refused
    names = sorted((channel, name) for channel, name, _ in result.events if name in ("START_LATE", "STOPPED"))
    assert ("START_LATE" in {name for channel, name in names if channel == 3}
            and (4, "START_LATE") in names and (1, "START_LATE") in names and (6, "STOPPED") in names), names
    runs = {(run.channel, run.tag): run for run in result.runs}
    assert runs[(0, 1)].start == starts[0] and runs[(1, 1)].start == starts[1] and runs[(2, 1)].start == starts[2]
    assert runs[(5, 2)].start == 48_000 and (7, 1) in runs and (0, 2) in runs
    write_lines(folder, "expected.txt", expected_lines(result, reads.tokens))
    return result



def write_top_stop_release(folder):
    """A memory-code slot, a secondary slot and a residue table freed by the stop of the channel that
    names them, and held by its start. Each access comes 0 to 3 idle cycles after the command."""
    fs = program.RATE_HZ[2]
    size = engine.samples_per_block(2)
    rng = np.random.default_rng(200)
    reads = Reads()
    memory, secondary, weil = 1, 2, 3
    mem_word = code_address(engine.MEMCODE_BASE, 512, 15, 2)
    sec_word = code_address(engine.SECCODE_BASE, 256, 7, 0)
    primes = [1031, 1033]

    def value():
        return int(rng.integers(0, 2 ** 32))

    def channel_config(channel, start):
        cfg = program.ca_config(channel + 1, fs, 0.0, 10.0, start)
        if channel == memory:
            cfg.source, cfg.mem_slot = 2, 15
        elif channel == secondary:
            cfg.sec_len, cfg.sec_slot = 20, 7
        else:
            cfg.source, cfg.table, cfg.truncate, cfg.weil_index, cfg.weil_pos = 1, 0, 1, 5, 7
        return cfg

    # Slot contents and the table, with the refusals and values that the specification gives
    ops = program.ca_setup(2)
    ops.append(Op(5, "W", REG["TABLE_BUILD"], primes[0]))
    slot = [value() for _ in range(32)]
    ops += [Op(5, "W", code_address(engine.MEMCODE_BASE, 512, 15, word), data) for word, data in enumerate(slot)]
    words = {mem_word: slot[2], sec_word: value()}
    ops.append(Op(5, "W", sec_word, words[sec_word]))
    table = dict(prime=primes[0], builds=0)
    tags = {memory: 0, secondary: 0, weil: 0}
    expected = []

    def status(time, channel, state):
        ops.append(reads.add(time, status_address(channel, CH_STATUS), state | tags[channel] << 2, STATE_MASK))

    def start(time, channel, start_sample):
        ops.extend(program.config_ops(time - 2, channel, channel_config(channel, start_sample)))
        ops.append(program.start_op(time, channel))
        tags[channel] = (tags[channel] + 1) % 4

    def touch(time, channel, idle, used):
        """The access to the channel's slot or table, then what it leaves readable."""
        code = engine.ERR_SLOT_USED if used else engine.ERR_NONE
        if channel == weil:
            prime = primes[(table["builds"] + 1) % 2]
            ops.append(Op(time, "W", REG["TABLE_BUILD"], prime, idle=idle))
            if not used:
                table["prime"] = prime
                table["builds"] += 1
            expected.append((ops[-1], code))
            return
        address = mem_word if channel == memory else sec_word
        data = value()
        ops.append(Op(time, "W", address, data, idle=idle))
        expected.append((ops[-1], code))
        if not used:
            words[address] = data
        ops.append(reads.add(time, address, words[address]))

    def table_read(time):
        ops.append(reads.add(time, REG["TABLE0"], table["prime"] | 1 << 31))

    # Armed channels: refused right after the start, free right after the stop, which comes either
    # 40 samples later or in the same strobe gap while the seek may still run
    for round_index in range(8):
        idle = round_index % 4
        same_gap = round_index >= 4
        for kind, channel in enumerate((memory, secondary, weil)):
            time = 100 + 200 * round_index + 10 * kind
            start(time, channel, time + 1000)
            touch(time, channel, idle, used=True)
            stop = time if same_gap else time + 40
            if not same_gap:
                status(stop, channel, engine.ARMED)
            ops.append(program.stop_op(stop, channel))
            touch(stop, channel, idle, used=False)
            status(stop, channel, engine.STOPPED)
            ops.append(Op(stop, "R", REG["CH_ACTIVE0"]))
            if channel == weil:
                table_read(stop + 60)

    # A stop while the channel's seek still waits behind a long LFSR seek
    queued = 1700
    ops.extend(program.config_ops(queued - 2, 0, program.ca_config(1, fs, 0.0, 1000.0, queued + 1000)))
    ops.append(program.start_op(queued, 0))
    start(queued, memory, queued + 1000)
    ops.append(program.stop_op(queued, memory))
    touch(queued, memory, 0, used=False)
    status(queued, memory, engine.STOPPED)
    ops.append(program.stop_op(queued + 40, 0))

    # Running channels: held while stopping, free after the boundary
    for idle in range(4):
        first = 1800 + 800 * idle
        for kind, channel in enumerate((memory, secondary, weil)):
            begin = first + kind
            start_sample = begin + 3 * size + 17
            start(begin, channel, start_sample)
            stop = start_sample + 4 * size + 20 + kind
            boundary = (stop // size + 1) * size - 1
            status(stop, channel, engine.RUNNING)
            ops.append(program.stop_op(stop, channel))
            touch(stop, channel, idle, used=True)
            status(stop, channel, engine.STOPPING)
            touch(boundary + 1, channel, None, used=False)
            status(boundary + 1, channel, engine.STOPPED)
            if channel == weil:
                table_read(boundary + 60)

    samples = signal.make_samples(5200, fs, [], seed=201)
    result, refused = cases.write_case(folder, samples, ops, rate=2, generator=GENERATOR, **PNR)
    codes = {id(op): code for op, code, _ in result.responses}
    assert [codes[id(op)] for op, _ in expected] == [code for _, code in expected], refused
    assert {code for _, code in refused} == {engine.ERR_SLOT_USED}, refused
    assert len(result.runs) == 12 and not result.records, (len(result.runs), len(result.records))
    write_lines(folder, "expected.txt", expected_lines(result, reads.tokens))
    return result

def write_top_restart(folder):
    """64 channels whose epochs end in one block. Eleven channels are stopped right after such a block
    and restarted on other satellites at once, while their last record, interval or update is still
    queued behind the other channels' work. The stale tag must drop it. The restarts of channels 21
    to 29 come about 160 cycles apart and the loops' updates about 140 cycles apart, so the
    restarts sweep across the time that those channels' intervals spend in the loops."""
    fs = program.RATE_HZ[0]
    size = 660
    first = 24_000
    total = first + int(0.008 * fs)
    tracks = ca_tracks(64, 0, first, seed=45, spread=4.0, phase_at_start=500.0, fs=fs)
    restarted = {2: 12, 21: 13, 22: 14, 24: 15, 25: 40, 26: 41, 27: 42, 28: 43, 29: 44, 30: 11, 63: 10}

    # The first run alone gives the block of the second cut
    plain = ca_case(os.path.join(folder, "plain"), tracks, 0, PRODUCT, total, seed=46, tic_period=0)[0]
    cuts = sorted(record.cut_sample for record in plain.records if record.channel in restarted and record.epoch == 2)
    cut_block = cuts[0] // size
    assert cuts[-1] // size == cut_block, cuts
    assert all(record.cut_sample // size in (cut_block - 31, cut_block, cut_block + 31) or
               abs(record.cut_sample // size - cut_block) > 20 for record in plain.records)
    stop = (cut_block + 1) * size + 10
    restart = (cut_block + 2) * size + 10

    satellites = {}
    rng = np.random.default_rng(46)
    for track in tracks:
        satellites[track.channel] = signal.Satellite(
            chips=sources.ca_chips(track.prn), code_phase=track.phase + 1023 * track.prn, doppler=track.doppler,
            bits=rng.integers(0, 2, 400), carrier_phase=rng.random(), cn0=48.0)
    stream = signal.make_samples(total, fs, list(satellites.values()), seed=46)
    ops = program.ca_setup(0, tic_period=0)
    for index, track in enumerate(tracks):
        sat = satellites[track.channel]
        cfg = program.ca_config(track.prn, fs, sat.doppler + track.freq_error,
                                sat.position(first / fs) + track.code_error, first, coh=1)
        ops += program.config_ops(2 + index // 8, track.channel, cfg)
        ops.append(program.start_op(2 + index // 8, track.channel))
    for order, (channel, source) in enumerate(sorted(restarted.items())):
        sat = satellites[source]
        track = tracks[source]
        begin = restart + 3500 + 40 * order
        cfg = program.ca_config(track.prn, fs, sat.doppler - 20.0, sat.position(begin / fs) + 0.1, begin, coh=1)
        ops.append(program.stop_op(stop, channel))
        ops += program.config_ops(restart, channel, cfg)
        ops.append(program.start_op(restart, channel))
    result, refused = cases.write_case(folder, stream, ops, rate=0, generator=GENERATOR, **PRODUCT)
    assert not refused, refused
    for channel in restarted:
        tags = {run.tag for run in result.runs if run.channel == channel}
        assert tags == {1, 2}, tags
    assert result.uncertain
    write_lines(folder, "expected.txt", expected_lines(result))
    for name in ("samples.hex", "stimulus.txt", "expected.txt"):
        os.remove(os.path.join(folder, "plain", name))
    os.rmdir(os.path.join(folder, "plain"))
    return result


def tic_reads(plan, size, settle):
    """Expected values of TIC and measurement reads at a sample time. A TIC's writes end within
    settle samples after its block's boundary, so a read in that window may see either entry."""
    tics = [(count, first, table) for count, first, table in plan.tics]

    def entries(time):
        done = [tic for tic in tics if tic[1] + size + settle <= time]
        pending = [tic for tic in tics if tic[1] + size <= time < tic[1] + size + settle]
        return (done[-1] if done else None), (pending[0] if pending else None)

    def value(time, pick):
        done, pending = entries(time)
        old = pick(done)
        new = pick(pending) if pending else old
        return old, new

    return value


def write_top_tic(folder):
    """The TIC at period 1 (every block), off and at 31 blocks, with and without channels. Channel 0
    starts on a TIC block's first sample and its first epoch ends on another's, channel 2's first
    epoch ends on a TIC block's second sample, channel 1 starts in the middle of a TIC block and
    channel 3 stops at a TIC block's boundary. Firmware reads the entries and the TIC registers
    at every position of the blocks, also while the next TIC rewrites them."""
    rate = 2
    fs = program.RATE_HZ[rate]
    size = 66
    total = int(0.008 * fs)
    rng = np.random.default_rng(110)

    # Start sample and first epoch length of each channel, in samples
    plans = {0: (20 * size, 10 * size), 1: (21 * size + 30, None), 2: (22 * size, 5 * size + 1),
             3: (23 * size + 7, None)}
    prns = {0: 3, 1: 8, 2: 14, 3: 22}
    satellites = []
    configs = {}
    for channel, (start, first_epoch) in plans.items():
        doppler = float(rng.uniform(-3000, 3000))
        cfg = program.ca_config(prns[channel], fs, doppler + 15.0, float(rng.uniform(0, 1023)), start, coh=1)
        if first_epoch is not None:
            phase = (cfg.code_len << 32) - first_epoch * cfg.code_word + 1
            cfg.start_chip, cfg.start_frac = phase >> 32, phase & 0xFFFF_FFFF
        chips = (cfg.start_chip + cfg.start_frac / 2 ** 32 - 0.1) % 1023
        rate_chips = 1.023e6 * (1 + doppler / signal.L1_HZ)
        satellites.append(signal.Satellite(
            chips=sources.ca_chips(prns[channel]), code_phase=(chips - rate_chips * start / fs) % 1023 + 1023 * prns[channel],
            doppler=doppler, bits=rng.integers(0, 2, 400), carrier_phase=rng.random(), cn0=48.0))
        configs[channel] = cfg
    stream = signal.make_samples(total, fs, satellites, seed=111)

    # Period 1 with no channel, then four channels, off, and 31 blocks
    ops = program.ca_setup(rate, tic_period=1)
    for channel, cfg in configs.items():
        ops += program.config_ops(300, channel, cfg) + [program.start_op(300, channel)]
    stop = 90 * size + 20
    ops.append(program.stop_op(stop, 3))
    off = 4 * 2046
    on = 5 * 2046
    ops += [Op(off, "W", REG["TIC_PERIOD"], 0), Op(on, "W", REG["TIC_PERIOD"], 31)]
    plan = Engine(**PNR).run(stream, ops)

    # Reads at every position of the blocks
    reads = Reads()
    value = tic_reads(plan, size, settle=6)
    times = [size * block + (7 * block) % size for block in range(10, total // size - 2)]
    times = [time for time in times if not off - 2 <= time <= off + 2 and not on - 2 <= time <= on + 2]
    for index, time in enumerate(times):
        channel = (0, 2)[index % 2]
        for register, pick in ((REG["TIC_COUNT"], lambda tic: tic[0] if tic else 0),
                               (REG["TIC_SAMPLE"], lambda tic: tic[1] if tic else 0)):
            old, new = value(time, pick)
            ops.append(reads.add(time, register, old, other=new))
        if time < plans[channel][0] + 2 * size:
            continue
        for offset in (0x20, 0x24, 0x28, 0x2C, 0x34):
            old, new = value(time, lambda tic: meas_word(tic[2][channel], offset) if tic and channel in tic[2] else None)
            ops.append(reads.add(time, status_address(channel, offset), old, other=new)
                       if old is not None and new is not None else Op(time, "R", status_address(channel, offset)))

    result, refused = cases.write_case(folder, stream, ops, rate=rate, generator=GENERATOR, **PNR)
    assert not refused, refused

    # The corner entries
    tics = {first: (count, table) for count, first, table in result.tics}
    assert tics[plans[0][0]][1][0].valid == 1 and tics[plans[1][0] - 30][1][1].valid == 0
    first_cut = plans[0][0] + plans[0][1]
    assert tics[first_cut][1][0].epoch == 1 and tics[first_cut][1][0].chip == 0
    second = plans[2][0] + plans[2][1] - 1
    assert tics[second][1][2].epoch == 0 and tics[second][1][2].chip == 1022
    stop_block = (stop // size) * size
    assert tics[stop_block][1][3].valid == 0 and tics[stop_block - size][1][3].valid == 1
    assert not any(off + size < first < on for first in tics)
    write_lines(folder, "expected.txt", expected_lines(result, reads.tokens))
    return result


def mark_before_reset(result, reset, size, rate):
    """Items that a reset at sample reset may cut off: records of the last two blocks and the work
    in flight behind them."""
    in_flight = math.ceil(engine.IN_FLIGHT_CYCLES / engine.CYCLES_PER_SAMPLE[rate])
    for record in result.records:
        if record.cut_sample + 2 * size >= reset:
            result.uncertain.add(id(record))
    for item in result.intervals + result.updates:
        if item.cut_sample + in_flight + 2 * size >= reset:
            result.uncertain.add(id(item))
    for word in result.data_words:
        if word.cut_sample + in_flight + 2 * size >= reset:
            word.uncertain = True


def write_top_reset(folder):
    """Reset with three channels running, then the same channels again from their kept configuration,
    and a reset with every channel stopped. After each reset an access starts in the cycle rst_ni
    rises and a strobe comes in the first cycle after the release."""
    rate = 2
    fs = program.RATE_HZ[rate]
    size = 66
    phases = [int(0.004 * fs) + 17, int(0.006 * fs) + 5, int(0.002 * fs)]
    resets = [phases[0], phases[0] + phases[1]]
    total = sum(phases)
    tracks = ca_tracks(3, 0, 700, seed=120, spread=1023.0, fs=fs)
    for track, channel in zip(tracks, (1, 4, 6)):
        track.channel = channel
    rng = np.random.default_rng(121)
    satellites = {t.channel: signal.Satellite(
        chips=sources.ca_chips(t.prn), code_phase=t.phase + 1023 * t.prn, doppler=t.doppler,
        bits=rng.integers(0, 2, 400), carrier_phase=rng.random(), cn0=48.0) for t in tracks}
    stream = signal.make_samples(total, fs, list(satellites.values()), seed=122)

    def config(track, start, stream_start):
        sat = satellites[track.channel]
        return program.ca_config(track.prn, fs, sat.doppler + track.freq_error,
                                 sat.position(stream_start / fs) + track.code_error, start, coh=1)

    memcode = (0x8000 + 512 * 3 + 4 * 5, 0x1234_5678)

    # Phase 1: three channels, then the reset in the block after their fourth cut, while that
    # cut's record, interval and update are on their way
    first = program.ca_setup(rate, tic_period=0) + [Op(1, "W", memcode[0], memcode[1])]
    for track in tracks:
        first += program.config_ops(2, track.channel, config(track, 700, 700)) + [program.start_op(2, track.channel)]
    first += [Op(5000, "R", REG["CH_ACTIVE0"])]
    cut = max(record.cut_sample for record in Engine(**PNR).run(stream[:phases[0]], first).records)
    phases[0] = (cut // size + 1) * size + 3
    resets = [phases[0], phases[0] + phases[1]]
    stream = stream[:sum(phases)]

    # Phase 2: reads of the reset values, then the channels again with only their start samples new
    begin = 600
    reads = Reads()
    second = [Op(1, "R", config_address(4, 0x34)), Op(2, "R", REG["ID"]), Op(2, "R", REG["SAMPLE_COUNT"]),
              Op(2, "R", REG["RATE"]), Op(2, "R", REG["CH_ACTIVE0"]), Op(2, "R", REG["TIC_COUNT"]),
              Op(2, "R", REG["BLOCK_COUNT"]), Op(2, "R", REG["ERR_CODE"]), Op(2, "R", REG["LOCK_CFG"]),
              Op(2, "R", program.PROFILE_BASE + 4), Op(2, "R", memcode[0]), Op(2, "R", config_address(1, 0x00)),
              reads.add(2, REG["STATUS"], 0), reads.add(2, REG["IRQ_STATUS"], 0),
              reads.add(2, REG["DATA_INFO"], 0), reads.add(2, status_address(4, CH_STATUS), 0, STATE_MASK),
              reads.add(2, status_address(4, CH_EVENTS), 0), reads.add(2, status_address(4, 0x20), 0, 1)]
    second += program.ca_setup(rate, tic_period=31)
    second = [replace(op, time=max(op.time, 3)) if op.time == 0 else op for op in second]
    for track in tracks:
        position = resets[0] + begin
        cfg = config(track, begin, position)
        second += [Op(4, "W", config_address(track.channel, offset), value) for offset, value in cfg.words()
                   if offset in (0x34, 0x38, 0x3C, 0x40, 0x44, 0x48)]
        second.append(program.start_op(4, track.channel))
    second += [program.stop_op(phases[1] - 6 * size, track.channel) for track in tracks]

    # Phase 3: reset with every channel stopped, a write as the first access, then a TIC
    third = [Op(1, "W", REG["IRQ_ENABLE"], 0x81), Op(2, "R", REG["IRQ_ENABLE"]), Op(2, "R", REG["SAMPLE_COUNT"]),
             Op(3, "W", REG["RATE"], rate), Op(3, "W", REG["TIC_PERIOD"], 3), Op(2000, "R", REG["TIC_COUNT"])]

    model = Engine(**PNR)
    results = []
    offset = 0
    for part, (count, part_ops) in enumerate(zip(phases, (first, second, third))):
        results.append(model.run(stream[offset:offset + count], part_ops))
        if part < 2:
            assert not model._active() or part == 0
            mark_before_reset(results[-1], count, size, rate)
            model.reset()
        offset += count
    assert all(code == 0 for result in results for _, code, _ in result.responses)
    assert len(results[1].runs) == 3 and len(results[2].tics) > 0 and results[0].records

    # Case files, with the times of the later phases moved onto the stream
    starts = [0] + resets
    stimulus = [f"BUILD {PNR['channels']} {PNR['lanes']}", f"RATE {rate}"]
    for start, part_ops in zip(starts, (first, second, third)):
        if start:
            stimulus.append(f"RESET {start}")
        for op in sorted(part_ops, key=lambda o: o.time):
            time = op.time + start
            if op.kind == "W":
                stimulus.append(f"W {time} 0x{op.addr:04X} 0x{op.data & 0xFFFF_FFFF:08X} 0x{op.strobe:X}")
            else:
                stimulus.append(f"R {time} 0x{op.addr:04X}")
    os.makedirs(folder, exist_ok=True)
    write_lines(folder, "samples.hex", [f"{int(value):X}" for value in stream])
    write_lines(folder, "stimulus.txt", stimulus)
    phase = dict(index=0, time=0)
    responses = []
    streams = []
    for part, (start, result) in enumerate(zip(starts, results)):
        phase["time"] = start
        lines = expected_lines(result, reads.tokens if part == 1 else None, phase)
        responses += [line for line in lines if line.startswith("RESP")]
        if part:
            streams.append(f"RESET {part}")
        streams += [line for line in lines if not line.startswith("RESP")]
    last = results[-1]
    irq = (1 << 0) * bool(last.tics) | (1 << 1) * bool(last.data_words)
    write_lines(folder, "expected.txt", responses + streams + [f"IRQ 0x{irq:02X} 0xFF"])
    return results


def write_top_race(folder):
    """Seven channels at 20.46 Msps with a TIC every millisecond, for the testbench's racing accesses
    (+race): configuration words of the running channels and of the unused channel 7, their status
    and measurement words, and memory-code and secondary-code words of unused slots."""
    fs = program.RATE_HZ[0]
    tracks = ca_tracks(7, 0, 2000, seed=130, spread=1023.0, fs=fs)
    memcode = (0x8000 + 512 * 2 + 4 * 3, 0x89AB_CDEF)
    setup = program.ca_setup(0, tic_period=31) + [Op(1, "W", memcode[0], memcode[1])]
    result = ca_case(folder, tracks, 0, PNR, int(0.004 * fs), seed=131, setup=setup)[0]
    runs = {run.channel: run for run in result.runs}
    assert sorted(runs) == list(range(7)) and all(run.end == result.blocks * 660 - 1 for run in runs.values())
    lines = []
    for channel, run in runs.items():
        words = dict(run.cfg.words())
        for offset in (0x00, 0x08, 0x20, 0x34, 0x48):
            lines.append(f"RACE 0x{config_address(channel, offset):04X} 0x{words[offset]:08X} 0xFFFFFFFF")
        lines.append(f"RACE 0x{status_address(channel, CH_STATUS):04X} 0x{2 | run.tag << 2:08X} 0x{STATE_MASK:08X}")
        lines += [f"RACE 0x{status_address(channel, offset):04X} 0x00000000 0x00000000" for offset in (0x08, 0x0C, 0x10)]
        lines += [f"RACE 0x{status_address(channel, offset):04X} 0x00000000 0x00000000" for offset in (0x20, 0x24, 0x34)]
    lines += [f"RACEW 0x{config_address(7, offset):04X}" for offset in (0x34, 0x38, 0x44, 0x48)]
    lines += [f"RACEW 0x{0x8000 + 512 * 15 + 4 * word:04X}" for word in (0, 64, 127)]
    lines += [f"RACEW 0x{0xA000 + 256 * 7 + 4 * word:04X}" for word in (0, 63)]
    lines.append(f"RACE 0x{memcode[0]:04X} 0x{memcode[1]:08X} 0xFFFFFFFF")
    with open(os.path.join(folder, "stimulus.txt"), "a") as handle:
        handle.writelines(line + "\n" for line in lines)
    return result


def short_code_config(prn, start, rate, chips_per_clock, **fields):
    """Channel on a 128-chip code, fast enough that its epoch lasts about one and a half blocks."""
    lanes = engine.LANES[rate]
    word = int(chips_per_clock / lanes * 2 ** 32)
    values = dict(source=0, code_len=128, bit_len=1, coh=1, near=8, far=16, pull_in=0, track=1, epoch_ms=1,
                  aid=0, carr_word=0, code_word_frac=word & 0xFFFF_FFFF, code_word_int=word >> 32,
                  start_chip=prn % 128, start_frac=0, start_sample=start)
    values.update(sources.ca_lfsr(prn))
    values.update(fields)
    return program.ChannelConfig(**values)


def write_top_fifo(folder):
    """Eight data channels on 128-chip codes with one bit an epoch fill the data FIFO with nobody
    popping it. Once every channel has stopped, the overflow count, the interrupt bits and the
    level are read, the 32 kept words are popped and read one by one, and a pop of the empty FIFO
    is refused."""
    rate = 2
    fs = program.RATE_HZ[rate]
    size = 66
    total = int(0.0105 * fs)
    stream = signal.make_samples(total, fs, [], seed=140)
    ops = program.ca_setup(rate, tic_period=0) + [Op(0, "W", REG["IRQ_ENABLE"], 0x42)]
    for channel in range(8):
        cfg = short_code_config(channel + 1, 500 + 7 * channel, rate, 2.4)
        ops += program.config_ops(2, channel, cfg) + [program.start_op(3, channel)]
    stop = total - 40 * size
    ops += [program.stop_op(stop, channel) for channel in range(8)]
    plan = Engine(**PNR).run(stream, ops)
    words = plan.data_words
    assert len(words) > 34 and max(word.cut_sample for word in words) < stop + size, len(words)

    # Reads once every word is in, no earlier than the bound on an item's time in flight
    settled = stop + 2 * size + math.ceil(engine.IN_FLIGHT_CYCLES / engine.CYCLES_PER_SAMPLE[rate])
    assert settled + 80 < total
    kept = words[:32]
    reads = Reads()
    ops += [reads.add(settled, REG["STATUS"], 32, 0x3F), Op(settled, "R", REG["DATA_OVERFLOW"]),
            reads.add(settled, REG["IRQ_STATUS"], 0x42, 0x42)]
    for index, word in enumerate(kept):
        time = settled + 1 + index
        ops += [Op(time, "R", REG["DATA_INFO"]), Op(time, "R", REG["DATA_EPOCH"]), Op(time, "R", REG["DATA_WORD"])]
        ops.append(Op(time, "W", REG["CTRL"], 1))
    empty = settled + 40
    ops += [Op(empty, "R", REG["DATA_INFO"]), reads.add(empty, REG["STATUS"], 0, 0x3F), Op(empty, "W", REG["CTRL"], 1),
            Op(empty + 1, "W", REG["IRQ_STATUS"], 0x40), reads.add(empty + 1, REG["IRQ_STATUS"], 0x02, 0x42)]

    result, refused = cases.write_case(folder, stream, ops, rate=rate, generator=GENERATOR, **PNR)
    assert [op.addr for op, _ in refused] == [REG["CTRL"]], refused

    # The model's FIFO against our own count of the kept and dropped words
    position = 0
    for op, _, value in result.responses:
        if op.kind == "R" and op.addr == REG["DATA_OVERFLOW"]:
            assert value == len(words) - 32, value
        if op.kind != "R" or op.addr not in (REG["DATA_INFO"], REG["DATA_EPOCH"], REG["DATA_WORD"]):
            continue
        word = kept[position // 3] if position < 96 else None
        field = (op.addr - REG["DATA_INFO"]) // 4
        expected = 0 if word is None else (word.channel | word.tag << 8 | 1 << 31, word.epoch, word.bits)[field]
        assert value == expected, (hex(op.addr), value, expected)
        position += 1
    write_lines(folder, "expected.txt", expected_lines(result, reads.tokens))
    return result


def loosen(line, kept=3):
    """The line with every field after the first kept ones (channel, tag, epoch) open."""
    tokens = line.split()
    return " ".join(tokens[:kept + 1] + ["x"] * (len(tokens) - kept - 1))


def write_top_overrun(folder):
    """Strobes in every other cycle for three blocks at 2.046 Msps, so that the visits of eight channels
    cannot keep up: the sample-buffer overrun stops every channel. Two of them start again once the
    overrun's work is out of flight, and their new runs are compared with the model."""
    rate = 2
    fs = program.RATE_HZ[rate]
    size = 66
    total = int(0.009 * fs)
    fast = (60 * size + 20, 3 * size)
    tracks = ca_tracks(8, 0, 700, seed=150, spread=1023.0, fs=fs)
    rng = np.random.default_rng(151)
    satellites = {t.channel: signal.Satellite(
        chips=sources.ca_chips(t.prn), code_phase=t.phase + 1023 * t.prn, doppler=t.doppler,
        bits=rng.integers(0, 2, 400), carrier_phase=rng.random(), cn0=45.0) for t in tracks}
    stream = signal.make_samples(total, fs, list(satellites.values()), seed=152)

    def config(track, start):
        sat = satellites[track.channel]
        return program.ca_config(track.prn, fs, sat.doppler + track.freq_error,
                                 sat.position(start / fs) + track.code_error, start, coh=1)

    ops = program.ca_setup(rate, tic_period=0)
    for track in tracks:
        ops += program.config_ops(2, track.channel, config(track, 700)) + [program.start_op(2, track.channel)]

    # The model stops the channels after the fast strobes, where the engine has already stopped them
    stopped = fast[0] + fast[1] + 10
    ops += [program.stop_op(stopped, track.channel) for track in tracks]
    settled = (stopped // size + 2) * size
    reads = Reads()
    ops += [Op(settled, "R", REG["CH_ACTIVE0"]), reads.add(settled, REG["IRQ_STATUS"], 0x80, 0x80)]
    ops += [reads.add(settled, status_address(track.channel, CH_EVENTS), 0x80, 0x80) for track in tracks]
    again = settled + math.ceil(engine.IN_FLIGHT_CYCLES / engine.CYCLES_PER_SAMPLE[rate]) + size
    for track in tracks[2:4]:
        ops += program.config_ops(again, track.channel, config(track, again + 300))
        ops.append(program.start_op(again, track.channel))

    result, refused = cases.write_case(folder, stream, ops, rate=rate, generator=GENERATOR, **PNR)
    assert not refused, refused
    assert not [event for event in result.events if event[1] not in ("STOPPED",)], result.events

    # Work from two blocks before the overrun to the model's stop is open: it may be missing, or
    # made from overwritten samples
    lines = expected_lines(result, reads.tokens)
    first_open = fast[0] - 2 * size
    in_flight = math.ceil(engine.IN_FLIGHT_CYCLES / engine.CYCLES_PER_SAMPLE[rate])
    items = {id(item): item for item in result.records + result.intervals + result.updates + result.data_words}
    open_lines = set()
    for item in items.values():
        if item.cut_sample >= first_open and item.cut_sample <= stopped + in_flight and item.tag == 1:
            open_lines.add(item.line())
    lines = [loosen(line) + " uncertain" if line.split(" uncertain")[0] in open_lines else line for line in lines]
    lines.append("IRQ 0x80 0xFF")
    write_lines(folder, "expected.txt", lines)
    with open(os.path.join(folder, "stimulus.txt"), "a") as handle:
        handle.write(f"FAST {fast[0]} {fast[1]}\n")
    return result


def write_top_overload(folder):
    """64 pilot channels on 128-chip codes at 2.046 Msps cut about every one and a half blocks, which
    is far more work than the loops can do: records are dropped as record overruns and updates come
    late as loop overruns. The loop gains are zero and lock detection is off, so a late update
    changes nothing and every record, interval and update that does come must equal the model."""
    rate = 2
    fs = program.RATE_HZ[rate]
    size = 66
    total = int(0.0012 * fs)
    stream = signal.make_samples(total, fs, [], seed=160)
    ops = [Op(0, "W", REG["RATE"], rate), Op(0, "W", REG["LOCK_THRESH"], 0x7FFF),
           Op(0, "W", REG["LOCK_CFG"], 0), Op(0, "W", REG["EVENT_MASK"], 0x60)]
    for channel in range(64):
        cfg = short_code_config(1 + channel % 32, 300 + 2 * channel, rate, 2.4, pilot=1, bit_len=1)
        ops += program.config_ops(1 + channel // 8, channel, cfg) + [program.start_op(10, channel)]
    stop = total - 4 * size
    ops += [program.stop_op(stop, channel) for channel in range(64)]
    ops += [Op(stop, "R", status_address(channel, 0x10)) for channel in (0, 31, 63)]
    result, refused = cases.write_case(folder, stream, ops, rate=rate, generator=GENERATOR, **PRODUCT)
    assert not refused, refused
    assert {update.carr_word for update in result.updates} == {0}
    for item in result.records + result.intervals + result.updates:
        result.uncertain.add(id(item))
    write_lines(folder, "expected.txt", expected_lines(result) + ["IRQ 0x30 0x30", "NOEVENTS"])
    return result


def write_top_traffic(folder, seed):
    """Random firmware traffic on eight channels at 4.092 Msps: starts ahead, mid-block and in the
    past, stops of armed and running channels, quick restarts, configuration writes to stopped and
    active channels, code-slot writes, refused commands and global writes, and reads of
    configuration, state and global registers. The model is the scoreboard for every response."""
    rate = 1
    fs = program.RATE_HZ[rate]
    size = 132
    total = int(0.02 * fs)
    rng = np.random.default_rng(seed)
    prns = [int(prn) for prn in rng.choice(np.arange(1, 33), 8, replace=False)]
    satellites = [signal.Satellite(chips=sources.ca_chips(prn), code_phase=float(rng.uniform(0, 1023)) + 1023 * prn,
                                   doppler=float(rng.uniform(-4000, 4000)), bits=rng.integers(0, 2, 400),
                                   carrier_phase=rng.random(), cn0=float(rng.uniform(42, 52)))
                  for prn in prns]
    stream = signal.make_samples(total, fs, satellites, seed=seed + 1)
    ops = program.ca_setup(rate, tic_period=31)
    reads = Reads()
    in_flight = math.ceil(engine.IN_FLIGHT_CYCLES / engine.CYCLES_PER_SAMPLE[rate])

    # Our own view of the channel states, enough to choose the next action; the model decides
    state = ["stopped"] * 8
    starts = [[] for _ in range(8)]
    stop_boundary = [None] * 8
    written = {}
    time = 200
    while time < total - 6 * size:
        time += int(rng.integers(20, 800))
        position = time % size
        if position < 3 or position > size - 3:
            continue
        boundary = (time // size) * size - 1
        for channel in range(8):
            if state[channel] == "stopping" and boundary >= stop_boundary[channel]:
                state[channel] = "stopped"
            if state[channel] == "armed" and boundary >= starts[channel][-1][1]:
                state[channel] = "running" if starts[channel][-1][1] >= starts[channel][-1][0] else "stopped"
        channel = int(rng.integers(0, 8))
        action = rng.choice(["start", "stop", "config", "code", "read", "refuse"], p=[0.3, 0.07, 0.2, 0.13, 0.2, 0.1])
        if action == "start" and state[channel] == "stopped":
            recent = [when for when, _ in starts[channel] if when > time - in_flight]
            if len(recent) >= 2:
                continue
            source = int(rng.integers(0, 8))
            sat = satellites[source]
            kind = rng.choice(["ahead", "past"], p=[0.85, 0.15])
            start = time + int(rng.integers(600, 1500)) if kind == "ahead" else time - int(rng.integers(200, 5000))
            start = max(start, 0)
            cfg = program.ca_config(prns[source], fs, sat.doppler + float(rng.uniform(-60, 60)),
                                    sat.position(start / fs) + float(rng.uniform(-0.3, 0.3)), start, coh=1,
                                    bit_count=4, bit_margin=2)
            ops += program.config_ops(time, channel, cfg) + [program.start_op(time, channel)]
            written.update({config_address(channel, offset): value for offset, value in cfg.words()})
            state[channel] = "armed"
            starts[channel].append((time, start if kind == "ahead" else -1))
            if kind == "past":
                starts[channel][-1] = (time, (time // size + 1) * size - 1)
                state[channel] = "late"
        elif action == "stop":
            ops.append(program.stop_op(time, channel))
            if state[channel] == "running":
                state[channel] = "stopping"
                stop_boundary[channel] = (time // size + 1) * size - 1
            elif state[channel] == "armed":
                state[channel] = "stopped"
        elif action == "config":
            offset = int(rng.choice(list(config.CHANNEL_FIELDS)))
            value = int(rng.integers(0, 2 ** 32))
            ops.append(Op(time, "W", config_address(channel, offset), value))
            ops.append(Op(time, "R", config_address(channel, offset)))
        elif action == "code":
            slot = int(rng.integers(0, 16))
            address = 0x8000 + 512 * slot + 4 * int(rng.integers(0, 128))
            ops += [Op(time, "W", address, int(rng.integers(0, 2 ** 32))), Op(time, "R", address)]
        elif action == "read":
            ops += [Op(time, "R", REG["CH_ACTIVE0"]), Op(time, "R", REG["SAMPLE_COUNT"]),
                    Op(time, "R", REG["BLOCK_COUNT"]), Op(time, "R", config_address(channel, 0x34))]
        elif action == "refuse":
            ops += [Op(time, "W", REG["CH_CMD"], 3 << 8 | channel), Op(time, "W", REG["CH_CMD"], 1 << 8 | 8),
                    Op(time, "W", REG["RATE"], 2), Op(time, "W", 0x0FF0, 0), Op(time, "W", REG["TIC_COUNT"], 1),
                    Op(time, "R", 0x2000 + 128 * 8)]
        for late in range(8):
            if state[late] == "late":
                state[late] = "stopped"

    result, refused = cases.write_case(folder, stream, ops, rate=rate, generator=GENERATOR, **PNR)
    names = {name for _, name, _ in result.events}
    assert {"START_LATE", "STOPPED"} <= names, names
    assert len(result.runs) >= 8 and refused, (len(result.runs), len(refused))
    write_lines(folder, "expected.txt", expected_lines(result, reads.tokens))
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
    "trk_top_control": write_top_control,
    "trk_top_stop_release": write_top_stop_release,
    "trk_top_restart": write_top_restart,
    "trk_top_tic": write_top_tic,
    "trk_top_reset": write_top_reset,
    "trk_top_race": write_top_race,
    "trk_top_fifo": write_top_fifo,
    "trk_top_overrun": write_top_overrun,
    "trk_top_overload": write_top_overload,
    "trk_top_traffic_1": lambda folder: write_top_traffic(folder, 171),
    "trk_top_traffic_2": lambda folder: write_top_traffic(folder, 172),
}

# Long cases are written into the test's build folder when the test runs, to keep megabytes of
# samples out of the repository
RUN_TIME = {"trk_top_ca_lock", "trk_top_ca_coherent", "trk_top_doppler", "trk_top_update_offsets", "trk_top_restart"}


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
