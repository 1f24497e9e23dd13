"""Register writes that firmware makes: loop coefficients, channel configurations, starts and stops."""

import math

from . import sources
from .config import ChannelConfig
from .engine import CONFIG_BASE, MEMCODE_BASE, PROFILE_BASE, REG, SECCODE_BASE, Op

L1_HZ = 1575.42e6
CA_CHIP_RATE = 1.023e6
RATE_HZ = {0: 20.46e6, 1: 4.092e6, 2: 2.046e6}


def coefficient(value):
    """Mantissa and shift of m x 2^-s nearest to value, with the most mantissa bits."""
    if value <= 0:
        return (0, 0)
    shift = 63
    while shift > 0 and round(value * 2 ** shift) >= 1 << 16:
        shift -= 1
    return (min(round(value * 2 ** shift), 0xFFFF), shift)


def loop_profile(fs_hz, epoch_ms, near, pll_hz=0.0, fll_hz=0.0, dll_hz=0.0, pll_order=3, fll_order=2):
    """Seven coefficients of a second- or third-order PLL, a first- or second-order FLL and a first-order DLL."""
    scale = 2.0 ** 32 / fs_hz
    epoch = epoch_ms * 1e-3

    # Usual designs: wp = B / 0.7845, a3 = 1.1, b3 = 2.4 and wf = B / 0.53, a2 = 1.414
    wp = pll_hz / 0.7845
    wf = fll_hz / 0.53
    values = [
        2.4 * wp * scale * 2.0 ** -16,
        1.1 * wp * wp * epoch * scale * 2.0 ** -16,
        wp ** 3 * epoch * epoch * scale * 2.0 ** -16 if pll_order == 3 else 0.0,
        1.414 * wf * scale * 2.0 ** -16,
        wf * wf * epoch * scale * 2.0 ** -16 if fll_order == 2 else 0.0,
        (1 - near / 16) * 4 * dll_hz * scale * 2.0 ** -15,
        0.0,
    ]
    return [coefficient(v) for v in values]


def carrier_word(freq_hz, fs_hz):
    return int(round(freq_hz / fs_hz * 2.0 ** 32)) & 0xFFFF_FFFF


def code_word(chip_rate_hz, fs_hz):
    return int(round(chip_rate_hz / fs_hz * 2.0 ** 32))


def ca_config(prn, fs_hz, doppler_hz, code_phase_chips, start_sample, **fields):
    """C/A channel at the given Doppler estimate and code phase (chips) of the start sample."""
    rate = CA_CHIP_RATE * (1.0 + doppler_hz / L1_HZ)
    word = code_word(rate, fs_hz)
    phase = int(round((code_phase_chips % 1023) * 2.0 ** 32)) % (1023 << 32)
    values = dict(
        source=0, code_len=1023, bit_len=20, coh=1, bit_count=8, bit_margin=4, near=8, far=16,
        pull_in=0, track=1, epoch_ms=1, aid=round(2.0 ** 32 / 1540),
        carr_word=carrier_word(doppler_hz, fs_hz), code_word_frac=word & 0xFFFF_FFFF,
        code_word_int=word >> 32, start_chip=phase >> 32, start_frac=phase & 0xFFFF_FFFF,
        start_sample=start_sample)
    for name, value in sources.ca_lfsr(prn).items():
        values[name] = value
    values.update(fields)
    return ChannelConfig(**values)


def profile_ops(time, index, profile):
    return [Op(time, "W", PROFILE_BASE + 32 * index + 4 * j, shift << 16 | mantissa)
            for j, (mantissa, shift) in enumerate(profile)]


def config_ops(time, channel, cfg):
    return [Op(time, "W", CONFIG_BASE + 128 * channel + offset, value) for offset, value in cfg.words()]


def start_op(time, channel):
    return Op(time, "W", REG["CH_CMD"], 1 << 8 | channel)


def stop_op(time, channel):
    return Op(time, "W", REG["CH_CMD"], 1 << 9 | channel)


def lock_ops(time, pl_shift, cn0_log2, loss_count, lock, loss, cn0_thresh):
    return [
        Op(time, "W", REG["LOCK_CFG"], pl_shift | cn0_log2 << 4 | loss_count << 8),
        Op(time, "W", REG["LOCK_THRESH"], (lock & 0xFFFF) | (loss & 0xFFFF) << 16),
        Op(time, "W", REG["CN0_THRESH"], cn0_thresh),
    ]


def ca_setup(rate, tic_period=0):
    """Rate, lock settings and two C/A profiles (pull-in 0, tracking 1) at time 0."""
    fs = RATE_HZ[rate]
    ops = [Op(0, "W", REG["RATE"], rate), Op(0, "W", REG["TIC_PERIOD"], tic_period)]
    ops += lock_ops(0, pl_shift=4, cn0_log2=5, loss_count=50, lock=math.floor(0.8 * 2 ** 15),
                    loss=math.floor(0.3 * 2 ** 15), cn0_thresh=0)
    ops += profile_ops(0, 0, loop_profile(fs, 1, 8, pll_hz=18.0, fll_hz=25.0, dll_hz=4.0, pll_order=2, fll_order=1))
    ops += profile_ops(0, 1, loop_profile(fs, 1, 8, pll_hz=15.0, dll_hz=1.0))
    return ops


