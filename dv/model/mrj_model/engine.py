"""Job execution: passes, noncoherent cells, peak list, noise floor and decision."""

from dataclasses import dataclass, field
from typing import NamedTuple

import numpy as np

from . import dsp
from .codes import job_chips

STATUS_DONE = 0
STATUS_ABORTED = 1
STATUS_BAD_WINDOW = 2
STATUS_NO_CAPTURE = 3

NUM_PEAKS = 4
NOISE_MAX = (1 << 32) - 1

# Cells kept in memory at once; larger jobs are run in chunks of groups
CELL_BUDGET = 1 << 24


class Peak(NamedTuple):
    value: int
    point: int
    bin: int
    phase: int


@dataclass
class Result:
    status: int = STATUS_DONE
    detected: int = 0
    saturated: int = 0
    noise: int = 0
    peaks: list = field(default_factory=list)
    tag: int = 0
    details: dict = field(default_factory=dict, repr=False, compare=False)

    def registers(self):
        regs = {
            0x100: (self.tag & 0xFFFF) | (self.status & 7) << 16 | (1 if self.detected else 0) << 20
            | (1 if self.saturated else 0) << 21 | 1 << 31,
            0x104: self.noise & 0xFFFF_FFFF,
        }
        for n in range(NUM_PEAKS):
            if n < len(self.peaks):
                peak = self.peaks[n]
                value = (peak.value & 0xFFFF) | 1 << 31
                pos = (peak.phase & 0x7FFF) | (peak.bin & 0x7F) << 16 | (peak.point & 0x7F) << 24
            else:
                value = pos = 0
            regs[0x10C + 8 * n] = value
            regs[0x110 + 8 * n] = pos
        return regs


@dataclass
class Entry:
    value: int
    phase: int
    absolute_bin: int
    point: int
    bin: int
    branch: int
    block: tuple


class PeakList:
    def __init__(self, code_len, fft_size, excl_phase, excl_bin):
        self.period = 2 * code_len
        self.fft_size = fft_size
        self.excl_phase = excl_phase
        self.excl_bin = excl_bin
        self.entries = []

    def bin_distance(self, du):
        du = np.abs(du) % self.fft_size
        return np.minimum(du, self.fft_size - du)

    def matches(self, entry, phase, absolute_bin):
        dh = np.abs(np.asarray(phase) - entry.phase)
        dh = np.minimum(dh, self.period - dh)
        du = self.bin_distance(np.asarray(absolute_bin) - entry.absolute_bin)
        return (dh <= self.excl_phase) & (du <= self.excl_bin)

    def offer(self, cell):
        """Apply one kept cell to the list exactly as the rules read."""
        matching = [e for e in self.entries if self.matches(e, cell.phase, cell.absolute_bin)]
        if any(e.value >= cell.value for e in matching):
            return
        kept = [e for e in self.entries if not any(e is m for m in matching)]
        position = sum(1 for e in kept if e.value >= cell.value)
        kept.insert(position, cell)
        self.entries = kept[:NUM_PEAKS]

    def _live(self, values, phases, absolute_bins):
        """Indices of the cells that can change the list as it stands."""
        if len(self.entries) == NUM_PEAKS:
            candidates = np.flatnonzero(values > min(e.value for e in self.entries))
        else:
            candidates = np.arange(values.size)
        inert = np.zeros(candidates.size, dtype=bool)
        for entry in self.entries:
            inert |= (entry.value >= values[candidates]) & \
                self.matches(entry, phases[candidates], absolute_bins[candidates])
        return candidates[~inert]

    def offer_block(self, values, phases, absolute_bins, branches, bins, point, block):
        """Offer a block's cells in stream order, skipping cells that cannot change the list."""
        start = 0
        count = values.size
        while start < count:
            live = self._live(values[start:], phases[start:], absolute_bins[start:])
            if live.size == 0:
                break
            j = start + int(live[0])
            self.offer(Entry(int(values[j]), int(phases[j]), int(absolute_bins[j]), point,
                             int(bins[j]), int(branches[j]), block))
            start = j + 1


def _empty_result(job, status):
    return Result(status=status, tag=job.tag)


