"""Code chips of a channel from its LFSR pair, Weil code or memory-code slot, and secondary codes."""

import os
import sys
from types import SimpleNamespace

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from mrj_model import codes as acq_codes  # noqa: E402
from mrj_model import signal as acq_signal  # noqa: E402

SOURCE_LFSR = 0
SOURCE_WEIL = 1
SOURCE_MEMORY = 2


def slot_chips(words, count):
    """Chip n is bit n mod 32 of word n div 32, or None when a word in use was never written."""
    words = words[:(count + 31) // 32]
    if any(word is None for word in words):
        return None
    words = np.asarray(words, dtype=np.uint64)
    bits = (words[:, None] >> np.arange(32, dtype=np.uint64)[None, :]) & np.uint64(1)
    return bits.reshape(-1)[:count].astype(np.uint8)


def chips_to_words(chips, word_count):
    words = [0] * word_count
    for n, chip in enumerate(chips):
        if chip:
            words[n // 32] |= 1 << (n % 32)
    return words


def channel_chips(cfg, memcode_slots, table_primes):
    """c(n) for n below C as 0/1 values."""
    if cfg.source == SOURCE_LFSR:
        job = SimpleNamespace(
            code_len=cfg.code_len,
            lfsr_a_taps=cfg.lfsr_a_taps, lfsr_a_init=cfg.lfsr_a_init,
            lfsr_a_out=cfg.lfsr_a_out, lfsr_a_short=cfg.lfsr_a_short,
            lfsr_b_taps=cfg.lfsr_b_taps, lfsr_b_init=cfg.lfsr_b_init,
            lfsr_b_out=cfg.lfsr_b_out, lfsr_b_short=cfg.lfsr_b_short)
        return acq_codes.lfsr_chips(job)
    if cfg.source == SOURCE_WEIL:
        job = SimpleNamespace(code_len=cfg.code_len, weil_prime=table_primes[cfg.table],
                              weil_index=cfg.weil_index, weil_pos=cfg.weil_pos, weil_mode=cfg.truncate)
        return acq_codes.weil_chips(job)
    return slot_chips(memcode_slots[cfg.mem_slot], cfg.code_len)


ca_lfsr = acq_codes.ca_lfsr
ca_chips = acq_codes.ca_chips
