#!/usr/bin/env python3
"""Writes the tracking engine's cases for the signals other than GPS L1 C/A from the model."""

import argparse
import math
import os
import sys
from dataclasses import dataclass, field, replace

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from gen_trk_cases import PNR, PRODUCT  # noqa: E402
from mrj_trk_model import cases, corr, program, signal, sources  # noqa: E402
from mrj_trk_model.config import ChannelConfig  # noqa: E402
from mrj_trk_model.engine import MEMCODE_BASE, REG, SECCODE_BASE, Op  # noqa: E402

GENERATOR = "dv/trk_model/gen_trk_signal_cases.py"
CASES = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases")
RATE_HZ = program.RATE_HZ
TWO32 = 1 << 32

# BeiDou B1I from the BDS open service ICD: G1 = 1 + x + x^7 + x^8 + x^9 + x^10 + x^11, G2 = 1 + x + x^2 +
# x^3 + x^4 + x^5 + x^8 + x^9 + x^11, both loaded with 01010101010, G1 from stage 11 and G2 from the two
# stages of the PRN's phase assignment, 2,047 chips cut to 2,046 by the short-cycle reload
B1I_CHIP_RATE = 2.046e6
B1I_CARRIER = 1561.098e6
B1I_LENGTH = 2046
B1I_G2_STAGES = {1: (1, 3), 2: (1, 4)}
NH20 = "00000100110101001110"

# GLONASS L1OF: 1 + x^5 + x^9 from stage 7, all ones, 511 chips at 0.511 Mcps, FDMA channels 0.5625 MHz
# apart around 1,602 MHz
GLONASS_CHIP_RATE = 0.511e6
GLONASS_LENGTH = 511
GLONASS_CENTRE = 1602e6
GLONASS_SPACING = 0.5625e6

# Weil codes of the acquisition cases: L1C pilot PRN 1 (IS-GPS-800) and B1C data PRN 1 (BDS B1C ICD)
L1C_PRIME, WEIL_LENGTH, L1C_PILOT_PRN1 = 10223, 10230, (5111, 412)
B1C_PRIME, B1C_DATA_PRN1 = 10243, (2678, 699)

# Galileo E1C secondary code CS25_1 (Galileo OS SIS ICD)
CS25 = "0011100000001010110110010"
E1_LENGTH = 4092
CHIP_RATE = 1.023e6
SECONDARY_LONG = 1800


def stage_mask(stages):
    return sum(1 << (stage - 1) for stage in stages)


def b1i_lfsr(prn):
    return dict(lfsr_a_taps=stage_mask((1, 7, 8, 9, 10, 11)), lfsr_a_init=0x2AA,
                lfsr_a_out=stage_mask((11,)), lfsr_a_short=B1I_LENGTH,
                lfsr_b_taps=stage_mask((1, 2, 3, 4, 5, 8, 9, 11)), lfsr_b_init=0x2AA,
                lfsr_b_out=stage_mask(B1I_G2_STAGES[prn]), lfsr_b_short=B1I_LENGTH)


GLONASS_LFSR = dict(lfsr_a_taps=stage_mask((5, 9)), lfsr_a_init=0x1FF, lfsr_a_out=stage_mask((7,)),
                    lfsr_a_short=0, lfsr_b_taps=0, lfsr_b_init=0, lfsr_b_out=0, lfsr_b_short=0)


def bits_of(text):
    return np.array([int(c) for c in text], dtype=np.uint8)


def lfsr_code(length, **fields):
    return sources.channel_chips(ChannelConfig(source=0, code_len=length, **fields), None, None)


def weil_code(prime, length, index, position, truncate):
    cfg = ChannelConfig(source=1, code_len=length, weil_index=index, weil_pos=position, truncate=truncate)
    return sources.channel_chips(cfg, None, [prime, prime])


def overlay_code(init):
    """1,800 chips of an 11-stage m-sequence (1 + x^2 + x^11), standing in for an L1C overlay code."""
    return lfsr_code(SECONDARY_LONG, lfsr_a_taps=stage_mask((2, 11)), lfsr_a_init=init,
                     lfsr_a_out=stage_mask((11,)))


def b1c_secondary(index, position):
    """1,800 chips of a truncated Weil code of the prime 3,607, built as the B1C pilot's secondary codes
    are, with an index and start of our choice."""
    return weil_code(3607, SECONDARY_LONG, index, position, 1)


def memory_code(seed):
    return np.random.default_rng(seed).integers(0, 2, E1_LENGTH).astype(np.uint8)


@dataclass
class Kind:
    """What a channel needs to know about a signal: code, rates, carrier and component."""
    name: str
    chips: np.ndarray
    fields: dict
    chip_rate: float = CHIP_RATE
    carrier_hz: float = signal.L1_HZ
    boc: bool = False
    secondary: np.ndarray = None
    pilot: bool = False
    epoch_ms: int = 1


