"""Job descriptor, staging registers and push checks."""

from dataclasses import dataclass, fields, replace

ERR_NONE = 0
ERR_QUEUE_FULL = 1
ERR_FIELD = 2
ERR_CODE_STEP = 3

MAX_SEGS = 64
CODE_WORD_MAX = 0xC000_0000
SCPC_CODE_WORD_MAX = 0x6000_0000

FFT_CODES = {16: 0, 32: 1, 64: 2}
FFT_POINTS = {0: 16, 1: 32, 2: 64}


@dataclass
class Job:
    tag: int = 0
    code_src: int = 0
    subcarrier: int = 0
    scpc: int = 0
    weil_mode: int = 0
    code_len: int = 1023
    lfsr_a_taps: int = 0
    lfsr_a_init: int = 0
    lfsr_a_out: int = 0
    lfsr_a_short: int = 0
    lfsr_b_taps: int = 0
    lfsr_b_init: int = 0
    lfsr_b_out: int = 0
    lfsr_b_short: int = 0
    weil_prime: int = 0
    weil_index: int = 0
    weil_pos: int = 0
    seg_len: int = 1023
    seg_count: int = 16
    fft_size: int = 16
    repeats: int = 1
    window_offset: int = 0
    carr_start: int = 0
    carr_step: int = 0
    code_start: int = 0
    code_step: int = 0
    freq_count: int = 1
    freq_step_bins: int = 16
    phase_start: int = 0
    phase_count: int = 2046
    coh_shift: int = 0
    nc_shift: int = 0
    excl_phase: int = 0
    excl_bin: int = 0
    thresh_pn: int = 0
    thresh_12: int = 0

    # Staging registers

    def registers(self):
        def m(value, width):
            return int(value) & ((1 << width) - 1)

        fft_code = FFT_CODES.get(int(self.fft_size), 3)
        regs = [
            (0x040, m(self.tag, 16)),
            (0x044, m(self.code_src, 2) | m(self.subcarrier, 2) << 2
             | m(self.scpc, 1) << 4 | m(self.weil_mode, 1) << 5),
            (0x048, m(self.code_len, 14)),
            (0x04C, m(self.lfsr_a_taps, 14)),
            (0x050, m(self.lfsr_a_init, 14)),
            (0x054, m(self.lfsr_a_out, 14)),
            (0x058, m(self.lfsr_a_short, 14)),
            (0x05C, m(self.lfsr_b_taps, 14)),
            (0x060, m(self.lfsr_b_init, 14)),
            (0x064, m(self.lfsr_b_out, 14)),
            (0x068, m(self.lfsr_b_short, 14)),
            (0x06C, m(self.weil_prime, 14)),
            (0x070, m(self.weil_index, 14)),
            (0x074, m(self.weil_pos, 14)),
            (0x078, m(self.seg_len, 13) | m(self.seg_count, 7) << 16 | fft_code << 24),
            (0x07C, m(self.repeats, 8)),
            (0x080, m(self.window_offset, 16)),
            (0x084, m(self.carr_start, 32)),
            (0x088, m(self.carr_step, 32)),
            (0x08C, m(self.code_start, 32)),
            (0x090, m(self.code_step, 32)),
            (0x094, m(self.freq_count, 7) | m(self.freq_step_bins, 7) << 8),
            (0x098, m(self.phase_start, 15) | m(self.phase_count, 15) << 16),
            (0x09C, m(self.coh_shift, 4) | m(self.nc_shift, 5) << 8),
            (0x0A0, m(self.excl_phase, 8) | m(self.excl_bin, 6) << 8),
            (0x0A4, m(self.thresh_pn, 16) | m(self.thresh_12, 16) << 16),
        ]
        return regs

    @classmethod
    def from_registers(cls, regs):
        """Decode staging register values (dict or list of pairs) as the engine reads them."""
        r = dict(regs)

        def get(offset, low, width):
            return (r.get(offset, 0) >> low) & ((1 << width) - 1)

        return cls(
            tag=get(0x040, 0, 16),
            code_src=get(0x044, 0, 2), subcarrier=get(0x044, 2, 2),
            scpc=get(0x044, 4, 1), weil_mode=get(0x044, 5, 1),
            code_len=get(0x048, 0, 14),
            lfsr_a_taps=get(0x04C, 0, 14), lfsr_a_init=get(0x050, 0, 14),
            lfsr_a_out=get(0x054, 0, 14), lfsr_a_short=get(0x058, 0, 14),
            lfsr_b_taps=get(0x05C, 0, 14), lfsr_b_init=get(0x060, 0, 14),
            lfsr_b_out=get(0x064, 0, 14), lfsr_b_short=get(0x068, 0, 14),
            weil_prime=get(0x06C, 0, 14), weil_index=get(0x070, 0, 14),
            weil_pos=get(0x074, 0, 14),
            seg_len=get(0x078, 0, 13), seg_count=get(0x078, 16, 7),
            fft_size=FFT_POINTS.get(get(0x078, 24, 2), 0),
            repeats=get(0x07C, 0, 8), window_offset=get(0x080, 0, 16),
            carr_start=get(0x084, 0, 32), carr_step=get(0x088, 0, 32),
            code_start=get(0x08C, 0, 32), code_step=get(0x090, 0, 32),
            freq_count=get(0x094, 0, 7), freq_step_bins=get(0x094, 8, 7),
            phase_start=get(0x098, 0, 15), phase_count=get(0x098, 16, 15),
            coh_shift=get(0x09C, 0, 4), nc_shift=get(0x09C, 8, 5),
            excl_phase=get(0x0A0, 0, 8), excl_bin=get(0x0A0, 8, 6),
            thresh_pn=get(0x0A4, 0, 16), thresh_12=get(0x0A4, 16, 16),
        )

    def masked(self):
        """The job as the engine sees it after the registers are written."""
        return Job.from_registers(self.registers())

    def copy(self, **changes):
        return replace(self, **changes)

    # Derived values

    @property
    def tiled(self):
        return self.freq_step_bins == self.fft_size

    def point_range(self):
        """Points run for every group, guard points included."""
        if self.tiled:
            return list(range(-1, self.freq_count + 1))
        return list(range(self.freq_count))

    @property
    def halves(self):
        return 2 if self.scpc else 1

    def groups(self, nb=256):
        return -(-self.phase_count // nb)

    # Push checks

    def field_ok(self):
        j = self
        if j.code_src not in (0, 1, 2) or j.subcarrier not in (0, 1, 2):
            return False
        if j.scpc and j.subcarrier == 0:
            return False
        if not 1 <= j.code_len <= 16383:
            return False
        if j.code_src == 2 and j.code_len > 4096:
            return False
        if j.code_src == 1 and not (3 <= j.weil_prime <= 16383 and j.weil_prime % 2 == 1):
            return False
        if j.code_src == 1 and j.code_len < 4:
            return False
        if not 32 <= j.seg_len <= 4096:
            return False
        if j.fft_size not in (16, 32, 64):
            return False
        if not 1 <= j.seg_count <= MAX_SEGS or j.seg_count > j.fft_size:
            return False
        if not 1 <= j.repeats <= 255:
            return False
        if not 1 <= j.freq_count <= 127:
            return False
        if j.freq_step_bins % 2 or not 2 <= j.freq_step_bins <= j.fft_size:
            return False
        if j.freq_step_bins == j.fft_size and j.seg_count < j.fft_size:
            return False
        if j.phase_start >= 2 * j.code_len:
            return False
        if not 1 <= j.phase_count <= 2 * j.code_len:
            return False
        return True

    def code_words_ok(self):
        step = self.code_step - (1 << 32) if self.code_step & (1 << 31) else self.code_step
        limit = SCPC_CODE_WORD_MAX if self.scpc else CODE_WORD_MAX
        return all(0 <= self.code_start + f * step <= limit for f in self.point_range())

    def push_error(self, nb=256):
        """ERR_CODE of a push of this job into a queue with room (0 when accepted)."""
        j = self.masked()
        if not j.field_ok():
            return ERR_FIELD
        if not j.code_words_ok():
            return ERR_CODE_STEP
        return ERR_NONE


JOB_FIELDS = [f.name for f in fields(Job)]
