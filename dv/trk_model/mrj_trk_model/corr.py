"""Carrier and code NCOs, the five taps and the epoch cut of one channel run."""

import numpy as np

from . import arith

# Sector table of the acquisition engine's carrier wipe-off
COS_TABLE = np.array([2, 1, -1, -2, -2, -1, 1, 2], dtype=np.int64)
SIN_TABLE = np.array([1, 2, 2, 1, -1, -2, -2, -1], dtype=np.int64)

SUM_WIDTH = 22
TAP_NAMES = ("VE", "E", "P", "L", "VL")
M64 = (1 << 64) - 1


def decode_samples(samples):
    samples = np.asarray(samples, dtype=np.int64)

    def component(bits):
        value = np.where(bits & 1, 3, 1)
        return np.where(bits & 2, -value, value)

    return component(samples & 3), component((samples >> 2) & 3)


def tap_offsets(near, far):
    return (far, near, 0, -near, -far)


class Record:
    __slots__ = ("channel", "tag", "epoch", "sums", "cut_sample")

    def __init__(self, channel, tag, epoch, sums, cut_sample):
        self.channel = channel
        self.tag = tag
        self.epoch = epoch
        self.sums = sums
        self.cut_sample = cut_sample

    def line(self):
        values = " ".join(f"{i} {q}" for i, q in self.sums)
        return f"RECORD {self.channel} {self.tag} {self.epoch} {self.cut_sample} {values}"


class NcoState:
    """Channel state at the first sample of the current epoch."""

    def __init__(self, carr_word, code_word, start_chip, start_frac):
        self.phase = 0
        self.carr_word = carr_word & arith.M32
        self.code_word = code_word
        self.code_phase = (start_chip << 32) + start_frac
        self.epoch = 0

    def carr_signed(self):
        return arith.wrap_signed(self.carr_word, 32)

    def at(self, offset):
        """Carrier phase and code phase of the sample offset samples into the epoch."""
        return ((self.phase + offset * self.carr_signed()) & M64,
                self.code_phase + offset * self.code_word)


def epoch_length(code_phase, code_word, code_len):
    """Samples from one with phase code_phase to the first that crosses the period end."""
    return -((code_phase - (code_len << 32)) // code_word)


def correlate(i_val, q_val, nco, count, chips, offsets, boc):
    """Five tap sums over count samples of one epoch, wrapped to 22 bits."""
    k = np.arange(count, dtype=np.int64)
    phase = (np.int64(nco.phase & arith.M32) + k * np.int64(nco.carr_word)) & np.int64(arith.M32)
    sector = phase >> 29
    cos = COS_TABLE[sector]
    sin = SIN_TABLE[sector]
    i_mix = i_val * cos + q_val * sin
    q_mix = q_val * cos - i_val * sin

    code_len = chips.size
    prompt = np.int64(nco.code_phase) + k * np.int64(nco.code_word)
    sums = []
    for offset in offsets:
        tap = prompt + np.int64(offset << 28)
        replica = 1 - 2 * chips[(tap >> 32) % code_len].astype(np.int64)
        if boc:
            replica = np.where((tap >> 31) & 1, -replica, replica)
        sums.append((arith.wrap_signed(int(np.dot(i_mix, replica)), SUM_WIDTH),
                     arith.wrap_signed(int(np.dot(q_mix, replica)), SUM_WIDTH)))
    return sums