def b1i_kind(prn, nh20=False):
    fields = dict(source=0, code_len=B1I_LENGTH, **b1i_lfsr(prn))
    return Kind("B1I", lfsr_code(B1I_LENGTH, **b1i_lfsr(prn)), fields, B1I_CHIP_RATE, B1I_CARRIER,
                secondary=bits_of(NH20) if nh20 else None)


def ca_kind(prn):
    return Kind("C/A", sources.ca_chips(prn), dict(source=0, code_len=1023, **sources.ca_lfsr(prn)))


def glonass_kind(channel_number):
    return Kind("L1OF", lfsr_code(GLONASS_LENGTH, **GLONASS_LFSR),
                dict(source=0, code_len=GLONASS_LENGTH, **GLONASS_LFSR), GLONASS_CHIP_RATE,
                GLONASS_CENTRE + channel_number * GLONASS_SPACING)


def memory_kind(name, seed, slot, secondary=None, pilot=False):
    return Kind(name, memory_code(seed), dict(source=2, code_len=E1_LENGTH, mem_slot=slot), boc=True,
                secondary=secondary, pilot=pilot, epoch_ms=4)


def l1c_kind(table, secondary):
    index, position = L1C_PILOT_PRN1
    return Kind("L1C", weil_code(L1C_PRIME, WEIL_LENGTH, index, position, 0),
                dict(source=1, code_len=WEIL_LENGTH, table=table, weil_index=index, weil_pos=position, truncate=0),
                boc=True, secondary=secondary, pilot=True, epoch_ms=10)


def b1c_kind(table, secondary=None, pilot=False):
    index, position = B1C_DATA_PRN1
    return Kind("B1C", weil_code(B1C_PRIME, WEIL_LENGTH, index, position, 1),
                dict(source=1, code_len=WEIL_LENGTH, table=table, weil_index=index, weil_pos=position, truncate=1),
                carrier_hz=1575.42e6, boc=True, secondary=secondary, pilot=pilot, epoch_ms=10)


@dataclass
class Track:
    """A channel on a satellite, with the acquisition's errors at its start sample."""
    channel: int
    kind: Kind
    satellite: signal.Satellite
    start: int
    freq_error: float = 0.0
    code_error: float = 0.0
    fields: dict = field(default_factory=dict)


def satellite(kind, periods, phase, doppler, fs, start, carrier_error=0.05, offset=0.0, bits=None, bit_periods=20,
              cn0=48.0):
    """Satellite whose carrier phase at the start sample is carrier_error cycles, so that signs are right
    from the first record when the frequency error is small."""
    sat = signal.Satellite(chips=kind.chips, chip_rate=kind.chip_rate, code_phase=phase + kind.chips.size * periods,
                           doppler=doppler, bits=bits, bit_periods=bit_periods, secondary=kind.secondary,
                           boc=kind.boc, cn0=cn0, carrier_hz=kind.carrier_hz, offset_hz=offset)
    t = start / fs
    sat.carrier_phase = (carrier_error - (offset + doppler) * t) % 1.0
    return sat


def channel_config(track, fs, sec_slot=0):
    kind = track.kind
    sat = track.satellite
    length = kind.chips.size
    doppler = sat.doppler + track.freq_error
    word = program.code_word(kind.chip_rate * (1.0 + doppler / kind.carrier_hz), fs)
    position = sat.position(track.start / fs) + track.code_error
    phase = int(round((position % length) * 2.0 ** 32)) % (length << 32)
    values = dict(kind.fields)
    values.update(
        boc=int(kind.boc), pilot=int(kind.pilot), sec_slot=sec_slot,
        sec_len=0 if kind.secondary is None else kind.secondary.size, bit_len=1, coh=1, near=8, far=16,
        epoch_ms=kind.epoch_ms, aid=round(kind.chip_rate / kind.carrier_hz * 2.0 ** 32),
        carr_word=program.carrier_word(sat.offset_hz + doppler, fs), code_word_frac=word & 0xFFFF_FFFF,
        code_word_int=word >> 32, start_chip=phase >> 32, start_frac=phase & 0xFFFF_FFFF, start_sample=track.start)
    values.update(track.fields)
    return ChannelConfig(**values)


def code_writes(time, memory=(), secondary=()):
    """Memory-code and secondary-code slot writes, each given as (slot, chips)."""
    ops = []
    for slot, chips in memory:
        ops += [Op(time, "W", MEMCODE_BASE + 512 * slot + 4 * i, word)
                for i, word in enumerate(sources.chips_to_words(chips, 128))]
    for slot, chips in secondary:
        ops += [Op(time, "W", SECCODE_BASE + 256 * slot + 4 * i, word)
                for i, word in enumerate(sources.chips_to_words(chips, 64))]
    return ops


