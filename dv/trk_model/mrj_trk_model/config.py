"""Channel configuration window, its fields and the start checks."""

from dataclasses import dataclass, fields

# Register offset, then (field, low bit, width) for each field of the channel window
CHANNEL_FIELDS = {
    0x00: (("source", 0, 2), ("boc", 2, 1), ("pilot", 3, 1), ("truncate", 4, 1), ("table", 5, 1),
           ("mem_slot", 8, 4), ("sec_slot", 12, 3)),
    0x04: (("code_len", 0, 14),),
    0x08: (("lfsr_a_taps", 0, 14), ("lfsr_a_init", 16, 14)),
    0x0C: (("lfsr_a_out", 0, 14), ("lfsr_a_short", 16, 14)),
    0x10: (("lfsr_b_taps", 0, 14), ("lfsr_b_init", 16, 14)),
    0x14: (("lfsr_b_out", 0, 14), ("lfsr_b_short", 16, 14)),
    0x18: (("weil_index", 0, 14), ("weil_pos", 16, 14)),
    0x1C: (("sec_len", 0, 12), ("sec_errors", 16, 5)),
    0x20: (("bit_len", 0, 5), ("coh", 8, 5), ("bit_count", 16, 8), ("bit_margin", 24, 8)),
    0x24: (("near", 0, 5), ("far", 8, 5)),
    0x28: (("pull_in", 0, 2), ("track", 4, 2), ("epoch_ms", 8, 5)),
    0x2C: (("bump_window", 0, 8), ("bump_count", 8, 8)),
    0x30: (("aid", 0, 24),),
    0x34: (("carr_word", 0, 32),),
    0x38: (("code_word_frac", 0, 32),),
    0x3C: (("code_word_int", 0, 1),),
    0x40: (("start_chip", 0, 14),),
    0x44: (("start_frac", 0, 32),),
    0x48: (("start_sample", 0, 32),),
}

CODE_LEN_MIN = 128
CODE_LEN_MAX = 16383
MEMORY_CODE_MAX = 4096
SECONDARY_MAX = 2048
CLAMP_SHIFT = 10
CHIPS_PER_CLOCK_LFSR = 5 << 31
CHIPS_PER_CLOCK_OTHER = 3 << 31


@dataclass
class ChannelConfig:
    source: int = 0
    boc: int = 0
    pilot: int = 0
    truncate: int = 0
    table: int = 0
    mem_slot: int = 0
    sec_slot: int = 0
    code_len: int = 1023
    lfsr_a_taps: int = 0
    lfsr_a_init: int = 0
    lfsr_a_out: int = 0
    lfsr_a_short: int = 0
    lfsr_b_taps: int = 0
    lfsr_b_init: int = 0
    lfsr_b_out: int = 0
    lfsr_b_short: int = 0
    weil_index: int = 0
    weil_pos: int = 0
    sec_len: int = 0
    sec_errors: int = 0
    bit_len: int = 20
    coh: int = 1
    bit_count: int = 0
    bit_margin: int = 0
    near: int = 8
    far: int = 16
    pull_in: int = 0
    track: int = 1
    epoch_ms: int = 1
    bump_window: int = 0
    bump_count: int = 0
    aid: int = 0
    carr_word: int = 0
    code_word_frac: int = 0
    code_word_int: int = 0
    start_chip: int = 0
    start_frac: int = 0
    start_sample: int = 0

    @property
    def code_word(self):
        return self.code_word_int << 32 | self.code_word_frac

    def words(self):
        """Register offset and value of every word of the window."""
        result = []
        for offset, layout in CHANNEL_FIELDS.items():
            value = 0
            for name, low, width in layout:
                value |= (getattr(self, name) & ((1 << width) - 1)) << low
            result.append((offset, value))
        return result

    @classmethod
    def from_words(cls, words):
        cfg = cls()
        for offset, layout in CHANNEL_FIELDS.items():
            value = words.get(offset, 0)
            for name, low, width in layout:
                setattr(cfg, name, (value >> low) & ((1 << width) - 1))
        return cfg

    def copy(self):
        return ChannelConfig(**{f.name: getattr(self, f.name) for f in fields(self)})


def window_mask(offset):
    mask = 0
    for _, low, width in CHANNEL_FIELDS[offset]:
        mask |= ((1 << width) - 1) << low
    return mask


def start_config_ok(cfg, lanes, table_prime):
    """True when the configuration passes the ERR_CONFIG checks of a start."""
    if cfg.source > 2:
        return False
    if not CODE_LEN_MIN <= cfg.code_len <= CODE_LEN_MAX:
        return False
    if cfg.source == 2 and cfg.code_len > MEMORY_CODE_MAX:
        return False
    if cfg.source == 1 and not (cfg.weil_index < table_prime and 1 <= cfg.weil_pos <= table_prime):
        return False
    if cfg.start_chip >= cfg.code_len:
        return False
    word = cfg.code_word
    limit = CHIPS_PER_CLOCK_LFSR if cfg.source == 0 else CHIPS_PER_CLOCK_OTHER
    if word == 0 or lanes * (word + (word >> CLAMP_SHIFT)) > limit:
        return False
    if not (1 <= cfg.near <= 8 and cfg.near <= cfg.far <= 16):
        return False
    if cfg.sec_len > SECONDARY_MAX or cfg.sec_errors > 31:
        return False
    if not (1 <= cfg.bit_len <= 20 and 1 <= cfg.coh <= 20 and 1 <= cfg.epoch_ms <= 31):
        return False
    if cfg.boc and cfg.bump_count > 0 and cfg.bump_window < cfg.bump_count:
        return False
    return True
