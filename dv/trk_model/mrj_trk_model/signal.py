"""Synthetic tracking scenarios: satellites with Doppler, Doppler rate, data bits and secondary codes."""

from dataclasses import dataclass
from typing import Optional

import numpy as np

from .sources import acq_signal

L1_HZ = 1575.42e6


@dataclass
class Satellite:
    chips: np.ndarray
    chip_rate: float = 1.023e6
    code_phase: float = 0.0
    doppler: float = 0.0
    doppler_rate: float = 0.0
    carrier_phase: float = 0.0
    bits: Optional[np.ndarray] = None
    bit_periods: int = 20
    secondary: Optional[np.ndarray] = None
    boc: bool = False
    cn0: Optional[float] = None
    carrier_hz: float = L1_HZ
    offset_hz: float = 0.0

    def position(self, t):
        """Code position in chips since chip 0 of period 0 at time t in seconds."""
        return self.code_phase + self.chip_rate * (
            t + (self.doppler * t + 0.5 * self.doppler_rate * t * t) / self.carrier_hz)

    def period(self, t):
        return np.floor(self.position(t) / self.chips.size).astype(np.int64)

    def frequency(self, t):
        return self.doppler + self.doppler_rate * t


def make_samples(count, fs_hz, satellites, seed=0, noise=True):
    """4-bit samples of the satellites' sum, with unit noise per component when noise is on."""
    rng = np.random.default_rng(seed)
    t = np.arange(count, dtype=np.float64) / fs_hz
    values = np.zeros(count, dtype=np.complex128)
    for sat in satellites:
        position = sat.position(t)
        size = sat.chips.size
        chip_index = np.floor(position).astype(np.int64)
        code = 1.0 - 2.0 * sat.chips[chip_index % size]
        period = chip_index // size
        if sat.boc:
            code = np.where(position - chip_index >= 0.5, -code, code)
        if sat.bits is not None:
            bits = np.asarray(sat.bits)
            code = code * (1.0 - 2.0 * bits[(period // sat.bit_periods) % bits.size])
        if sat.secondary is not None:
            secondary = np.asarray(sat.secondary)
            code = code * (1.0 - 2.0 * secondary[period % secondary.size])
        # The offset moves the carrier only, as a front end does for a GLONASS FDMA channel
        phase = sat.carrier_phase + (sat.offset_hz + sat.doppler) * t + 0.5 * sat.doppler_rate * t * t
        if sat.cn0 is None:
            amplitude = 1e3
        else:
            amplitude = np.sqrt(2.0 * 10.0 ** (sat.cn0 / 10.0) / fs_hz)
        values += amplitude * code * np.exp(2j * np.pi * phase)
    if noise:
        values += rng.standard_normal(count) + 1j * rng.standard_normal(count)
    return acq_signal.quantize(values)
