"""Self-tests of the tracking engine model against float arithmetic, plain re-implementations and signal truth."""

import math
import os
import random
import sys

import numpy as np
import pytest

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from mrj_trk_model import arith, cases, corr, engine, program, signal, sources, sync  # noqa: E402
from mrj_trk_model.config import ChannelConfig  # noqa: E402
from mrj_trk_model.engine import REG, Engine, ModelAmbiguity, Op  # noqa: E402

FS = 2.046e6
CASE_DIR = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases", "trk_ca_short")


# Arithmetic

def test_cordic_angle_table():
    assert arith.CORDIC_ANGLES == [131072, 77376, 40884, 20753, 10417, 5213, 2607, 1304, 652, 326, 163,
                                   81, 41, 20, 10, 5]


def test_log_table():
    assert arith.LOG_TABLE == [
        0, 1, 3, 4, 6, 7, 8, 10, 11, 12, 13, 15, 16, 17, 18, 19, 21, 22, 23, 24, 25, 26, 27, 28, 29, 30,
        31, 32, 34, 35, 35, 36, 37, 38, 39, 40, 41, 42, 43, 44, 45, 46, 47, 47, 48, 49, 50, 51, 52, 52, 53,
        54, 55, 56, 56, 57, 58, 59, 60, 60, 61, 62, 63, 63]
    for x in [1, 2, 3, 7, 100, 12345, 2 ** 40 + 17, 10 ** 15]:
        assert abs(arith.lg(x) / 64 - math.log2(x)) < 2 / 64


def test_cordic_against_float():
    rng = random.Random(3)
    gain = math.prod(math.sqrt(1 + 4.0 ** -i) for i in range(16))
    worst_angle = worst_magnitude = 0.0
    for _ in range(5000):
        scale = rng.randint(4, 27)
        x = rng.randint(-(1 << scale), 1 << scale)
        y = rng.randint(-(1 << scale), 1 << scale)
        if x == 0 and y == 0:
            continue
        vector = arith.cordic(x, y)
        angle = math.atan2(y, x) / (2 * math.pi) * 65536
        error = (vector.theta4 - angle + 32768) % 65536 - 32768
        worst_angle = max(worst_angle, abs(error))
        half = math.atan(y / x) / (2 * math.pi) * 65536 if x else math.copysign(16384, y)
        assert abs(vector.theta2 - half) < 1.5 or abs(abs(vector.theta2) - 16384) < 1.5
        length = math.hypot(x, y)
        if length >= 1 << 12:
            worst_magnitude = max(worst_magnitude, abs(vector.magnitude / (gain * length) - 1))
    assert worst_angle < 1.5
    assert worst_magnitude < 2.0 ** -12


def test_cordic_quadrants_and_zero():
    assert arith.cordic(0, 0).theta4 == 0 and arith.cordic(0, 0).magnitude == 0
    assert arith.cordic(1000, 0).theta4 == 0
    assert abs(arith.cordic(0, 1000).theta4 - 16384) <= 1
    assert abs(abs(arith.cordic(-1000, 0).theta4) - 32768) <= 1
    assert abs(arith.cordic(-1000, 1).theta2 - math.atan(-0.001) / (2 * math.pi) * 65536) <= 1
    with pytest.raises(ValueError):
        arith.cordic(1 << 28, 0)


def test_divider_exact():
    rng = random.Random(5)
    for _ in range(3000):
        denominator = rng.randint(1, 1 << rng.randint(1, 33))
        numerator = rng.randint(0, denominator)
        assert arith.divide(numerator, denominator) == (numerator << 15) // denominator
    assert arith.signed_ratio(3, 1) == 16384 and arith.signed_ratio(1, 3) == -16384
    assert arith.signed_ratio(0, 0) == 0 and arith.signed_ratio(5, 0) == 32768


def test_lock_value_is_cos_two_phi():
    for degrees in range(-180, 181, 7):
        phi = math.radians(degrees)
        vector = arith.cordic(round(1e6 * math.cos(phi)), round(1e6 * math.sin(phi)))
        assert abs(arith.lock_value(vector) / 32768 - math.cos(2 * phi)) < 1e-3


def test_rounded_shift_and_mulk():
    assert arith.rshr(5, 1) == 3 and arith.rshr(-5, 1) == -2 and arith.rshr(7, 0) == 7
    for error in (-32768, -5, 0, 3, 32767):
        for shift in (0, 17, 32):
            assert arith.mulk(error, (40000, shift)) == error * 40000 * 2 ** (32 - shift)
    assert arith.mulk(1, (1, 33)) == 1 and arith.mulk(-1, (1, 33)) == 0


def test_coefficient_example():
    # C/A pull-in at 20.46 Msps, 15 Hz PLL: KP0 of 0.147, m = 38,491 and s = 18
    assert program.coefficient(2.4 * 19.1 * (2.0 ** 32 / 20.46e6) / 65536) == (38491, 18)


def test_cn0_example():
    # 20 ms intervals with num/den = 63 give about 35 dB-Hz, 280 in 1/8 dB-Hz
    assert abs(arith.cn0_estimate(63 * 1000, 1000, 20, 1) - 280) <= 2
    assert arith.cn0_estimate(0, 5, 20, 1) == 0 and arith.cn0_estimate(5, 0, 20, 1) == 1023


# Correlation

