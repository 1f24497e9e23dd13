"""Synthetic captures in the engine's 4-bit sample format."""

import numpy as np

from .dsp import SUBCARRIER_QUARTERS

L1_HZ = 1575.42e6
SUBCARRIER_NAMES = {None: 0, "none": 0, "sine": 1, "cosine": 2}


def quantize(values):
    """Two bits per component, magnitude 3 at or above one noise standard deviation."""
    def component(x):
        sign = (x < 0).astype(np.uint8)
        magnitude = (np.abs(x) >= 1.0).astype(np.uint8)
        return magnitude | sign << 1

    return (component(values.real) | component(values.imag) << 2).astype(np.uint8)


def make_samples(n, fs_hz, chips, chip_rate_hz, code_phase_chips, doppler_hz, cn0_dbhz, seed,
                 subcarrier=None, carrier_hz=0.0, amplitude=None):
    """Signal plus complex white noise, quantized to 4-bit samples.

    The code phase is the chip position at sample 0, so a window starting at sample 0
    peaks at the branch of phase 2 x code_phase_chips. Noise is scaled to a standard
    deviation of 1 per component. Without cn0_dbhz the signal is noise-free and, unless
    amplitude is given, strong enough that every component quantizes to magnitude 3.
    """
    rng = np.random.default_rng(seed)
    chips = np.asarray(chips, dtype=np.int64)
    sub = SUBCARRIER_NAMES.get(subcarrier, subcarrier)
    index = np.arange(n, dtype=np.float64)

    rate = chip_rate_hz * (1.0 + doppler_hz / L1_HZ)
    position = code_phase_chips + index * (rate / fs_hz)
    code = 1 - 2 * chips[np.floor(position).astype(np.int64) % chips.size]
    quarter = np.floor(4.0 * position).astype(np.int64) % 4
    code = code * SUBCARRIER_QUARTERS[sub][quarter]

    start_phase = rng.uniform(0.0, 2.0 * np.pi)
    carrier = np.exp(1j * (2.0 * np.pi * (doppler_hz + carrier_hz) * index / fs_hz + start_phase))

    if amplitude is None:
        amplitude = 1e6 if cn0_dbhz is None else np.sqrt(2.0 * 10.0 ** (cn0_dbhz / 10.0) / fs_hz)
    values = amplitude * code * carrier
    if cn0_dbhz is not None:
        values = values + rng.standard_normal(n) + 1j * rng.standard_normal(n)
    return quantize(values)
