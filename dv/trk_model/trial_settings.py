"""Loop profiles, lock settings and channel fields that the loop trials program."""

import dataclasses
import math

from mrj_trk_model import program

CA_PULL_IN, CA_TRACK, E1C_PULL_IN, E1C_TRACK = range(4)
CA_NEAR = 8
E1C_NEAR = 4


@dataclasses.dataclass(frozen=True)
class Profile:
    """Noise bandwidths in hertz, and the PLL's rate state as a fraction of a full third-order loop."""
    pll: float
    rate: float = 0.2
    fll: float = 0.0
    dll: float = 0.0


@dataclasses.dataclass(frozen=True)
class Settings:
    ca_pull_in: Profile
    ca_track: Profile
    e1c_pull_in: Profile
    e1c_track: Profile
    ca_coh: int = 10
    e1c_coh: int = 5
    bit_count: int = 20
    bit_margin: int = 10
    sec_errors: int = 3

    # LOCK_CFG, LOCK_THRESH and CN0_THRESH are global, so C/A and E1C share them
    pl_shift: int = 3
    cn0_log2: int = 4
    loss_count: int = 20
    lock: float = 0.65
    loss: float = 0.25
    cn0_thresh: float = 0.0


FIRST = Settings(
    ca_pull_in=Profile(pll=20.0, fll=10.0, dll=8.0),
    ca_track=Profile(pll=20.0, dll=0.5),
    e1c_pull_in=Profile(pll=15.0, fll=8.0, dll=12.0),
    e1c_track=Profile(pll=15.0, dll=1.0))

# C/A intervals of 5 ms after bit sync let a narrower tracking PLL stay stable with its update two epochs late,
# and the longer loss count rides out a single half-cycle slip at 30 dB-Hz. E1C tracks on 8 ms intervals after
# secondary sync, because with 20 ms intervals some channels that synced early never reached phase lock.
SECOND = dataclasses.replace(FIRST, ca_track=Profile(pll=17.5, dll=0.5), ca_coh=5, e1c_coh=2, loss_count=40)

SETS = {"first": FIRST, "second": SECOND}


def override(settings, assignments):
    """Settings with NAME=VALUE or PROFILE.FIELD=VALUE assignments applied, for tuning runs."""
    for assignment in assignments:
        name, value = assignment.split("=", 1)
        if "." in name:
            profile, field = name.split(".", 1)
            changed = dataclasses.replace(getattr(settings, profile), **{field: float(value)})
            settings = dataclasses.replace(settings, **{profile: changed})
        else:
            kind = type(getattr(settings, name))
            settings = dataclasses.replace(settings, **{name: kind(float(value)) if kind is int else kind(value)})
    return settings


def profile_words(profile, fs_hz, epoch_ms, near, boc):
    return program.tuned_profile(fs_hz, epoch_ms, near, pll_hz=profile.pll, rate=profile.rate, fll_hz=profile.fll,
                                 dll_hz=profile.dll, boc=boc)


def setup_ops(settings, rate, tic_period=0):
    """Rate, TIC period, lock settings and the four profiles at time 0."""
    fs = program.RATE_HZ[rate]
    ops = [program.Op(0, "W", program.REG["RATE"], rate), program.Op(0, "W", program.REG["TIC_PERIOD"], tic_period)]
    ops += program.lock_ops(0, pl_shift=settings.pl_shift, cn0_log2=settings.cn0_log2,
                            loss_count=settings.loss_count, lock=math.floor(settings.lock * 2 ** 15),
                            loss=math.floor(settings.loss * 2 ** 15), cn0_thresh=round(settings.cn0_thresh * 8))
    profiles = [
        (CA_PULL_IN, settings.ca_pull_in, 1, CA_NEAR, False),
        (CA_TRACK, settings.ca_track, 1, CA_NEAR, False),
        (E1C_PULL_IN, settings.e1c_pull_in, 4, E1C_NEAR, True),
        (E1C_TRACK, settings.e1c_track, 4, E1C_NEAR, True),
    ]
    for index, profile, epoch_ms, near, boc in profiles:
        ops += program.profile_ops(0, index, profile_words(profile, fs, epoch_ms, near, boc))
    return ops


def ca_config(settings, prn, fs_hz, doppler_hz, code_phase_chips, start_sample):
    return program.ca_config(prn, fs_hz, doppler_hz, code_phase_chips, start_sample, coh=settings.ca_coh,
                             bit_count=settings.bit_count, bit_margin=settings.bit_margin, near=CA_NEAR,
                             pull_in=CA_PULL_IN, track=CA_TRACK)


def e1c_config(settings, fs_hz, doppler_hz, code_phase_chips, start_sample):
    cfg = program.e1c_config(fs_hz, doppler_hz, code_phase_chips, start_sample)
    return dataclasses.replace(cfg, coh=settings.e1c_coh, sec_errors=settings.sec_errors, near=E1C_NEAR,
                               pull_in=E1C_PULL_IN, track=E1C_TRACK)