def plain_correlate(i_val, q_val, phase, carr_word, code_phase, code_word, chips, offsets, boc):
    """Per-sample sums written out from the definitions."""
    sums = []
    for offset in offsets:
        total_i = total_q = 0
        for k in range(len(i_val)):
            sector = ((phase + k * carr_word) % (1 << 32)) >> 29
            cos, sin = int(corr.COS_TABLE[sector]), int(corr.SIN_TABLE[sector])
            tap = code_phase + k * code_word + offset * (1 << 28)
            replica = 1 - 2 * int(chips[(tap // (1 << 32)) % len(chips)])
            if boc and (tap % (1 << 32)) >> 31:
                replica = -replica
            total_i += (int(i_val[k]) * cos + int(q_val[k]) * sin) * replica
            total_q += (int(q_val[k]) * cos - int(i_val[k]) * sin) * replica
        sums.append((arith.wrap_signed(total_i, 22), arith.wrap_signed(total_q, 22)))
    return sums


@pytest.mark.parametrize("boc", [0, 1])
def test_correlate_matches_plain_sums(boc):
    rng = np.random.default_rng(11 + boc)
    chips = rng.integers(0, 2, 200).astype(np.uint8)
    samples = rng.integers(0, 16, 700).astype(np.uint8)
    i_val, q_val = corr.decode_samples(samples)
    nco = corr.NcoState(0x9ABC_DEF1, int(0.37 * 2 ** 32), 3, 0x8000_0000)
    nco.phase = 0x1234_5678_9ABC_DEF0
    nco.code_phase = -(1 << 30)
    offsets = corr.tap_offsets(3, 11)
    got = corr.correlate(i_val, q_val, nco, 700, chips, offsets, boc)
    expected = plain_correlate(i_val, q_val, nco.phase & arith.M32, nco.carr_word, nco.code_phase,
                               nco.code_word, chips, offsets, boc)
    assert got == expected


def test_sum_wraps_at_22_bits():
    count = 300000
    samples = np.full(count, 0b0101, dtype=np.uint8)
    i_val, q_val = corr.decode_samples(samples)
    nco = corr.NcoState(0, 1 << 20, 0, 0)
    sums = corr.correlate(i_val, q_val, nco, count, np.zeros(128, dtype=np.uint8), (0,) * 5, 0)
    # I = Q = +3 in sector 0 mixes to Im = 9 and Qm = 3 a sample
    assert sums[2] == (arith.wrap_signed(9 * count, 22), arith.wrap_signed(3 * count, 22))
    assert sums[2][0] == 9 * count - (1 << 22)


def test_epoch_length():
    for code_phase, word in [(0, 1 << 31), (5, 3 << 29), (-(1 << 31), 12345678901), ((1022 << 32) + 7, 1 << 31)]:
        count = corr.epoch_length(code_phase, word, 1023)
        assert code_phase + (count - 1) * word < 1023 << 32 <= code_phase + count * word


# Free-running NCOs over many blocks

def free_running_ops(rate, carr_word, code_word, start_sample, tic_period=1):
    cfg = ChannelConfig(source=0, code_len=1023, **sources.ca_lfsr(1), bit_len=20, coh=1, near=4, far=8,
                        epoch_ms=1, carr_word=carr_word, code_word_frac=code_word & 0xFFFF_FFFF,
                        code_word_int=code_word >> 32, start_chip=100, start_frac=0x4000_0000,
                        start_sample=start_sample)
    ops = [Op(0, "W", REG["RATE"], rate), Op(0, "W", REG["TIC_PERIOD"], tic_period)]
    ops += program.config_ops(3, 5, cfg) + [program.start_op(4, 5)]
    return ops, cfg


@pytest.mark.parametrize("rate", [0, 1, 2])
def test_nco_phase_over_many_blocks(rate):
    # All profiles are zero, so the updates keep the start words and the NCOs run free
    fs = program.RATE_HZ[rate]
    size = engine.samples_per_block(rate)
    carr_word = 0xFFF3_1234
    code_word = int(1.023e6 * 1.0000013 / fs * 2 ** 32)
    start = size + 4
    samples = np.random.default_rng(2).integers(0, 16, size * 700).astype(np.uint8)
    ops, cfg = free_running_ops(rate, carr_word, code_word, start, tic_period=3)
    result = Engine(channels=8).run(samples, ops)
    assert all(code == 0 for _, code, _ in result.responses)
    checked = 0
    signed_word = carr_word - (1 << 32)
    for count, first, table in result.tics:
        entry = table[5]
        if first < start:
            assert entry.valid == 0
            continue
        elapsed = first - start
        phase = (elapsed * signed_word) % (1 << 64)
        code = (100 << 32) + 0x4000_0000 + elapsed * code_word
        assert entry.valid == 1 and entry.tic_index == count & 0xFF
        assert (entry.carr_cycles, entry.carr_phase) == (phase >> 32, phase & 0xFFFF_FFFF)
        assert entry.epoch == code // (1023 << 32)
        assert (entry.chip << 32) + entry.frac == code % (1023 << 32)
        assert (entry.carr_word, entry.code_word) == (carr_word, code_word)
        checked += 1
    assert checked > 200

    # Every record's cut sample follows from the same free-running phase
    for record in result.records[:50]:
        code = (100 << 32) + 0x4000_0000 + (record.cut_sample - start) * code_word
        previous = (100 << 32) + 0x4000_0000 + (record.cut_sample - 1 - start) * code_word
        assert code // (1023 << 32) == record.epoch + 1 and previous // (1023 << 32) == record.epoch


def test_block_and_tic_timing():
    samples = np.zeros(66 * 40 + 10, dtype=np.uint8)
    ops = [Op(0, "W", REG["RATE"], 2), Op(0, "W", REG["TIC_PERIOD"], 4), Op(500, "W", REG["TIC_PERIOD"], 5)]
    result = Engine(channels=4).run(samples, ops)
    firsts = [first for _, first, _ in result.tics]
    # Blocks 3 and 7 are TIC blocks; the write at 500 clears the counter, so block 12 is the next
    assert firsts[:3] == [3 * 66, 7 * 66, 12 * 66]
    assert result.blocks == 40


# Sync

def test_secondary_matcher():
    rng = np.random.default_rng(4)
    code = rng.integers(0, 2, 25).astype(np.uint8)
    window = [int(code[(7 + i) % 25]) for i in range(25)]
    assert sync.match_secondary(window, code, 0) == (7, 1)
    assert sync.match_secondary([1 - b for b in window], code, 0) == (7, -1)
    window[3] ^= 1
    assert sync.match_secondary(window, code, 0) is None
    assert sync.match_secondary(window, code, 1) == (7, 1)


def synthetic_record(epoch, prompt_i):
    sums = [(prompt_i // 2, 0), (prompt_i // 2, 0), (prompt_i, 5), (prompt_i // 2, 0), (0, 0)]
    return corr.Record(0, 1, epoch, sums, epoch * 1000)


def test_secondary_sync_and_wipe():
    rng = np.random.default_rng(6)
    code = rng.integers(0, 2, 25).astype(np.uint8)
    cfg = ChannelConfig(pilot=1, sec_len=25, sec_errors=1, coh=5)
    channel = sync.ChannelSync(0, 1, cfg, code)
    offset = 13
    found_at = None
    for epoch in range(1, 80):
        chip = code[(epoch + offset) % 25]
        intervals, words, events = channel.take(synthetic_record(epoch, -1000 if chip else 1000))
        if events:
            found_at = epoch
            assert events == ["SEC_SYNC"]
        if found_at is not None:
            assert channel.aligned and channel.polarity == 1
            if intervals:
                assert intervals[0].four_quadrant and intervals[0].sums[2][0] == 1000 * intervals[0].epochs
    # Window of epochs 1 to 25 searched at record 25, applied at record 26
    assert found_at == 26
    assert channel.pos0 == (26 + offset) % 25


def test_bit_sync_histogram_and_words():
    rng = np.random.default_rng(8)
    bits = rng.integers(0, 2, 60)
    boundary = 7
    cfg = ChannelConfig(bit_len=20, coh=20, bit_count=6, bit_margin=3)
    channel = sync.ChannelSync(0, 1, cfg, None)
    words = []
    declared = None
    for epoch in range(1, 60 * 20 - 40):
        bit = bits[(epoch - boundary) // 20]
        _, new_words, events = channel.take(synthetic_record(epoch, -800 if bit else 800))
        if "BIT_SYNC" in events:
            declared = epoch
        words += new_words
    assert declared is not None and (channel.epoch0 - channel.pos0) % 20 == boundary
    assert len(words) == 1
    last_bit = (words[0].epoch - boundary) // 20
    assert [(words[0].bits >> j) & 1 for j in range(32)] == [int(b) for b in bits[last_bit - 31:last_bit + 1]]
    # The first bit after the declaration is partial and dropped
    first_bit = (declared + 1 - boundary) // 20 + 1
    assert last_bit - 31 == first_bit


# Registers and channel control

def test_register_refusals():
    cfg = program.ca_config(1, FS, 0.0, 10.0, 1000)
    bad = cfg.copy()
    bad.near = 9
    ops = program.ca_setup(2) + program.config_ops(1, 0, cfg) + program.config_ops(1, 1, bad)
    ops += [program.start_op(2, 0), program.start_op(2, 1), Op(3, "W", 0x2000, 0),
            Op(3, "W", REG["RATE"], 3), Op(3, "W", REG["CH_CMD"], 3 << 8), Op(3, "W", REG["CH_CMD"], 1 << 8, 0x3),
            Op(3, "W", REG["LOCK_CFG"], 0), Op(3, "R", 0x2000 + 0x24), Op(3, "R", REG["ID"]),
            Op(3, "W", 0x2000 + 0x4C, 0), Op(3, "W", REG["ID"], 0)]
    result = Engine(channels=8).run(np.zeros(1000, dtype=np.uint8), ops)
    codes = [code for op, code, _ in result.responses if op.time >= 2]
    # The busy check comes before the field checks, so RATE 3 with a channel active is refused as busy
    assert codes == [0, engine.ERR_CONFIG, engine.ERR_BUSY, engine.ERR_BUSY, engine.ERR_FIELD, engine.ERR_FIELD,
                     engine.ERR_BUSY, 0, 0, engine.ERR_UNMAPPED, engine.ERR_READ_ONLY]
    reads = [value for op, code, value in result.responses if op.kind == "R"]
    assert reads == [0x1008, engine.ID_VALUE]


def test_start_late_stop_and_restart():
    cfg = program.ca_config(1, FS, 0.0, 10.0, 100)
    samples = np.random.default_rng(1).integers(0, 16, 66 * 300).astype(np.uint8)
    ops = program.ca_setup(2, tic_period=1) + program.config_ops(1, 0, cfg) + [program.start_op(300, 0)]
    later = cfg.copy()
    later.start_sample = 66 * 100 + 5
    ops += [program.stop_op(66 * 50 + 3, 0)] + program.config_ops(66 * 90, 0, later)
    ops += [program.start_op(66 * 90, 0)]
    result = Engine(channels=4).run(samples, ops)
    events = result.channel_events(0)
    assert events[0] == (0, "START_LATE", 65 + 66 * 4)
    assert (0, "STOPPED", 66 * 51 - 1) not in events
    assert len(result.runs) == 1 and result.runs[0].tag == 2 and result.runs[0].start == 66 * 100 + 5
    # The start block's TIC entry is valid only when the start sample is the block's first
    tic = [t for t in result.tics if t[1] == 66 * 100][0]
    assert tic[2][0].valid == 0
    assert all(r.tag == 2 and r.cut_sample > 66 * 100 for r in result.records)


def test_quick_restart_marks_the_old_run():
    cfg = program.ca_config(1, FS, 0.0, 10.0, 66 * 5)
    again = cfg.copy()
    again.start_sample = 66 * 100
    samples = np.random.default_rng(1).integers(0, 16, 66 * 150).astype(np.uint8)
    ops = program.ca_setup(2) + program.config_ops(1, 2, cfg) + [program.start_op(2, 2), program.stop_op(66 * 80, 2)]
    ops += program.config_ops(66 * 85, 2, again) + [program.start_op(66 * 85, 2)]
    result = Engine(channels=4).run(samples, ops)
    old, new = result.runs
    assert old.close_restart and not new.close_restart
    assert (old.tag, new.tag) == (1, 2)
    assert {r.tag for r in result.records if r.cut_sample <= old.end} == {1}


def test_restart_marks_only_the_work_in_flight():
    cfg = program.ca_config(1, FS, 0.0, 10.0, 66 * 5)
    again = cfg.copy()
    again.start_sample = 66 * 100
    samples = np.random.default_rng(1).integers(0, 16, 66 * 150).astype(np.uint8)
    ops = program.ca_setup(2) + program.config_ops(1, 2, cfg) + [program.start_op(2, 2), program.stop_op(66 * 67 + 5, 2)]
    ops += program.config_ops(66 * 70, 2, again) + [program.start_op(66 * 70, 2)]
    result = Engine(channels=4).run(samples, ops)
    in_flight = math.ceil(engine.IN_FLIGHT_CYCLES / 40)
    for item in result.intervals + result.updates:
        late = item.tag == 1 and item.cut_sample + in_flight > 66 * 70
        assert (id(item) in result.uncertain) == late
    assert any(id(item) in result.uncertain for item in result.updates)
    assert not any(id(record) in result.uncertain for record in result.records)


def test_seek_surely_late():
    cfg = program.ca_config(1, FS, 0.0, 1000.5, 66 * 10 + 60)
    samples = np.zeros(66 * 20, dtype=np.uint8)
    ops = program.ca_setup(2) + program.config_ops(1, 0, cfg) + [program.start_op(66 * 10 + 50, 0)]
    result = Engine(channels=4).run(samples, ops)
    assert result.channel_events(0) == [(0, "START_LATE", 66 * 11 - 1)] and not result.runs

    # A start chip that the seek can reach is left open
    cfg.start_chip = 3
    ops = program.ca_setup(2) + program.config_ops(1, 0, cfg) + [program.start_op(66 * 10 + 50, 0)]
    with pytest.raises(ModelAmbiguity):
        Engine(channels=4).run(samples, ops)


def test_reset_keeps_the_rams():
    model = Engine(channels=4)
    cfg = program.ca_config(1, FS, 0.0, 10.0, 700)
    ops = program.ca_setup(2) + program.config_ops(1, 0, cfg) + [program.start_op(2, 0),
                                                                   Op(3, "W", 0x8000 + 4, 0xABCD)]
    model.run(np.zeros(66 * 30, dtype=np.uint8), ops)
    model.reset()
    result = model.run(np.zeros(66 * 3, dtype=np.uint8),
                       [Op(1, "R", 0x2000 + 0x34), Op(1, "R", 0x8004), Op(1, "R", REG["RATE"]),
                        Op(1, "R", REG["CH_ACTIVE0"]), Op(1, "R", program.PROFILE_BASE + 4)])
    assert [value for _, _, value in result.responses] == [cfg.carr_word, 0xABCD, 0, 0, 0]


def test_data_fifo_overflow_and_pops():
    cfg = program.ca_config(1, FS, 0.0, 10.0, 200, bit_len=1, code_len=128, code_word_int=0,
                            code_word_frac=int(1.2 * 2 ** 32) & 0xFFFF_FFFF, start_chip=0)
    cfg.code_word_int = int(1.2 * 2 ** 32) >> 32
    samples = np.random.default_rng(3).integers(0, 16, 66 * 900).astype(np.uint8)
    ops = program.ca_setup(2) + [program.config_ops(1, c, cfg) for c in range(4)][0]
    for channel in range(4):
        ops += program.config_ops(1, channel, cfg) + [program.start_op(2, channel)]
    ops += [program.stop_op(66 * 800, channel) for channel in range(4)]
    end = 66 * 880
    ops += [Op(end, "R", REG["DATA_OVERFLOW"]), Op(end, "R", REG["DATA_INFO"])]
    ops += [Op(end + 1 + i, "W", REG["CTRL"], 1) for i in range(33)]
    ops += [Op(end + 40, "R", REG["ERR_CODE"]), Op(end + 40, "R", REG["DATA_INFO"])]
    result = Engine(channels=4).run(samples, ops)
    words = result.data_words
    assert len(words) > 32
    reads = [(op.addr, code, value) for op, code, value in result.responses if op.time >= end]
    assert reads[0][2] == len(words) - 32
    assert reads[1][2] == words[0].channel | words[0].tag << 8 | 1 << 31
    codes = [code for addr, code, _ in reads if addr == REG["CTRL"]]
    assert codes == [0] * 32 + [engine.ERR_DATA_EMPTY]
    assert reads[-2][2] == engine.ERR_DATA_EMPTY and reads[-1][2] == 0


def test_stop_ends_records():
    cfg = program.ca_config(1, FS, 0.0, 10.0, 66 * 5)
    samples = np.random.default_rng(1).integers(0, 16, 66 * 400).astype(np.uint8)
    ops = program.ca_setup(2) + program.config_ops(1, 2, cfg) + [program.start_op(2, 2), program.stop_op(66 * 200 + 9, 2)]
    result = Engine(channels=4).run(samples, ops)
    run = result.runs[0]
    assert run.end == 66 * 200 - 1
    assert (2, "STOPPED", 66 * 201 - 1) in result.events
    assert max(r.cut_sample for r in result.records) <= run.end


def test_stop_frees_slots_and_tables():
    memory = program.ca_config(1, FS, 0.0, 10.0, 66 * 20 + 5, source=2, mem_slot=15)
    lfsr = program.ca_config(2, FS, 0.0, 10.0, 66 * 20 + 5, sec_len=20, sec_slot=7)
    weil = program.ca_config(3, FS, 0.0, 10.0, 66 * 20 + 5, source=1, truncate=1, weil_index=5, weil_pos=7)
    configs = {1: memory, 2: lfsr, 3: weil}
    ops = program.ca_setup(2) + [Op(1, "W", REG["TABLE_BUILD"], 1031), Op(1, "W", 0xA700, 0x5)]
    ops += [Op(1, "W", 0x9E00 + 4 * word, word) for word in range(32)]

    def access(time, channel, data):
        address = {1: 0x9E08, 2: 0xA700, 3: REG["TABLE_BUILD"]}[channel]
        return Op(time, "W", address, data)

    # Held from the start, free right after the stop of the armed channel
    for channel, cfg in configs.items():
        ops += program.config_ops(99, channel, cfg)
        ops += [program.start_op(100, channel), access(100, channel, 1033), program.stop_op(100, channel),
                access(100, channel, 1033), Op(100, "R", REG["CH_ACTIVE0"])]
    ops += [Op(100, "R", 0x9E08), Op(100, "R", 0xA700)]

    # A running channel holds them until the boundary that stops it
    for channel, cfg in configs.items():
        ops += program.config_ops(200, channel, cfg) + [program.start_op(200, channel)]
    for channel in configs:
        ops += [program.stop_op(66 * 25 + 10, channel), access(66 * 25 + 10, channel, 1031),
                access(66 * 26, channel, 1031)]
    ops += [Op(66 * 26, "R", 0x9E08), Op(66 * 26, "R", REG["CH_ACTIVE0"])]

    result = Engine(channels=4).run(np.zeros(66 * 30, dtype=np.uint8), ops)
    late = [(op, code, value) for op, code, value in result.responses if op.time >= 100]
    writes = [code for op, code, _ in late if op.kind == "W" and op.addr in (0x9E08, 0xA700, REG["TABLE_BUILD"])]
    used = engine.ERR_SLOT_USED
    assert writes == [used, 0] * 3 + [used] * 3 + [0] * 3, writes
    reads = [value for op, _, value in late if op.kind == "R"]
    assert reads == [0, 0, 0, 1033, 1033, 1031, 0]
    assert [run.channel for run in result.runs] == [1, 2, 3]
    assert result.channel_events(1)[-1] == (1, "STOPPED", 66 * 26 - 1)

def test_seek_ambiguity_is_refused():
    cfg = program.ca_config(1, FS, 0.0, 10.0, 66 * 3 + 60)
    ops = program.ca_setup(2) + program.config_ops(66 * 3 + 50, 0, cfg) + [program.start_op(66 * 3 + 50, 0)]
    with pytest.raises(ModelAmbiguity):
        Engine(channels=4).run(np.zeros(66 * 10, dtype=np.uint8), ops)


# Closed loop

def bits_match(word, bits, last_bit):
    got = [(word.bits >> j) & 1 for j in range(32)]
    expected = [int(bits[(last_bit - 31 + j) % bits.size]) for j in range(32)]
    return got == expected or got == [1 - b for b in expected]


def run_scenario(satellites, errors, seconds, seed, noise, coh=10):
    count = int(seconds * FS)
    samples = signal.make_samples(count, FS, [sat for _, _, sat in satellites], seed=seed, noise=noise)
    start = 4000
    ops = program.ca_setup(2, tic_period=31)
    for (channel, prn, sat), (freq_error, code_error) in zip(satellites, errors):
        position = sat.position(start / FS)
        cfg = program.ca_config(prn, FS, sat.doppler + freq_error, position + code_error, start, coh=coh)
        ops += program.config_ops(10, channel, cfg) + [program.start_op(11, channel)]
    result = Engine(channels=8).run(samples, ops)
    assert all(code == 0 for _, code, _ in result.responses)
    return result, start


def check_channel(result, channel, sat, start, bits):
    events = [name for _, name, _ in result.channel_events(channel)]
    assert "PHASE_LOCK" in events and "BIT_SYNC" in events and "LOSS_OF_LOCK" not in events
    run = [r for r in result.runs if r.channel == channel][0]
    first_period = int(np.floor(sat.position(start / FS) / sat.chips.size))
    assert (run.sync.epoch0 - run.sync.pos0) % 20 == (-first_period) % 20
    words = result.channel_words(channel)
    assert words
    for word in words:
        assert bits_match(word, bits, (first_period + word.epoch) // 20)

    # Replica against the signal at the last TIC, in chips and in hertz
    count, first, table = result.tics[-1]
    entry = table[channel]
    replica = entry.epoch * 1023 + ((entry.chip << 32) + entry.frac) / 2 ** 32
    truth = sat.position(first / FS) - first_period * 1023
    assert abs(replica - truth) < 0.3
    frequency = arith.wrap_signed(entry.carr_word, 32) * FS / 2 ** 32
    assert abs(frequency - sat.frequency(first / FS)) < 2.0


@pytest.fixture(scope="module")
def single():
    rng = np.random.default_rng(5)
    bits = rng.integers(0, 2, 200)
    sat = signal.Satellite(chips=sources.ca_chips(7), code_phase=300.3 + 1023 * 7, doppler=1234.0, bits=bits,
                           carrier_phase=0.3)
    result, start = run_scenario([(0, 7, sat)], [(150.0, 0.5)], 1.25, 1, noise=False)
    return result, start, sat, bits


def test_closed_loop_noiseless(single):
    result, start, sat, bits = single
    check_channel(result, 0, sat, start, bits)


def replay_cuts(result, start, code_len):
    """Cut samples of a run whose code NCO takes every update at the cut of its target epoch."""
    cfg = result.runs[0].cfg
    updates = {u.target: u for u in result.updates}
    phase = (cfg.start_chip << 32) + cfg.start_frac
    word = cfg.code_word
    sample = start
    cuts = {}
    for epoch in range(result.records[-1].epoch + 1):
        count = -((phase - (code_len << 32)) // word)
        sample += count
        cuts[epoch] = sample
        phase += count * word - (code_len << 32)
        update = updates.get(epoch + 1)
        if update is not None:
            word = update.code_word
            phase += update.step << 31
    return cuts


def test_closed_loop_e_plus_2(single):
    result, start, _, _ = single
    assert all(u.target == i.last_epoch + 2 for u, i in zip(result.updates, result.intervals))
    cuts = replay_cuts(result, start, 1023)
    assert all(cuts[r.epoch] == r.cut_sample for r in result.records)
    records = {r.epoch: r for r in result.records}

    # Intervals after alignment hold whole blocks of 10 epochs that end on a bit edge or half way
    aligned = [i for i in result.intervals if i.epochs > 1]
    assert aligned and all(i.epochs == 10 for i in aligned[1:])
    # Each interval's sums are the sums of its records
    for interval in aligned[:5]:
        epochs = range(interval.last_epoch - interval.epochs + 1, interval.last_epoch + 1)
        for tap in range(5):
            assert interval.sums[tap][0] == sum(records[e].sums[tap][0] for e in epochs)


def test_measured_loop_state_follows_applied_updates(single):
    result, _, _, _ = single
    records = {r.epoch: r for r in result.records}
    applied = sorted((records[u.target - 1].cut_sample, u.loop_state, u.cn0) for u in result.updates
                     if u.target - 1 in records)
    for _, first, table in result.tics:
        before = [(state, cn0) for sample, state, cn0 in applied if sample <= first]
        entry = table[0]
        if entry.valid:
            assert (entry.loop_state, entry.cn0) == (before[-1] if before else (0, 0))


def test_loss_of_lock_when_the_signal_ends():
    bits = np.random.default_rng(15).integers(0, 2, 200)
    sat = signal.Satellite(chips=sources.ca_chips(12), code_phase=123.4, doppler=-700.0, bits=bits, cn0=45.0)
    ends = int(0.9 * FS)
    samples = np.concatenate([signal.make_samples(ends, FS, [sat], seed=16),
                              signal.make_samples(int(0.5 * FS), FS, [], seed=17)])
    start = 4000
    ops = program.ca_setup(2, tic_period=31)
    ops += program.lock_ops(0, pl_shift=4, cn0_log2=5, loss_count=8, lock=math.floor(0.8 * 2 ** 15),
                            loss=math.floor(0.3 * 2 ** 15), cn0_thresh=0)
    cfg = program.ca_config(12, FS, sat.doppler + 50.0, sat.position(start / FS) - 0.25, start, coh=10)
    ops += program.config_ops(10, 1, cfg) + [program.start_op(11, 1)]
    result = Engine(channels=4).run(samples, ops)
    events = [(name, time) for _, name, time in result.events]
    locks = [time for name, time in events if name == "PHASE_LOCK"]
    losses = [time for name, time in events if name == "LOSS_OF_LOCK"]
    assert locks and locks[0] < ends
    assert losses and all(time > ends for time in losses)
    assert result.updates[-1].loop_state == 0


def test_closed_loop_at_20_46_msps():
    fs = program.RATE_HZ[0]
    sat = signal.Satellite(chips=sources.ca_chips(21), code_phase=55.5 + 1023 * 5, doppler=-3300.0,
                           bits=np.zeros(10, dtype=np.int64), carrier_phase=0.9)
    samples = signal.make_samples(int(0.2 * fs), fs, [sat], noise=False)
    start = 30000
    ops = program.ca_setup(0, tic_period=31)
    cfg = program.ca_config(21, fs, sat.doppler + 100.0, sat.position(start / fs) + 0.3, start, coh=1)
    ops += program.config_ops(10, 0, cfg) + [program.start_op(11, 0)]
    result = Engine(channels=4).run(samples, ops)
    assert [name for _, name, _ in result.events] == ["PHASE_LOCK"]
    assert abs(code_error_at_tic(result, sat, start, result.tics[-1], 0, 1023, fs)) < 0.1


def test_several_channels():
    rng = np.random.default_rng(9)
    setups = [(3, -3100.0, 17.25, 0.4), (11, 520.0, 640.5, 0.7), (19, 2210.0, 912.1, 0.1), (26, -1250.0, 77.8, 0.9)]
    satellites = []
    all_bits = []
    for prn, doppler, phase, carrier in setups:
        bits = rng.integers(0, 2, 200)
        all_bits.append(bits)
        satellites.append((len(satellites) + 2, prn, signal.Satellite(chips=sources.ca_chips(prn), code_phase=phase + 1023 * prn,
                                                 doppler=doppler, bits=bits, carrier_phase=carrier, cn0=50.0)))
    errors = [(100.0, -0.4), (-120.0, 0.3), (60.0, 0.5), (-40.0, -0.2)]
    result, start = run_scenario(satellites, errors, 1.3, 12, noise=True)
    for (channel, _, sat), bits in zip(satellites, all_bits):
        check_channel(result, channel, sat, start, bits)

    # Records leave the correlator block by block, in channel order within a block
    keys = [((r.cut_sample - 0) // 66, r.channel) for r in result.records]
    assert keys == sorted(keys)


# Memory code, BOC, secondary code and bump jumping

E1_FS = 4.092e6


def e1c_scenario(code_error, seconds, lock):
    rng = np.random.default_rng(31)
    chips = rng.integers(0, 2, 4092).astype(np.uint8)
    secondary = rng.integers(0, 2, 25).astype(np.uint8)
    sat = signal.Satellite(chips=chips, code_phase=1500.7 + 4092 * 11, doppler=-1800.0, secondary=secondary,
                           boc=True, carrier_phase=0.1, cn0=50.0)
    samples = signal.make_samples(int(seconds * E1_FS), E1_FS, [sat], seed=3)
    start = 3000
    ops = [Op(0, "W", REG["RATE"], 1), Op(0, "W", REG["TIC_PERIOD"], 31 * 4)]
    ops += program.lock_ops(0, pl_shift=3, cn0_log2=4, loss_count=30, lock=lock, loss=-32768, cn0_thresh=0)
    ops += program.profile_ops(0, 2, program.loop_profile(E1_FS, 4, 4, pll_hz=15.0, fll_hz=8.0, dll_hz=2.0))
    ops += program.profile_ops(0, 3, program.loop_profile(E1_FS, 4, 4, pll_hz=12.0, fll_hz=2.0, dll_hz=1.0))
    ops += [Op(1, "W", engine.MEMCODE_BASE + 4 * i, w) for i, w in enumerate(sources.chips_to_words(chips, 128))]
    ops += [Op(1, "W", engine.SECCODE_BASE + 4 * i, w) for i, w in enumerate(sources.chips_to_words(secondary, 64))]
    word = program.code_word(1.023e6 * (1 + (sat.doppler + 30.0) / signal.L1_HZ), E1_FS)
    phase = int(round(((sat.position(start / E1_FS) + code_error) % 4092) * 2 ** 32))
    cfg = ChannelConfig(source=2, boc=1, pilot=1, code_len=4092, sec_len=25, sec_errors=2, bit_len=1, coh=5,
                        near=4, far=8, pull_in=2, track=3, epoch_ms=4, bump_window=20, bump_count=12,
                        aid=round(2 ** 32 / 1540), carr_word=program.carrier_word(sat.doppler + 30.0, E1_FS),
                        code_word_frac=word & 0xFFFF_FFFF, code_word_int=word >> 32, start_chip=phase >> 32,
                        start_frac=phase & 0xFFFF_FFFF, start_sample=start)
    ops += program.config_ops(10, 4, cfg) + [program.start_op(11, 4)]
    result = Engine(channels=8).run(samples, ops)
    assert all(code == 0 for _, code, _ in result.responses)
    return result, sat, start


def code_error_at_tic(result, sat, start, tic, channel, code_len, fs):
    count, first, table = tic
    entry = table[channel]
    first_period = int(np.floor(sat.position(start / fs) / code_len))
    replica = entry.epoch * code_len + ((entry.chip << 32) + entry.frac) / 2 ** 32
    return replica - (sat.position(first / fs) - first_period * code_len)


def test_e1c_secondary_sync():
    result, sat, start = e1c_scenario(0.15, 1.0, math.floor(0.8 * 2 ** 15))
    names = [name for _, name, _ in result.events]
    assert "SEC_SYNC" in names and "PHASE_LOCK" in names and "LOSS_OF_LOCK" not in names
    run = result.runs[0]
    first_period = int(np.floor(sat.position(start / E1_FS) / 4092))
    assert run.sync.polarity == 1 and run.sync.pos0 == (first_period + run.sync.epoch0) % 25
    assert all(i.four_quadrant for i in result.intervals if i.last_epoch >= run.sync.epoch0)
    assert abs(code_error_at_tic(result, sat, start, result.tics[-1], 4, 4092, E1_FS)) < 0.15


def test_bump_jump_from_side_peak():
    # Tracking from the start, so that bump jumping runs from the first interval on
    result, sat, start = e1c_scenario(0.5, 0.6, -32768)
    steps = [u for u in result.updates if u.step]
    assert [u.step for u in steps] == [-1]
    assert abs(code_error_at_tic(result, sat, start, result.tics[0], 4, 4092, E1_FS) - 0.5) < 0.05
    assert abs(code_error_at_tic(result, sat, start, result.tics[-1], 4, 4092, E1_FS)) < 0.1

    # The stepped epoch lasts half a chip longer, and every cut follows the replayed NCO
    cuts = replay_cuts(result, start, 4092)
    assert all(cuts[r.epoch] == r.cut_sample for r in result.records)
    target = steps[0].target
    longer = cuts[target] - cuts[target - 1]
    normal = cuts[target - 1] - cuts[target - 2]
    assert abs((longer - normal) - 2) <= 1


def test_weil_pilot_secondary_sync():
    # An L1C-like pilot: Weil code of the 10,223 table, BOC, a seeded 1,800-chip secondary code
    rng = np.random.default_rng(41)
    cfg = ChannelConfig(source=1, boc=1, pilot=1, table=1, sec_slot=3, code_len=10230, weil_index=5111,
                        weil_pos=412, sec_len=1800, sec_errors=3, bit_len=1, coh=2, near=4, far=8, epoch_ms=10,
                        aid=round(2 ** 32 / 1540))
    chips = sources.channel_chips(cfg, None, [0, 10223])
    secondary = rng.integers(0, 2, 1800).astype(np.uint8)
    sat = signal.Satellite(chips=chips, code_phase=7000.2 + 10230 * 1234, doppler=2500.0, secondary=secondary,
                           boc=True, carrier_phase=0.7, cn0=50.0)
    samples = signal.make_samples(int(0.8 * E1_FS), E1_FS, [sat], seed=5)
    start = 2000
    ops = [Op(0, "W", REG["RATE"], 1), Op(0, "W", REG["TIC_PERIOD"], 310),
           Op(0, "W", REG["TABLE_BUILD"], 1 << 16 | 10223)]
    ops += program.lock_ops(0, pl_shift=3, cn0_log2=3, loss_count=30, lock=math.floor(0.8 * 2 ** 15), loss=-32768,
                            cn0_thresh=0)
    ops += program.profile_ops(0, 0, program.loop_profile(E1_FS, 10, 4, pll_hz=10.0, fll_hz=4.0, dll_hz=1.0))
    ops += [Op(1, "W", engine.SECCODE_BASE + 256 * 3 + 4 * i, w)
            for i, w in enumerate(sources.chips_to_words(secondary, 64))]
    word = program.code_word(1.023e6 * (1 + (sat.doppler + 10.0) / signal.L1_HZ), E1_FS)
    phase = int(round(((sat.position(start / E1_FS) + 0.1) % 10230) * 2 ** 32))
    cfg.carr_word = program.carrier_word(sat.doppler + 10.0, E1_FS)
    cfg.code_word_frac, cfg.code_word_int = word & 0xFFFF_FFFF, word >> 32
    cfg.start_chip, cfg.start_frac, cfg.start_sample = phase >> 32, phase & 0xFFFF_FFFF, start
    ops += program.config_ops(10, 6, cfg) + [program.start_op(1000, 6)]
    result = Engine(channels=8).run(samples, ops)
    assert all(code == 0 for _, code, _ in result.responses)
    assert "SEC_SYNC" in [name for _, name, _ in result.events]
    run = result.runs[0]
    first_period = int(np.floor(sat.position(start / E1_FS) / 10230))
    assert run.sync.polarity == 1 and run.sync.pos0 == (first_period + run.sync.epoch0) % 1800


def test_data_with_secondary_code():
    # A B1I-like data channel: 2,046-chip LFSR code at 2.046 Mcps, seeded 20-chip secondary code, a bit a period
    rng = np.random.default_rng(51)
    secondary = rng.integers(0, 2, 20).astype(np.uint8)
    bits = rng.integers(0, 2, 100)
    cfg = ChannelConfig(source=0, code_len=2046, lfsr_a_taps=0x402, lfsr_a_init=0x7FF, lfsr_a_out=0x400,
                        sec_slot=1, sec_len=20, sec_errors=1, bit_len=20, coh=10, near=8, far=16, epoch_ms=1,
                        aid=round(2.046e6 / signal.L1_HZ * 2 ** 32))
    chips = sources.channel_chips(cfg, None, None)
    sat = signal.Satellite(chips=chips, chip_rate=2.046e6, code_phase=1500.6 + 2046 * 13, doppler=-900.0,
                           bits=bits, bit_periods=20, secondary=secondary, carrier_phase=0.2, cn0=50.0)
    samples = signal.make_samples(int(1.0 * E1_FS), E1_FS, [sat], seed=52)
    start = 3000
    ops = [Op(0, "W", REG["RATE"], 1), Op(0, "W", REG["TIC_PERIOD"], 31)]
    ops += program.lock_ops(0, pl_shift=4, cn0_log2=5, loss_count=50, lock=math.floor(0.8 * 2 ** 15),
                            loss=math.floor(0.3 * 2 ** 15), cn0_thresh=0)
    ops += program.profile_ops(0, 0, program.loop_profile(E1_FS, 1, 8, pll_hz=20.0, fll_hz=15.0, dll_hz=4.0))
    ops += program.profile_ops(0, 1, program.loop_profile(E1_FS, 1, 8, pll_hz=15.0, fll_hz=4.0, dll_hz=1.0))
    ops += [Op(1, "W", engine.SECCODE_BASE + 256 + 4 * i, w) for i, w in enumerate(sources.chips_to_words(secondary, 64))]
    word = program.code_word(2.046e6 * (1 + (sat.doppler + 60.0) / signal.L1_HZ), E1_FS)
    phase = int(round(((sat.position(start / E1_FS) - 0.3) % 2046) * 2 ** 32))
    cfg.carr_word = program.carrier_word(sat.doppler + 60.0, E1_FS)
    cfg.code_word_frac, cfg.code_word_int = word & 0xFFFF_FFFF, word >> 32
    cfg.start_chip, cfg.start_frac, cfg.start_sample = phase >> 32, phase & 0xFFFF_FFFF, start
    ops += program.config_ops(10, 0, cfg) + [program.start_op(11, 0)]
    result = Engine(channels=4).run(samples, ops)
    assert all(code == 0 for _, code, _ in result.responses)
    names = [name for _, name, _ in result.events]
    assert "SEC_SYNC" in names and "PHASE_LOCK" in names and "BIT_SYNC" not in names
    run = result.runs[0]
    first_period = int(np.floor(sat.position(start / E1_FS) / 2046))
    assert run.sync.pos0 == (first_period + run.sync.epoch0) % 20
    assert result.data_words
    for data in result.data_words:
        got = [(data.bits >> j) & 1 for j in range(32)]
        last_bit = (first_period + data.epoch) // 20
        expected = [int(bits[last_bit - 31 + j]) for j in range(32)]
        # The window that found sync also held a data bit, so the polarity is the bit's or its opposite
        assert got == expected or got == [1 - b for b in expected]


# Case folder

def test_case_folder_regenerates(tmp_path):
    import gen_trk_cases
    folder = tmp_path / "trk_ca_short"
    gen_trk_cases.write_ca_short(str(folder))
    for name in ("samples.hex", "stimulus.txt", "expected.txt"):
        with open(os.path.join(CASE_DIR, name)) as committed, open(folder / name) as fresh:
            assert committed.read() == fresh.read(), name
    samples, stimulus, expected = cases.read_case(str(folder))
    assert samples.size == int(0.032 * FS)
    assert sum(line.startswith("RECORD") for line in expected) > 20


@pytest.mark.parametrize("name", ["trk_top_several", "trk_top_full", "trk_top_few_1", "trk_top_few_2",
                                  "trk_top_few_3", "trk_top_formal",
                                  "trk_top_code_rams", "trk_top_readback", "trk_top_control", "trk_top_stop_release",
                                  "trk_top_tic",
                                  "trk_top_reset", "trk_top_race", "trk_top_fifo", "trk_top_overrun",
                                  "trk_top_overload", "trk_top_traffic_1", "trk_top_traffic_2"])
def test_top_case_folders_regenerate(tmp_path, name):
    import gen_trk_cases
    folder = tmp_path / name
    gen_trk_cases.WRITERS[name](str(folder))
    committed = os.path.join(os.path.dirname(CASE_DIR), name)
    for file_name in ("samples.hex", "stimulus.txt", "expected.txt"):
        with open(os.path.join(committed, file_name)) as old, open(folder / file_name) as fresh:
            assert old.read() == fresh.read(), f"{name}/{file_name}"
