"""Bit-true reference model of the acquisition engine."""

from . import codes, signal
from .engine import Peak, Result, run_job, STATUS_DONE, STATUS_ABORTED, STATUS_BAD_WINDOW, STATUS_NO_CAPTURE
from .job import Job, ERR_NONE, ERR_QUEUE_FULL, ERR_FIELD, ERR_CODE_STEP


def carrier_word(freq_hz, fs_hz):
    """Carrier word that wipes off a carrier of freq_hz, modulo 2^32."""
    return int(round(freq_hz / fs_hz * 2.0 ** 32)) % (1 << 32)


def code_word(chip_rate_hz, fs_hz):
    """Code word that steps chip_rate_hz / fs_hz chips, that is four times as many quarters, a sample."""
    return int(round(chip_rate_hz / fs_hz * 2.0 ** 32))


__all__ = [
    "Job", "Result", "Peak", "run_job", "codes", "signal", "carrier_word", "code_word",
    "STATUS_DONE", "STATUS_ABORTED", "STATUS_BAD_WINDOW", "STATUS_NO_CAPTURE",
    "ERR_NONE", "ERR_QUEUE_FULL", "ERR_FIELD", "ERR_CODE_STEP",
]