def run_job(buffer, job, nb=256, memcode=None, cap_count=None):
    """Expected result of one accepted job on a capture buffer of 4-bit samples."""
    job = job.masked()
    error = job.push_error(nb)
    if error:
        raise ValueError(f"the push of this job is refused with ERR_CODE {error}")

    if buffer is None:
        return _empty_result(job, STATUS_NO_CAPTURE)
    buffer = np.asarray(buffer)
    if cap_count is None:
        cap_count = len(buffer)
    if cap_count > len(buffer):
        raise ValueError("cap_count exceeds the buffer")
    seg_len, seg_count, fft_size = job.seg_len, job.seg_count, job.fft_size
    window = seg_len * seg_count
    if job.window_offset + job.repeats * window > cap_count:
        return _empty_result(job, STATUS_BAD_WINDOW)

    # Job constants
    code_len = job.code_len
    chips = job_chips(job, memcode)
    subcarriers = [1, 2] if job.scpc else [job.subcarrier]
    replicas = {sub: dsp.replica_quarters(chips, sub) for sub in subcarriers}
    i_all, q_all = dsp.decode_samples(buffer[:cap_count])
    points = job.point_range()
    groups = job.groups(nb)
    branch = np.arange(nb, dtype=np.int64)
    linear = nb * np.arange(groups, dtype=np.int64)[:, None] + branch[None, :]
    phases = (job.phase_start + linear) % (2 * code_len)
    valid = linear < job.phase_count
    offsets = (2 * phases) % (4 * code_len)
    bins = dsp.position_bins(fft_size)
    edge = int(np.flatnonzero(bins == -fft_size // 2)[0])
    step = job.freq_step_bins
    if job.tiled:
        kept_positions = np.arange(fft_size)
    else:
        kept_positions = np.flatnonzero((bins >= -step // 2) & (bins < step // 2))

    clamps = {name: [False, False] for name in ("coherent", "fft", "power", "accumulate")}

    def note(name, mask, valid_rows):
        mask = np.asarray(mask)
        while mask.ndim > valid_rows.ndim:
            mask = mask.any(axis=-1)
        clamps[name][0] |= bool(mask.any())
        clamps[name][1] |= bool((mask & valid_rows).any())

    peaks = PeakList(code_len, fft_size, job.excl_phase, job.excl_bin)
    total_sum = total_count = 0
    window_sum = window_count = 0
    chunk = max(1, CELL_BUDGET // (len(points) * nb * fft_size))

    for first_group in range(0, groups, chunk):
        chunk_groups = list(range(first_group, min(groups, first_group + chunk)))
        chunk_offsets = offsets[chunk_groups]
        chunk_valid = valid[chunk_groups]
        cells = np.zeros((len(chunk_groups), len(points), nb, fft_size), dtype=np.int64)

        # Passes of every block in the chunk
        for point_index, f in enumerate(points):
            carr_word = (job.carr_start + f * job.carr_step) & 0xFFFF_FFFF
            code_word = (job.code_start + f * job.code_step) & 0xFFFF_FFFF
            acc = None
            for sub in subcarriers:
                for r in range(job.repeats):
                    s0 = r * window
                    mix_i, mix_q = dsp.window_mix(i_all, q_all, job.window_offset + s0, window, s0, carr_word)
                    quarters = dsp.quarter_count(np.arange(s0, s0 + window, dtype=np.int64), code_word)
                    sum_i, sum_q = dsp.correlate_all(mix_i, mix_q, quarters, seg_len, seg_count, replicas[sub])
                    x_i = np.moveaxis(sum_i[:, chunk_offsets], 0, -1)
                    x_q = np.moveaxis(sum_q[:, chunk_offsets], 0, -1)
                    v_i, clamp_i = dsp.requantize(x_i, job.coh_shift)
                    v_q, clamp_q = dsp.requantize(x_q, job.coh_shift)
                    note("coherent", clamp_i | clamp_q, chunk_valid)

                    exponent = dsp.frame_exponent(v_i, v_q)
                    pad = [(0, 0)] * (v_i.ndim - 1) + [(0, fft_size - seg_count)]
                    a_i = np.pad((v_i << exponent[..., None]) * 128, pad)
                    a_q = np.pad((v_q << exponent[..., None]) * 128, pad)
                    out_i, out_q, saturated = dsp.fft_bit_true(a_i, a_q)
                    note("fft", saturated, chunk_valid)

                    value, clamped = dsp.power(out_i, out_q, 2 * exponent + job.nc_shift)
                    note("power", clamped, chunk_valid)
                    if acc is None:
                        acc = value
                    else:
                        acc = acc + value
                        note("accumulate", acc > dsp.CELL_MAX, chunk_valid)
                        acc = np.minimum(acc, dsp.CELL_MAX)
            cells[:, point_index] = acc

        # Kept cells in stream order
        for chunk_index, g in enumerate(chunk_groups):
            previous_edge = None
            rows = np.flatnonzero(chunk_valid[chunk_index])
            for point_index, f in enumerate(points):
                block = cells[chunk_index, point_index]
                if job.tiled:
                    own_edge = block[:, edge].copy()
                    if f == -1:
                        previous_edge = own_edge
                        continue
                    kept = block.copy()
                    kept[:, edge] = np.minimum(own_edge, previous_edge)
                    previous_edge = own_edge
                    positions = np.array([edge]) if f == job.freq_count else kept_positions
                else:
                    kept = block
                    positions = kept_positions

                values = kept[np.ix_(rows, positions)].reshape(-1)
                cell_branches = np.repeat(rows, positions.size)
                cell_phases = phases[g][cell_branches]
                cell_bins = np.tile(bins[positions], rows.size)
                cell_abs = f * step + cell_bins
                block_id = (g, f)
                peaks.offer_block(values, cell_phases, cell_abs, cell_branches, cell_bins, f, block_id)

                total_sum += int(values.sum())
                total_count += int(values.size)
                if peaks.entries and peaks.entries[0].block == block_id:
                    top = peaks.entries[0]
                    near = (np.abs(cell_branches - top.branch) <= job.excl_phase) & \
                        (peaks.bin_distance(cell_abs - top.absolute_bin) <= job.excl_bin)
                    window_sum = int(values[near].sum())
                    window_count = int(near.sum())

    # Noise floor and decision
    remaining = total_count - window_count
    noise = 0 if remaining == 0 else min((256 * (total_sum - window_sum)) // remaining, NOISE_MAX)
    entries = peaks.entries
    peak1 = entries[0].value if entries else 0
    peak2 = entries[1].value if len(entries) > 1 else 0
    detected = bool(entries) and peak1 * 65536 >= job.thresh_pn * noise and peak1 * 256 >= job.thresh_12 * peak2
    saturated = any(flags[0] for flags in clamps.values())

    return Result(
        status=STATUS_DONE,
        detected=int(detected),
        saturated=int(saturated),
        noise=int(noise),
        peaks=[Peak(e.value, e.point, e.bin, e.phase) for e in entries],
        tag=job.tag,
        details={
            "clamps_any_branch": {name: flags[0] for name, flags in clamps.items()},
            "clamps_valid_branch": {name: flags[1] for name, flags in clamps.items()},
            "total_sum": total_sum, "total_count": total_count,
            "window_sum": window_sum, "window_count": window_count,
            "peak_branches": [e.branch for e in entries],
        },
    )