# Tuned profiles for the loop trials

CA_PULL_IN, CA_TRACK, E1C_PULL_IN, E1C_TRACK = range(4)
E1C_CODE_LEN = 4092
E1C_SECONDARY_LEN = 25


def code_slope(near, boc):
    """Chips of code error per unit of the early-minus-late discriminator D in its linear range."""
    spacing = near / 16
    if boc:
        # BOC(1,1) falls three times as fast as BPSK around its peak
        return (1 - 3 * spacing) / 3
    return 1 - spacing


def tuned_profile(fs_hz, epoch_ms, near, pll_hz, rate=0.0, fll_hz=0.0, dll_hz=0.0, boc=False):
    """Second-order PLL with an optional slow rate state, first-order FLL and first-order DLL.

    Each loop is given by its noise bandwidth in hertz. The rate state gets rate x wn^3 Te^2, so that
    0.2 removes the lag of a Doppler ramp within a second without the ringing of a full third-order loop.
    """
    words_per_hz = 2.0 ** 32 / fs_hz
    epoch = epoch_ms * 1e-3
    wn = pll_hz / 0.53
    pll = [1.414 * wn, wn ** 2 * epoch, rate * wn ** 3 * epoch ** 2]

    # The FLL feeds the frequency state only, which it shares with the PLL
    fll = [4 * fll_hz, 0.0]
    carrier = [v * words_per_hz * 2.0 ** -16 for v in pll + fll]
    code = code_slope(near, boc) * 4 * dll_hz * words_per_hz * 2.0 ** -15
    return [coefficient(v) for v in carrier + [code, 0.0]]


def trial_lock_ops(time):
    """Lock settings shared by the C/A and E1C channels of the trials."""
    return lock_ops(time, pl_shift=3, cn0_log2=4, loss_count=20, lock=math.floor(0.65 * 2 ** 15),
                    loss=math.floor(0.25 * 2 ** 15), cn0_thresh=0)


def trial_setup(rate, tic_period=0):
    """Rate, lock settings and the four tuned profiles at time 0."""
    fs = RATE_HZ[rate]
    ops = [Op(0, "W", REG["RATE"], rate), Op(0, "W", REG["TIC_PERIOD"], tic_period)]
    ops += trial_lock_ops(0)
    ops += profile_ops(0, CA_PULL_IN, tuned_profile(fs, 1, 8, pll_hz=20.0, rate=0.2, fll_hz=10.0, dll_hz=8.0))
    ops += profile_ops(0, CA_TRACK, tuned_profile(fs, 1, 8, pll_hz=20.0, rate=0.2, dll_hz=0.5))
    ops += profile_ops(0, E1C_PULL_IN,
                       tuned_profile(fs, 4, 4, pll_hz=15.0, rate=0.2, fll_hz=8.0, dll_hz=12.0, boc=True))
    ops += profile_ops(0, E1C_TRACK, tuned_profile(fs, 4, 4, pll_hz=15.0, rate=0.2, dll_hz=1.0, boc=True))
    return ops


def ca_trial_config(prn, fs_hz, doppler_hz, code_phase_chips, start_sample):
    """C/A channel on the tuned profiles, with bit sync held back until the loop has settled."""
    return ca_config(prn, fs_hz, doppler_hz, code_phase_chips, start_sample, coh=10, bit_count=20,
                     bit_margin=10, pull_in=CA_PULL_IN, track=CA_TRACK)


def e1c_config(fs_hz, doppler_hz, code_phase_chips, start_sample, mem_slot=0, sec_slot=0):
    """E1C-like pilot: memory code with BOC, 25-chip secondary code, 4 ms epochs."""
    rate = CA_CHIP_RATE * (1.0 + doppler_hz / L1_HZ)
    word = code_word(rate, fs_hz)
    phase = int(round((code_phase_chips % E1C_CODE_LEN) * 2.0 ** 32)) % (E1C_CODE_LEN << 32)
    return ChannelConfig(
        source=2, boc=1, pilot=1, mem_slot=mem_slot, sec_slot=sec_slot, code_len=E1C_CODE_LEN,
        sec_len=E1C_SECONDARY_LEN, sec_errors=3, bit_len=1, coh=5, near=4, far=8, pull_in=E1C_PULL_IN,
        track=E1C_TRACK, epoch_ms=4, bump_window=20, bump_count=12, aid=round(2.0 ** 32 / 1540),
        carr_word=carrier_word(doppler_hz, fs_hz), code_word_frac=word & 0xFFFF_FFFF, code_word_int=word >> 32,
        start_chip=phase >> 32, start_frac=phase & 0xFFFF_FFFF, start_sample=start_sample)


def code_ops(time, mem_slot, chips, sec_slot, secondary):
    """Writes of a memory code and a secondary code into their slots."""
    ops = [Op(time, "W", MEMCODE_BASE + 512 * mem_slot + 4 * i, word)
           for i, word in enumerate(sources.chips_to_words(chips, 128))]
    ops += [Op(time, "W", SECCODE_BASE + 256 * sec_slot + 4 * i, word)
            for i, word in enumerate(sources.chips_to_words(secondary, 64))]
    return ops
