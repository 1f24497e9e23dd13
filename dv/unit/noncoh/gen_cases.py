#!/usr/bin/env python3
"""Write a case file for tb_noncoh: jobs, block commands, FFT outputs, expected results."""

import argparse
import os
import random
import sys

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import noncoh_ref as ref  # noqa: E402

FFT_SIZES = {16: 0, 32: 1, 64: 2}


def mask(value, bits):
    return value & ((1 << bits) - 1)


class Case:
    def __init__(self, rng, branches, seed):
        self.rng = rng
        # The upstream clamp flags draw from their own generator, so the cells
        # of every job stay as they were before the flags came in
        self.flag_rng = random.Random(seed * 104729 + branches)
        self.branches = branches
        self.lines = []

    def upstream_flags(self, total):
        """Cells taken before corr's and the FFT's clamp flags rise, 0 for never."""
        rng = self.flag_rng
        return [rng.randint(1, total) if rng.random() < 0.3 else 0 for _ in range(2)]

    def sample(self, style, amplitude):
        rng = self.rng
        if style == "ties":
            return rng.randint(-3, 3) * amplitude, rng.randint(-3, 3) * amplitude
        if style == "full":
            return rng.randint(-32768, 32767), rng.randint(-32768, 32767)
        if rng.random() < 0.01:
            strong = min(32767, amplitude * rng.randint(2, 6))
            return rng.randint(-strong, strong), rng.randint(-strong, strong)
        return rng.randint(-amplitude, amplitude), rng.randint(-amplitude, amplitude)

    def frame(self, branch, points, style, amplitude, exp_max):
        exp = self.rng.randint(0, exp_max)
        if style == "bursts" and self.rng.random() < 0.15:
            amplitude = min(8192, amplitude * 4)
        return [(branch, pos) + self.sample(style, amplitude) + (exp,) for pos in range(points)]

    def scrambled(self, points, style, amplitude, exp_max, count):
        """Pairs of one word in random order, often the same word again.

        The pass ends with the last word of a frame, because a pass ends with a point
        that has both last and pass_last.
        """
        cells = []
        branch, word = 0, 0
        for index in range(count):
            if self.rng.random() < 0.5:
                branch = self.rng.randrange(self.branches)
                word = self.rng.randrange(points // 2)
            if index == count - 1:
                word = points // 2 - 1
            exp = self.rng.randint(0, exp_max)
            for pos in (2 * word, 2 * word + 1):
                cells.append((branch, pos) + self.sample(style, amplitude) + (exp,))
        return cells

    def build_job(self, points, step, tiled, code_len, phase_start, phase_count, point_count,
                  pass_count, style, amplitude, exp_max, scramble):
        """Block commands and cells of one job, in pass order."""
        groups = -(-phase_count // self.branches)
        if tiled:
            point_list = [-1] + list(range(point_count)) + [point_count]
        else:
            point_list = list(range(point_count))
        passes = []
        for group in range(groups):
            group_phase = (phase_start + self.branches * group) % (2 * code_len)
            valid = min(self.branches, phase_count - self.branches * group)
            for index, point in enumerate(point_list):
                last_block = group == groups - 1 and index == len(point_list) - 1
                for number in range(pass_count):
                    cmd = ref.Block(
                        first_pass=number == 0,
                        last_pass=number == pass_count - 1,
                        last_block=last_block and number == pass_count - 1,
                        guard_low=tiled and point == -1,
                        guard_high=tiled and point == point_count,
                        point=mask(point, 7),
                        group_phase=group_phase,
                        valid_branches=valid,
                    )
                    if scramble and not cmd.first_pass and not cmd.last_pass:
                        cells = self.scrambled(points, style, amplitude, exp_max,
                                               self.branches * points // 2)
                        tail = 2
                    else:
                        cells = []
                        for branch in range(self.branches):
                            cells += self.frame(branch, points, style, amplitude, exp_max)
                        tail = points
                    passes.append((cmd, cells, tail))
        return passes

    def emit_job(self, job, passes, abort_after=0):
        rng = self.rng
        coh_at, fft_at = self.upstream_flags(sum(len(cells) for _, cells, _ in passes))
        result = None if abort_after else ref.run_job(job, [(cmd, cells) for cmd, cells, _ in passes])
        # A job that clamps in noncoh itself keeps both flags low, so its own
        # power and sum clamps alone must set the result's flag
        if result is not None and result["saturated"]:
            coh_at = fft_at = 0
        self.lines.append(
            "J %x %x %x %x %x %x %x %x %x %x %x %x %x %x" % (
                FFT_SIZES[job.points], job.step, job.nc_shift, job.excl_phase, job.excl_bin,
                job.code_len, job.thresh_pn, job.thresh_12, abort_after,
                rng.choice([100, 90, 60, 30]), rng.choice([100, 50, 10]),
                rng.choice([100, 50, 5]), coh_at, fft_at))
        for cmd, cells, tail in passes:
            self.lines.append("B %x %x %x %x %x %x %x %x" % (
                cmd.first_pass, cmd.last_pass, cmd.last_block, cmd.guard_low, cmd.guard_high,
                cmd.point, cmd.group_phase, cmd.valid_branches))
            for index, (branch, pos, re, im, exp) in enumerate(cells):
                self.lines.append("C %x %x %x %x %x %x %x" % (
                    branch, pos, mask(re, 16), mask(im, 16), exp, int(pos == job.points - 1),
                    int(index >= len(cells) - tail)))
        if abort_after:
            self.lines.append("A")
            return None
        fields = []
        for slot in range(ref.NUM_PEAKS):
            if slot < len(result["peaks"]):
                peak = result["peaks"][slot]
                fields += [1, peak["value"], peak["point"], mask(peak["bin"], 7), peak["phase"]]
            else:
                fields += [0, 0, 0, 0, 0]
        # A clamp of the coherent requantizer or the FFT, reported by its flag,
        # saturates the result as well
        saturated = result["saturated"] or coh_at != 0 or fft_at != 0
        fields += [result["noise"], int(result["detected"]), int(saturated)]
        self.lines.append("E " + " ".join("%x" % value for value in fields))
        return result

    def random_job(self, style=None, tiled=None, scramble=False, overlap=False, pass_count=None):
        rng = self.rng
        points = rng.choice([16, 32, 64]) if self.branches < 256 else 16
        if tiled is None:
            tiled = rng.random() < 0.6
        if tiled:
            step = points
        elif overlap:
            step = points // 2
        else:
            step = rng.randrange(2, points, 2)
        code_len = rng.choice([rng.randint(1, self.branches), rng.randint(1, 16383)])
        phase_count = rng.randint(1, min(2 * code_len, 2 * self.branches))
        if rng.random() < 0.3:
            phase_count = min(2 * code_len, self.branches * rng.randint(1, 2))
        phase_start = rng.randrange(2 * code_len)
        style = style or rng.choice(["normal", "normal", "ties"])
        amplitude = 1 << rng.randint(4, 12)
        exp_max = rng.choice([0, 1, 7])
        # Shift chosen so that typical cells land in the low thousands
        nc_shift = max(0, min(31, 2 * amplitude.bit_length() - 11 + rng.randint(-1, 2)))
        job = ref.Job(points, step, nc_shift,
                      excl_phase=rng.choice([0, 1, 2, rng.randint(0, 255)]),
                      excl_bin=rng.choice([0, 1, 3, rng.randint(0, 63)]),
                      code_len=code_len, thresh_pn=rng.randint(0, 65535),
                      thresh_12=rng.randint(0, 1024))
        budget = 6000 if self.branches < 256 else 12000
        per_pass = self.branches * points
        blocks_per_group = 3 if tiled else 1
        point_count = max(1, min(4, budget // (per_pass * 2 * blocks_per_group)))
        if pass_count is None:
            pass_count = rng.randint(1, 3) if not scramble else 3
        groups = -(-phase_count // self.branches)
        while groups > 1 and groups * per_pass * (point_count + 2) * pass_count > 4 * budget:
            phase_count = max(1, phase_count - self.branches)
            groups = -(-phase_count // self.branches)
        passes = self.build_job(points, step, tiled, code_len, phase_start, phase_count,
                                point_count, pass_count, style, amplitude, exp_max, scramble)
        return job, passes


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--branches", type=int, required=True)
    parser.add_argument("--mode", required=True,
                        choices=["mixed", "tiled", "overlap", "rmw", "peaks", "boundary",
                                 "saturate", "abort", "smoke", "hand"])
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    options = parser.parse_args()

    rng = random.Random(options.seed * 7919 + options.branches)
    case = Case(rng, options.branches, options.seed)
    mode = options.mode

    if mode == "hand":
        import test_noncoh_ref as hand
        hand.check_hand(options.branches)
        for (thresh_pn, thresh_12), _ in hand.HAND_THRESHOLDS:
            job, passes = hand.hand_job(options.branches, thresh_pn, thresh_12)
            case.emit_job(job, [(cmd, cells, 16) for cmd, cells in passes])
    elif mode == "smoke":
        job, passes = case.random_job(tiled=True, pass_count=2)
        case.emit_job(job, passes)
    elif mode == "tiled":
        for _ in range(3):
            case.emit_job(*case.random_job(tiled=True))
    elif mode == "overlap":
        case.emit_job(*case.random_job(tiled=False, overlap=True))
        case.emit_job(*case.random_job(tiled=False))
    elif mode == "rmw":
        case.emit_job(*case.random_job(scramble=True))
        case.emit_job(*case.random_job(scramble=True, style="ties"))
    elif mode == "saturate":
        job, passes = case.random_job(style="full")
        job.nc_shift = rng.randint(0, 8)
        case.emit_job(job, passes)
        case.emit_job(*case.random_job())
    elif mode == "peaks":
        for _ in range(3):
            job, passes = case.random_job(style="ties")
            job.excl_phase = rng.randint(1, 6)
            job.excl_bin = rng.randint(1, 6)
            case.emit_job(job, passes)
        # Output positions p and p+1 are N/2 bins apart, so back-to-back cells match
        for _ in range(2):
            job, passes = case.random_job(style=rng.choice(["ties", "bursts"]))
            job.excl_phase = rng.randint(0, 2)
            job.excl_bin = rng.randint(job.points // 2, job.points // 2 + 2)
            case.emit_job(job, passes)
    elif mode == "boundary":
        job, passes = case.random_job()
        result = ref.run_job(job, [(cmd, cells) for cmd, cells, _ in passes])
        peaks = result["peaks"]
        first = peaks[0]["value"] if peaks else 0
        second = peaks[1]["value"] if len(peaks) > 1 else 0
        noise = result["noise"]
        pn = min(65535, first * 65536 // noise) if noise else 65535
        t12 = min(65535, first * 256 // second) if second else 65535
        for thresh_pn, thresh_12 in [(pn, t12), (min(pn + 1, 65535), t12),
                                     (pn, min(t12 + 1, 65535)), (max(pn - 1, 0), t12)]:
            job.thresh_pn, job.thresh_12 = thresh_pn, thresh_12
            case.emit_job(job, passes)
    elif mode == "abort":
        job, passes = case.random_job()
        total = sum(len(cells) for _, cells, _ in passes)
        case.emit_job(job, passes, abort_after=rng.randint(1, total))
        case.emit_job(*case.random_job())
        # The second abort comes right after the last cell, during the job's end
        job, passes = case.random_job()
        case.emit_job(job, passes, abort_after=sum(len(cells) for _, cells, _ in passes))
        case.emit_job(*case.random_job())
    else:
        for _ in range(2):
            case.emit_job(*case.random_job())
        case.emit_job(*case.random_job(scramble=True))

    with open(options.out, "w") as handle:
        handle.write("# written by dv/unit/noncoh/gen_cases.py --branches %d --mode %s --seed %d\n"
                     % (options.branches, mode, options.seed))
        handle.write("N %x\n" % options.branches)
        handle.write("\n".join(case.lines) + "\n")
        handle.write("Z\n")


if __name__ == "__main__":
    main()