def setup(rate, profiles, tic_period=31, pl_shift=3, lock=0.65, loss=None, loss_count=0, cn0_log2=4):
    """Rate, TIC, lock settings and the profiles, all at time 0."""
    ops = [Op(0, "W", REG["RATE"], rate), Op(0, "W", REG["TIC_PERIOD"], tic_period)]
    loss_value = -32768 if loss is None else math.floor(loss * 2 ** 15)
    ops += program.lock_ops(0, pl_shift=pl_shift, cn0_log2=cn0_log2, loss_count=loss_count,
                            lock=math.floor(lock * 2 ** 15), loss=loss_value, cn0_thresh=0)
    for index, profile in enumerate(profiles):
        ops += program.profile_ops(0, index, profile)
    return ops


def run_case(folder, rate, build, tracks, samples, ops, seed, config_time=2):
    """Samples of every track's satellite, the channels' writes and starts, and the model's result."""
    fs = RATE_HZ[rate]
    stream = signal.make_samples(samples, fs, [track.satellite for track in tracks], seed=seed)
    ops = list(ops)
    for index, track in enumerate(tracks):
        cfg = channel_config(track, fs, track.fields.get("sec_slot", 0))
        time = config_time + index // 8
        ops += program.config_ops(time, track.channel, cfg) + [program.start_op(time, track.channel)]
    result, refused = cases.write_case(folder, stream, ops, rate=rate, generator=GENERATOR, **build)
    assert not refused, [(hex(op.addr), code) for op, code in refused]
    return result


# Checks of a case against the signal that made it

def run_of(result, channel):
    runs = [run for run in result.runs if run.channel == channel]
    assert len(runs) == 1, (channel, len(runs))
    return runs[0]


def replay(result, channel):
    """Replica phase of a run, epoch by epoch from the updates, as (first sample, epoch, X, word) tuples.
    Every cut is checked against the model's records."""
    run = run_of(result, channel)
    cfg = run.cfg
    length = cfg.code_len
    updates = {update.target: update for update in result.updates if update.channel == channel}
    cuts = {record.epoch: record.cut_sample for record in result.records if record.channel == channel}
    phase = (cfg.start_chip << 32) + cfg.start_frac
    word = cfg.code_word
    first = run.start
    epoch = 0
    epochs = []
    while first <= run.end:
        epochs.append((first, epoch, phase, word))
        count = corr.epoch_length(phase, word, length)
        if epoch in cuts:
            assert cuts[epoch] == first + count, (channel, epoch)
        end = phase + count * word - (length << 32)
        update = updates.get(epoch + 1)
        step = 0
        if update is not None:
            word, step = update.code_word, update.step
        phase = end + step * (1 << 31)
        first += count
        epoch += 1
    return epochs, run


