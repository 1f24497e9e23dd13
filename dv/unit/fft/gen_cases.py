#!/usr/bin/env python3
"""Write the command, expected-output and reference files of the FFT testbench."""

import argparse
import os
import random
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import fft_model  # noqa: E402

SIZE_CODE = {16: 0, 32: 1, 64: 2}

OP_JOB = 1
OP_POINT = 2
OP_WAIT = 3
OP_ABORT = 4
OP_RESTART = 5
OP_END = 15

SENTINEL = (1 << 64) - 1
REF_SCALE = 256


def to_bits(value, width):
    return value & ((1 << width) - 1)


def pack_point(re, im, branch, exp, first, last, pass_last):
    word = to_bits(re, 8)
    word = (word << 8) | to_bits(im, 8)
    word = (word << 8) | branch
    word = (word << 3) | exp
    word = (word << 1) | first
    word = (word << 1) | last
    word = (word << 1) | pass_last
    return (OP_POINT << 60) | word


def pack_output(re, im, pos, branch, exp, last, pass_last):
    word = to_bits(re, 16)
    word = (word << 16) | to_bits(im, 16)
    word = (word << 6) | pos
    word = (word << 8) | branch
    word = (word << 3) | exp
    word = (word << 1) | last
    word = (word << 1) | pass_last
    return word


def random_frame(rng, size, kind):
    if kind == "full":
        return [(rng.randint(-128, 127), rng.randint(-128, 127)) for _ in range(size)]
    if kind == "padded":
        used = rng.randint(1, size - 1)
        shift = rng.randint(0, 7)
        frame = []
        for _ in range(used):
            frame.append((rng.randint(-128, 127) >> shift << shift, rng.randint(-128, 127) >> shift << shift))
        return frame + [(0, 0)] * (size - used)
    if kind == "extreme":
        return [(rng.choice([-128, 127]), rng.choice([-128, 127])) for _ in range(size)]
    if kind == "tone":
        bin_index = rng.randrange(size)
        return [(int(round(127 * np.cos(2 * np.pi * bin_index * i / size))),
                 int(round(127 * np.sin(2 * np.pi * bin_index * i / size)))) for i in range(size)]
    if kind == "impulse":
        frame = [(0, 0)] * size
        frame[rng.randrange(size)] = (rng.choice([-128, 127]), rng.choice([-128, 127]))
        return frame
    return [(0, 0)] * size


class Writer:
    def __init__(self):
        self.commands = []
        self.expected = []
        self.reference = []
        self.job = 0
        self.branch = 0

    def job_frames(self, rng, size, kinds, sqnr, end, cut=None):
        self.commands.append((OP_JOB << 60) | SIZE_CODE[size])
        start = len(self.commands)
        bits = size.bit_length() - 1
        stats = {"sat": 0}
        for index, kind in enumerate(kinds):
            frame = random_frame(rng, size, kind)
            exp = rng.randint(0, 7)
            pass_last = int(index == len(kinds) - 1)
            branch = self.branch % 256
            self.branch += 1
            for i, (re, im) in enumerate(frame):
                self.commands.append(pack_point(re, im, branch, exp, int(i == 0), int(i == size - 1), pass_last))
            model = fft_model.fft(frame, size, stats)
            spectrum = np.fft.fft(np.array([complex(re, im) * 128 for re, im in frame])) / size
            for pos in range(size):
                re, im = model[pos]
                word = pack_output(re, im, pos, branch, exp, int(pos == size - 1), pass_last)
                word |= int(sqnr) << 63
                word |= (self.job % 128) << 56
                word |= SIZE_CODE[size] << 54
                self.expected.append(word)
                ref = spectrum[fft_model.bit_reverse(pos, bits)]
                ref_re = int(round(ref.real * REF_SCALE))
                ref_im = int(round(ref.imag * REF_SCALE))
                self.reference.append((to_bits(ref_re, 32) << 32) | to_bits(ref_im, 32))
        if cut is not None:
            del self.commands[start + cut:]
        # A job that runs to its end expects the saturation flag of the model
        if end >> 60 == OP_WAIT:
            end |= int(stats["sat"] > 0)
        self.commands.append(end)
        self.job += 1


def build(rng, mode):
    writer = Writer()
    sizes = [16, 32, 64]
    jobs = []

    # Full-scale random frames for the SQNR of every size
    for size in sizes:
        jobs.append((size, ["full"] * rng.randint(4, 8), True, "wait"))

    if mode == "mixed":
        for size in sizes:
            jobs.append((size, ["padded"] * rng.randint(2, 6), False, "wait"))
            jobs.append((size, [rng.choice(["padded", "full"])], False, "wait"))
            jobs.append((size, [rng.choice(["extreme", "tone", "impulse", "zero"]) for _ in range(5)], False, "wait"))
            jobs.append((size, [rng.choice(["padded", "full"]) for _ in range(rng.randint(1, 5))], False, "abort"))
            jobs.append((size, ["full", "padded"], False, "abort_late"))
            jobs.append((size, ["full"] * 3, False, "abort_mid"))
            jobs.append((size, ["padded"] * 3, False, "restart_mid"))
        rng.shuffle(jobs)

    for size, kinds, sqnr, end in jobs:
        cut = None
        if end == "wait":
            word = OP_WAIT << 60
        elif end == "abort":
            word = (OP_ABORT << 60) | rng.randint(0, 40)
        elif end == "abort_mid":
            word = (OP_ABORT << 60) | rng.randint(0, 3)
            cut = rng.randint(1, size * len(kinds) - 1)
        elif end == "restart_mid":
            word = (OP_RESTART << 60) | rng.randint(0, 3)
            cut = rng.randint(size, size * len(kinds) - 1)
        else:
            word = (OP_ABORT << 60) | rng.randint(100, 255)
        writer.job_frames(rng, size, kinds, sqnr, word, cut)
    writer.commands.append(OP_END << 60)
    writer.expected.append(SENTINEL)
    writer.reference.append(0)
    return writer


def write_hex(path, words):
    with open(path, "w") as handle:
        handle.write("// Generated by dv/unit/fft/gen_cases.py\n")
        for word in words:
            handle.write(f"{word:016x}\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--mode", choices=["mixed", "sqnr"], default="mixed")
    parser.add_argument("--out", required=True)
    options = parser.parse_args()

    fft_model.self_check()
    rng = random.Random(options.seed)
    writer = build(rng, options.mode)
    os.makedirs(options.out, exist_ok=True)
    write_hex(os.path.join(options.out, "fft_cmd.hex"), writer.commands)
    write_hex(os.path.join(options.out, "fft_exp.hex"), writer.expected)
    write_hex(os.path.join(options.out, "fft_ref.hex"), writer.reference)
    print(f"{len(writer.commands)} commands, {len(writer.expected) - 1} expected outputs, {writer.job} jobs")


if __name__ == "__main__":
    main()
