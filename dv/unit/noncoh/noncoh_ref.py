"""Reference of the noncoherent stage, written from doc/interface.rst.

Power and accumulation, kept cells, peak list, noise floor and decision, one job
at a time. A pass is a block command and the cells the FFT delivers for it.
"""

CELL_MAX = 65535
NOISE_MAX = 2**32 - 1
NUM_PEAKS = 4


def bit_reverse(value, bits):
    result = 0
    for i in range(bits):
        if value >> i & 1:
            result |= 1 << (bits - 1 - i)
    return result


def power(re, im, exp, nc_shift):
    """Rounded, clamped power of one FFT output and whether it clamped."""
    value = re * re + im * im
    shift = 2 * exp + nc_shift
    if shift > 0:
        value = (value + (1 << (shift - 1))) >> shift
    return min(value, CELL_MAX), value > CELL_MAX


def bin_distance(du, points):
    rest = abs(du) % points
    return min(rest, points - rest)


def phase_distance(dh, span):
    return min(abs(dh), span - abs(dh))


class Job:
    """Job fields the stage uses."""

    def __init__(self, points, step, nc_shift, excl_phase, excl_bin, code_len, thresh_pn,
                 thresh_12):
        self.points = points
        self.step = step
        self.nc_shift = nc_shift
        self.excl_phase = excl_phase
        self.excl_bin = excl_bin
        self.code_len = code_len
        self.thresh_pn = thresh_pn
        self.thresh_12 = thresh_12


class Block:
    """Block command fields, as carried by every pass of the block."""

    def __init__(self, first_pass, last_pass, last_block, guard_low, guard_high, point,
                 group_phase, valid_branches):
        self.first_pass = first_pass
        self.last_pass = last_pass
        self.last_block = last_block
        self.guard_low = guard_low
        self.guard_high = guard_high
        self.point = point
        self.group_phase = group_phase
        self.valid_branches = valid_branches


def signed_point(cmd):
    """Point index f of a block, -1 for the lower guard point."""
    return -1 if cmd.guard_low else cmd.point


def run_job(job, passes):
    """passes: list of (Block, cells), cells a list of (branch, pos, re, im, exp)."""
    n = job.points
    log_n = n.bit_length() - 1
    tiled = job.step == n
    span = 2 * job.code_len
    ram = {}
    edge = {}
    peaks = []
    total_sum = total_count = window_sum = window_count = 0
    saturated = False
    block_index = 0

    for cmd, cells in passes:
        kept = []
        for branch, pos, re, im, exp in cells:
            value, clamp = power(re, im, exp, job.nc_shift)
            saturated |= clamp
            if not cmd.first_pass:
                value += ram[(branch, pos)]
                saturated |= value > CELL_MAX
                value = min(value, CELL_MAX)
            ram[(branch, pos)] = value
            if not cmd.last_pass:
                continue

            beta = bit_reverse(pos, log_n)
            signed_bin = beta if beta < n // 2 else beta - n
            resolved = value
            if tiled and beta == n // 2:
                if not cmd.guard_low:
                    resolved = min(value, edge[branch])
                edge[branch] = value
            if branch >= cmd.valid_branches or cmd.guard_low:
                continue
            if cmd.guard_high:
                keep = beta == n // 2
            elif tiled:
                keep = True
            else:
                keep = -job.step // 2 <= signed_bin <= job.step // 2 - 1
            if keep:
                kept.append({
                    "value": resolved,
                    "point": cmd.point,
                    "bin": signed_bin,
                    "phase": (cmd.group_phase + branch) % span,
                    "branch": branch,
                    "u": signed_point(cmd) * job.step + signed_bin,
                    "block": block_index,
                })

        if not cmd.last_pass:
            continue

        for cell in kept:
            total_sum += cell["value"]
            total_count += 1
            matches = [
                entry for entry in peaks
                if phase_distance(cell["phase"] - entry["phase"], span) <= job.excl_phase
                and bin_distance(cell["u"] - entry["u"], n) <= job.excl_bin
            ]
            if any(entry["value"] >= cell["value"] for entry in matches):
                continue
            peaks = [entry for entry in peaks if entry not in matches]
            place = sum(1 for entry in peaks if entry["value"] >= cell["value"])
            peaks.insert(place, cell)
            peaks = peaks[:NUM_PEAKS]

        if peaks and peaks[0]["block"] == block_index:
            top = peaks[0]
            window = [
                cell for cell in kept
                if abs(cell["branch"] - top["branch"]) <= job.excl_phase
                and bin_distance(cell["bin"] - top["bin"], n) <= job.excl_bin
            ]
            window_sum = sum(cell["value"] for cell in window)
            window_count = len(window)
        block_index += 1

    remaining = total_count - window_count
    if remaining == 0:
        noise = 0
    else:
        noise = min(256 * (total_sum - window_sum) // remaining, NOISE_MAX)

    first = peaks[0]["value"] if peaks else 0
    second = peaks[1]["value"] if len(peaks) > 1 else 0
    detected = bool(peaks) and first * 65536 >= job.thresh_pn * noise \
        and first * 256 >= job.thresh_12 * second

    return {
        "peaks": [dict(entry) for entry in peaks],
        "noise": noise,
        "detected": detected,
        "saturated": saturated,
    }