def window_advances(result, channel, lanes, fs):
    """Chips that the prompt of lane 0 moves from one clock to the next, and the first time in ms after
    the start at which it moves more (or less) than the nominal whole number of chips."""
    epochs, run = replay(result, channel)
    length = run.cfg.code_len
    positions = []
    for index, (first, epoch, phase, word) in enumerate(epochs):
        last = epochs[index + 1][0] if index + 1 < len(epochs) else run.end + 1
        offset = (-first) % lanes
        count = max(0, (last - first - offset + lanes - 1) // lanes)
        k = offset + lanes * np.arange(count, dtype=np.int64)
        positions.append(((first + k), (epoch * length << 32) + phase + k * word))
    samples = np.concatenate([p[0] for p in positions])
    chips = np.concatenate([p[1] for p in positions]) >> 32
    moves = np.diff(chips)
    nominal = round(run.cfg.code_word * lanes / TWO32)

    def first_time(mask):
        hits = np.nonzero(mask)[0]
        return None if hits.size == 0 else (samples[hits[0] + 1] - run.start) / fs * 1e3

    return dict(extra=int(np.sum(moves > nominal)), short=int(np.sum(moves < nominal)),
                first_extra=first_time(moves > nominal), first_short=first_time(moves < nominal),
                most=int(moves.max()), least=int(moves.min()))


def sweep_ms(kind, doppler):
    """Time in which the code Doppler moves the chip fraction of a clock once through a whole chip."""
    return 1e3 * kind.carrier_hz / (kind.chip_rate * abs(doppler))


def code_error(result, channel, sat, start, fs, tic):
    """Replica minus signal code phase in chips at a TIC, from the measurement entry."""
    count, first, table = tic
    entry = table[channel]
    length = sat.chips.size
    origin = math.floor(sat.position(start / fs) / length)
    replica = entry.epoch * length + ((entry.chip << 32) + entry.frac) / TWO32
    return replica - (sat.position(first / fs) - origin * length)


def check_secondary_sync(result, track, fs):
    """SEC_SYNC at the signal's true secondary phase; returns the epoch of the first aligned record."""
    run = run_of(result, track.channel)
    assert run.sync.sec_sync, (track.channel, track.kind.name)
    size = track.kind.secondary.size
    origin = math.floor(track.satellite.position(track.start / fs) / track.kind.chips.size)
    assert run.sync.pos0 == (origin + run.sync.epoch0) % size, (track.channel, run.sync.pos0)
    return run.sync.epoch0


def check_words(result, track, fs, bits, bit_periods):
    """Every data word equals the transmitted bits, in one polarity for the whole run."""
    words = result.channel_words(track.channel)
    assert words, track.channel
    origin = math.floor(track.satellite.position(track.start / fs) / track.kind.chips.size)
    polarities = set()
    for word in words:
        got = [(word.bits >> j) & 1 for j in range(32)]
        last = (origin + word.epoch) // bit_periods
        sent = [int(bits[(last - 31 + j) % bits.size]) for j in range(32)]
        polarities.add(0 if got == sent else 1 if got == [1 - b for b in sent] else None)
    assert polarities in ({0}, {1}), (track.channel, polarities)
    return len(words)


def say(*values):
    print(*values, file=sys.stderr)


# T2: the chip window at the Doppler limits

def doppler_case(folder, kinds, seconds, seed, profiles, extra_ops=(), config_time=2):
    """Each kind at plus and minus 42 kHz with code Doppler, on its own channel."""
    rate = 0
    fs = RATE_HZ[rate]
    lanes = 20
    tracks = []
    rng = np.random.default_rng(seed)
    start = 4000
    for index, kind in enumerate(kinds):
        for sign in (1, -1):
            doppler = sign * 42_000.0
            phase = float(rng.uniform(0, kind.chips.size))
            sat = satellite(kind, int(rng.integers(1, 50)), phase, doppler, fs, start,
                            bits=rng.integers(0, 2, 200) if not kind.pilot else None,
                            bit_periods=1 if kind.epoch_ms > 1 else 20)
            fields = dict(pull_in=2 * (index % 2), track=2 * (index % 2) + 1)
            if kind.secondary is not None:
                fields["sec_slot"] = 0
            if kind.boc:
                fields.update(near=4, far=8)
            if not kind.pilot and kind.epoch_ms == 1:
                fields.update(bit_len=20, bit_count=8, bit_margin=4)
            tracks.append(Track(len(tracks), kind, sat, start, freq_error=sign * 20.0, code_error=0.05,
                                fields=fields))
    ops = setup(rate, profiles) + list(extra_ops)
    result = run_case(folder, rate, PNR, tracks, int(seconds * fs), ops, seed + 1, config_time=config_time)
    for track in tracks:
        doppler = track.satellite.doppler
        moves = window_advances(result, track.channel, lanes, fs)
        sweep = sweep_ms(track.kind, doppler)
        key = "first_extra" if doppler > 0 else "first_short"
        say(f"{track.kind.name} {doppler:+.0f} Hz: {moves}, sweep {sweep:.1f} ms")
        assert moves[key] is not None, (track.kind.name, doppler, moves)

        # Records after the first extra or short step, and a run longer than a whole sweep
        records = result.channel_records(track.channel)
        assert (records[-1].cut_sample - track.start) / fs * 1e3 > moves[key], track.channel
        assert seconds * 1e3 - track.start / fs * 1e3 > sweep, (track.kind.name, sweep)
        final = code_error(result, track.channel, track.satellite, track.start, fs, result.tics[-1])
        assert abs(final) < 0.3, (track.kind.name, doppler, final)
    return result


def one_ms_profiles(fs, near=8, boc=False):
    pull_in = program.tuned_profile(fs, 1, near, pll_hz=20.0, rate=0.2, fll_hz=10.0, dll_hz=8.0, boc=boc)
    track = program.tuned_profile(fs, 1, near, pll_hz=20.0, rate=0.2, dll_hz=1.0, boc=boc)
    return [pull_in, track]


def long_profiles(fs, epoch_ms, near=4, boc=True):
    pull_in = program.tuned_profile(fs, epoch_ms, near, pll_hz=15.0, rate=0.2, fll_hz=8.0, dll_hz=12.0, boc=boc)
    track = program.tuned_profile(fs, epoch_ms, near, pll_hz=15.0, rate=0.2, dll_hz=1.0, boc=boc)
    return [pull_in, track]


def write_doppler_b1i(folder):
    """B1I and C/A at plus and minus 42 kHz. B1I runs at 2 chips a clock, so its window takes 3 chips
    in a clock every 18 ms at +42 kHz and 1 chip at -42 kHz."""
    fs = RATE_HZ[0]
    return doppler_case(folder, [b1i_kind(1), ca_kind(9)], 0.045, 200,
                        one_ms_profiles(fs) + one_ms_profiles(fs))


def write_doppler_e1c(folder):
    """E1C at plus and minus 42 kHz: a memory code with BOC and CS25, one chip a clock."""
    fs = RATE_HZ[0]
    kind = memory_kind("E1C", 210, 0, bits_of(CS25), pilot=True)
    ops = code_writes(1, [(0, kind.chips)], [(0, kind.secondary)])
    return doppler_case(folder, [kind], 0.045, 210, long_profiles(fs, 4), extra_ops=ops)


def write_doppler_b1c(folder):
    """B1C data at plus and minus 42 kHz: a truncated Weil code with BOC, one chip a clock."""
    fs = RATE_HZ[0]
    ops = [Op(0, "W", REG["TABLE_BUILD"], B1C_PRIME)]
    return doppler_case(folder, [b1c_kind(0)], 0.05, 220, long_profiles(fs, 10), extra_ops=ops, config_time=2000)


# Closed loop on each signal: sync, data words and the four-quadrant loop after secondary sync

def closed_case(folder, rate, tracks, seconds, ops, seed, config_time=2):
    fs = RATE_HZ[rate]
    result = run_case(folder, rate, PNR, tracks, int(seconds * fs), ops, seed, config_time=config_time)
    for track in tracks:
        names = [name for _, name, _ in result.channel_events(track.channel)]
        say(f"{track.kind.name} channel {track.channel}: events {names}, "
            f"{len(result.channel_records(track.channel))} records, {len(result.channel_words(track.channel))} words")
        assert "PHASE_LOCK" in names and "LOSS_OF_LOCK" not in names, names
        final = code_error(result, track.channel, track.satellite, track.start, fs, result.tics[-1])
        assert abs(final) < 0.3, (track.kind.name, final)
    return result


def meander(bits):
    """Half-bits of GLONASS data: each 20 ms bit is sent as the bit and then its inverse."""
    return np.stack([bits, 1 - bits], axis=1).reshape(-1)


def write_glonass(folder):
    """GLONASS L1OF on FDMA channel +5 (2.8125 MHz from the centre at 20.46 Msps), 10 ms meander bit sync
    and data words of half-bits."""
    rate = 0
    fs = RATE_HZ[rate]
    rng = np.random.default_rng(300)
    kind = glonass_kind(5)
    halves = meander(rng.integers(0, 2, 40))
    start = 2000
    sat = satellite(kind, 7, 123.4, 1830.0, fs, start, offset=5 * GLONASS_SPACING, bits=halves, bit_periods=10)
    track = Track(2, kind, sat, start, freq_error=25.0, code_error=0.2,
                  fields=dict(bit_len=10, bit_count=3, bit_margin=2, coh=5))
    result = closed_case(folder, rate, [track], 0.40, setup(rate, one_ms_profiles(fs)), 301)
    assert "BIT_SYNC" in [name for _, name, _ in result.channel_events(2)]
    run = run_of(result, 2)
    origin = math.floor(sat.position(start / fs) / GLONASS_LENGTH)
    assert (run.sync.epoch0 - run.sync.pos0 + origin) % 10 == 0
    check_words(result, track, fs, halves, 10)
    return result


def write_b1i_nh20(folder):
    """B1I data with NH20: secondary sync gives the bit boundaries, a data bit every 20 ms."""
    rate = 1
    fs = RATE_HZ[rate]
    rng = np.random.default_rng(310)
    kind = b1i_kind(2, nh20=True)
    bits = rng.integers(0, 2, 60)
    start = 3000
    sat = satellite(kind, 11, 1500.6, -900.0, fs, start, bits=bits, bit_periods=20)

    # Equal bits around the start, so that the first sign windows hold no data transition
    first_bit = math.floor(sat.position(start / fs) / B1I_LENGTH) // 20
    bits[first_bit:first_bit + 4] = bits[first_bit]
    track = Track(1, kind, sat, start, freq_error=3.0, code_error=-0.2,
                  fields=dict(sec_slot=0, sec_errors=1, coh=5))
    ops = setup(rate, one_ms_profiles(fs)) + code_writes(1, secondary=[(0, kind.secondary)])
    result = closed_case(folder, rate, [track], 0.72, ops, 311)
    check_secondary_sync(result, track, fs)
    check_words(result, track, fs, bits, 20)
    return result


def write_e1b(folder):
    """E1B data: a memory code with BOC and a symbol every 4 ms epoch."""
    rate = 1
    fs = RATE_HZ[rate]
    rng = np.random.default_rng(320)
    kind = memory_kind("E1B", 321, 2)
    symbols = rng.integers(0, 2, 60)
    start = 3000
    sat = satellite(kind, 5, 2222.2, 2400.0, fs, start, bits=symbols, bit_periods=1)
    track = Track(3, kind, sat, start, freq_error=10.0, code_error=0.1, fields=dict(near=4, far=8))
    ops = setup(rate, long_profiles(fs, 4)) + code_writes(1, memory=[(2, kind.chips)])
    result = closed_case(folder, rate, [track], 0.15, ops, 322)
    check_words(result, track, fs, symbols, 1)
    return result


def write_e1c(folder):
    """E1C pilot: a memory code with BOC and CS25, secondary sync and 20 ms four-quadrant intervals."""
    rate = 1
    fs = RATE_HZ[rate]
    kind = memory_kind("E1C", 331, 3, bits_of(CS25), pilot=True)
    start = 3000
    sat = satellite(kind, 9, 917.3, -1600.0, fs, start)
    track = Track(4, kind, sat, start, freq_error=-10.0, code_error=0.1,
                  fields=dict(near=4, far=8, sec_slot=1, sec_errors=2, coh=5))
    ops = setup(rate, long_profiles(fs, 4)) + code_writes(1, [(3, kind.chips)], [(1, kind.secondary)])
    result = closed_case(folder, rate, [track], 0.17, ops, 332)
    epoch0 = check_secondary_sync(result, track, fs)
    assert any(i.four_quadrant and i.epochs == 5 for i in result.intervals if i.last_epoch > epoch0)
    return result


def weil_pilot_case(folder, kind, table, prime, channel, seed, sec_slot):
    rate = 1
    fs = RATE_HZ[rate]
    start = 3000
    sat = satellite(kind, 21, 4321.7, 1250.0, fs, start)
    track = Track(channel, kind, sat, start, freq_error=5.0, code_error=0.05,
                  fields=dict(near=4, far=8, sec_slot=sec_slot, sec_errors=1, coh=2))
    ops = setup(rate, long_profiles(fs, 10)) + [Op(0, "W", REG["TABLE_BUILD"], table << 16 | prime)]
    ops += code_writes(1, secondary=[(sec_slot, kind.secondary)])
    result = closed_case(folder, rate, [track], 0.40, ops, seed, config_time=400)
    epoch0 = check_secondary_sync(result, track, fs)
    assert any(i.four_quadrant and i.epochs == 2 for i in result.intervals if i.last_epoch > epoch0)
    return result


def write_l1c(folder):
    """L1C pilot: Weil code with insertion from table 1 and an 1,800-chip overlay code."""
    return weil_pilot_case(folder, l1c_kind(1, overlay_code(0x5A5)), 1, L1C_PRIME, 5, 340, 2)


def write_b1c(folder):
    """B1C pilot: truncated Weil code from table 0 and an 1,800-chip secondary code."""
    return weil_pilot_case(folder, b1c_kind(0, b1c_secondary(269, 1889), pilot=True), 0, B1C_PRIME, 6, 350, 3)


# T4: bump jumping from the side peak, with the stepped cut in the first or the last clock of a visit

def step_cut(result, channel):
    """Target epoch of the channel's first step, its sign and the sample that starts the stepped epoch."""
    steps = [update for update in result.updates if update.channel == channel and update.step]
    assert steps, channel
    target = steps[0].target
    cuts = {record.epoch: record.cut_sample for record in result.records if record.channel == channel}
    return target, steps[0].step, cuts[target - 1]


def bump_case(folder, kinds, rate, seconds, seed, ops, window, count, coh=1, sec_errors=2, later=None):
    """Channels 0, 1, 4 and 5 start half a chip late (step +1), the others half a chip early (step -1).
    The stepped epoch starts at the second sample of a visit on channels 0 and 2, at its third-to-last
    sample on 1 and 3, at its first sample on 4 and 6 and at its last sample on 5 and 7. Each satellite's
    code phase is moved until the model puts the stepped cut there. Channels 4 to 7 take the fields of
    later instead where it is given."""
    fs = RATE_HZ[rate]
    lanes = {0: 20, 1: 4, 2: 2}[rate]
    size = 33 * lanes
    start = 3000
    wanted = [1, size - 3, 1, size - 3, 0, size - 1, 0, size - 1]
    signs = [1, 1, -1, -1, 1, 1, -1, -1]
    rng = np.random.default_rng(seed)
    phases = [float(rng.uniform(0, kind.chips.size)) for kind in kinds]
    dopplers = [float(rng.uniform(-3000.0, 3000.0)) for _ in kinds]
    for _ in range(6):
        tracks = []
        for channel, kind in enumerate(kinds):
            sat = satellite(kind, 3 + channel, phases[channel], dopplers[channel], fs, start, cn0=50.0)
            fields = dict(near=4, far=8, bump_window=window, bump_count=count, coh=coh, sec_slot=0,
                          sec_errors=sec_errors)
            if later is not None and channel >= 4:
                fields.update(later)
            tracks.append(Track(channel, kind, sat, start, freq_error=3.0, code_error=-0.5 * signs[channel],
                                fields=fields))
        result = run_case(folder, rate, PNR, tracks, int(seconds * fs), ops, seed + 1)
        moved = False
        for channel in range(len(kinds)):
            target, step, cut = step_cut(result, channel)
            assert step == signs[channel], (channel, step)
            position = (cut - wanted[channel] + size // 2) % size - size // 2
            if position:
                # A later code phase moves every cut of the satellite earlier
                phases[channel] += position * kinds[channel].chip_rate / fs
                moved = True
        if not moved:
            break
    else:
        raise AssertionError("stepped cuts not placed")

    for track in tracks:
        channel = track.channel
        target, step, cut = step_cut(result, channel)
        epochs = {record.epoch: record.cut_sample for record in result.channel_records(channel)}
        longer = epochs[target] - epochs[target - 1]
        normal = epochs[target - 1] - epochs[target - 2]
        before = code_error(result, channel, track.satellite, start, fs, result.tics[0])
        after = code_error(result, channel, track.satellite, start, fs, result.tics[-1])
        say(f"channel {channel}: step {step:+d} at the cut of epoch {target}, sample {cut}, block position "
            f"{cut % size} (clock {(cut % size) // lanes}), epoch {longer - normal:+d} samples, code error "
            f"{before:+.3f} then {after:+.3f} chips, events {[n for _, n, _ in result.channel_events(channel)]}")
        assert abs(before + 0.5 * step) < 0.1 and abs(after) < 0.1, (channel, before, after)
        assert len([u for u in result.updates if u.channel == channel and u.step]) == 1, channel
    return result, tracks


def bump_kind(prn):
    kind = ca_kind(prn)
    kind.name, kind.boc = "C/A with BOC", True
    return kind


def write_bump_lfsr(folder):
    """Bump jumping on LFSR codes with BOC(1,1), 1 ms epochs at 4.092 Msps."""
    rate = 1
    fs = RATE_HZ[rate]
    ops = setup(rate, one_ms_profiles(fs, 4, boc=True), loss_count=0)
    kinds = [bump_kind(prn) for prn in (3, 7, 11, 19, 23, 27, 29, 31)]
    return bump_case(folder, kinds, rate, 0.06, 400, ops, window=8, count=6)[0]


def write_bump_e1c(folder):
    """Bump jumping on E1C with memory codes, CS25 and 4 ms epochs. Channels 0 to 3 step before secondary
    sync and 4 to 7 after it, where the step meets the wipe-off."""
    rate = 1
    fs = RATE_HZ[rate]
    secondary = bits_of(CS25)
    kinds = [memory_kind("E1C", 410 + slot, slot, secondary, pilot=True) for slot in range(8)]
    ops = setup(rate, long_profiles(fs, 4), loss_count=0)
    ops += code_writes(1, [(slot, kind.chips) for slot, kind in enumerate(kinds)], [(0, secondary)])
    result, tracks = bump_case(folder, kinds, rate, 0.30, 410, ops, window=8, count=6, coh=5,
                               later=dict(bump_window=30, bump_count=20, coh=1))
    for track in tracks:
        epoch0 = check_secondary_sync(result, track, fs)
        target = step_cut(result, track.channel)[0]
        say(f"channel {track.channel}: secondary sync applied at epoch {epoch0}, step at {target}")
        assert (target < epoch0) == (track.channel < 4), track.channel
    return result


def write_bump_far(folder):
    """Steps of -1/2 with the very late tap 12/16 chip behind prompt, so that the first sample of every
    stepped epoch needs chip C - 2 for that tap. The channels start 3/4 chip early with no code loop in
    pull-in, where the very late tap sits on the main peak. With taps 3/4 chip out, a replica a quarter
    chip off sees the BOC side lobes in one of them, so channel 0 keeps stepping both ways. No receiver
    would run such taps, but the steps exercise the window's history many times."""
    rate = 1
    fs = RATE_HZ[rate]
    start = 3000
    rng = np.random.default_rng(420)
    pull_in = program.tuned_profile(fs, 1, 4, pll_hz=20.0, rate=0.2, fll_hz=10.0, dll_hz=0.0, boc=True)
    track = program.tuned_profile(fs, 1, 4, pll_hz=20.0, rate=0.2, dll_hz=15.0, boc=True)
    ops = setup(rate, [pull_in, track], loss_count=0)
    tracks = []
    for channel, prn in enumerate((5, 21)):
        sat = satellite(bump_kind(prn), 3, float(rng.uniform(0, 1023)), float(rng.uniform(-3000.0, 3000.0)), fs,
                        start, cn0=50.0)
        tracks.append(Track(channel, bump_kind(prn), sat, start, freq_error=3.0, code_error=0.75,
                            fields=dict(near=4, far=12, bump_window=12, bump_count=6)))
    result = run_case(folder, rate, PNR, tracks, int(0.08 * fs), ops, 421)
    for track in tracks:
        steps = [(u.target, u.step) for u in result.updates if u.channel == track.channel and u.step]
        final = code_error(result, track.channel, track.satellite, start, fs, result.tics[-1])
        say(f"channel {track.channel}: steps {steps}, code error {final:+.3f} chips at the end")
        assert steps and steps[0][1] == -1, (track.channel, steps)
    return result


# T3: 48 pilots searching their secondary codes while 16 C/A channels cut in the same block

def write_secondary_load(folder):
    """64 channels at 20.46 Msps whose epochs all end in one block. Every channel numbered 3 mod 4 is a
    C/A data channel, the other 48 are pilots with 1,800-chip secondary codes on 1 ms LFSR codes, so all
    48 hand a sign window to the matcher at the record of epoch 32."""
    rate = 0
    fs = RATE_HZ[rate]
    start = 24_000
    rng = np.random.default_rng(503)
    codes = [overlay_code(init) for init in (0x0F1, 0x2B3, 0x4D5, 0x6E7)]
    tracks = []
    for channel in range(64):
        prn = 1 + channel % 32
        if channel % 4 == 3:
            kind = ca_kind(prn)
            fields = dict(bit_len=20, bit_count=8, bit_margin=4)
        else:
            kind = replace(ca_kind(prn), name="pilot", pilot=True, secondary=codes[channel % 4])
            fields = dict(sec_slot=channel % 4, sec_errors=1)
        doppler = float(rng.uniform(-4000.0, 4000.0))
        target = 500.0 + float(rng.uniform(0.0, 4.0))
        rate_chips = CHIP_RATE * (1 + doppler / signal.L1_HZ)
        phase = (target - rate_chips * start / fs) % 1023
        sat = satellite(kind, int(rng.integers(0, 1800)), phase, doppler, fs, start,
                        bits=None if kind.pilot else rng.integers(0, 2, 10))
        tracks.append(Track(channel, kind, sat, start, freq_error=float(rng.uniform(-3.0, 3.0)),
                            code_error=float(rng.uniform(-0.1, 0.1)), fields=fields))
    ops = setup(rate, one_ms_profiles(fs)) + code_writes(1, secondary=list(enumerate(codes)))
    result = run_case(folder, rate, PRODUCT, tracks, start + int(0.036 * fs), ops, 501)

    # One block for every epoch's records, and sync for every pilot at the record after its first search
    size = 660
    blocks = {}
    for record in result.records:
        blocks.setdefault(record.epoch, set()).add(record.cut_sample // size)
    assert all(len(numbers) == 1 for numbers in blocks.values()), blocks
    for track in tracks:
        if track.kind.pilot:
            assert check_secondary_sync(result, track, fs) == 33, track.channel
    say(f"{len(result.records)} records, epochs {min(blocks)} to {max(blocks)}, 48 pilots synchronized at epoch 33")
    return result


WRITERS = {
    "trk_sig_doppler_b1i": write_doppler_b1i,
    "trk_sig_doppler_e1c": write_doppler_e1c,
    "trk_sig_doppler_b1c": write_doppler_b1c,
    "trk_sig_glonass": write_glonass,
    "trk_sig_b1i_nh20": write_b1i_nh20,
    "trk_sig_e1b": write_e1b,
    "trk_sig_e1c": write_e1c,
    "trk_sig_l1c": write_l1c,
    "trk_sig_b1c": write_b1c,
    "trk_sig_bump_lfsr": write_bump_lfsr,
    "trk_sig_bump_e1c": write_bump_e1c,
    "trk_sig_bump_far": write_bump_far,
    "trk_sig_secondary_load": write_secondary_load,
}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("names", nargs="+", help="cases to write")
    parser.add_argument("--out", help="folder for the one named case instead of dv/tests/cases/NAME")
    options = parser.parse_args()
    if options.out and len(options.names) != 1:
        parser.error("--out takes exactly one case name")
    for name in options.names:
        WRITERS[name](options.out or os.path.join(CASES, name))


if __name__ == "__main__":
    main()
