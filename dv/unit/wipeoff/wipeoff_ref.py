#!/usr/bin/env python3
"""Stimulus and expected outputs of the wipe-off testbench, one line a cycle."""

import argparse
import random

COS = [2, 1, -1, -2, -2, -1, 1, 2]
SIN = [1, 2, 2, 1, -1, -2, -2, -1]
CODE_WORD_MAX = 0xC000_0000
MASK32 = (1 << 32) - 1
ACC_MASK = (1 << 30) - 1

# Field widths, most significant first, as in the testbench's vector_t
FIELDS = [
    ("present", 1), ("job_start", 1), ("abort", 1), ("pass_valid", 1),
    ("first_window", 1), ("carr_word", 32), ("code_word", 32),
    ("rep_valid", 1), ("sample", 4), ("seg_last", 1), ("pass_last", 1),
    ("exp_valid", 1), ("exp_i", 5), ("exp_q", 5), ("exp_seg_last", 1),
    ("exp_pass_last", 1), ("exp_step", 2),
]
VECTOR_BITS = 96


def level(bits):
    magnitude = 3 if bits & 1 else 1
    return -magnitude if bits & 2 else magnitude


class Wipeoff:
    """Carrier and code NCO of one half, as the interface specification defines them."""

    def __init__(self):
        self.phase = None
        self.acc = None
        self.carr_word = None
        self.code_word = None

    def start_half(self, carr_word, code_word):
        self.phase = 0
        self.acc = 0
        self.carr_word = carr_word
        self.code_word = code_word

    def sample(self, value):
        sector = self.phase >> 29
        i, q = level(value & 3), level(value >> 2)
        mixed_i = i * COS[sector] + q * SIN[sector]
        mixed_q = q * COS[sector] - i * SIN[sector]
        total = self.acc + self.code_word
        step = total >> 30
        assert step <= 3
        self.acc = total & ACC_MASK
        self.phase = (self.phase + self.carr_word) & MASK32
        return mixed_i, mixed_q, step


class Writer:
    def __init__(self):
        self.lines = []
        self.model = Wipeoff()

    def cycle(self, **stim):
        row = {name: 0 for name, _ in FIELDS}
        row.update(stim)
        row["present"] = 1
        killed = row["abort"] or row["job_start"]
        if row["pass_valid"] and row["first_window"]:
            self.model.start_half(row["carr_word"], row["code_word"])
        if row["rep_valid"]:
            mixed_i, mixed_q, step = self.model.sample(row["sample"])
            if not killed:
                row.update(exp_valid=1, exp_i=mixed_i & 31, exp_q=mixed_q & 31,
                           exp_seg_last=row["seg_last"], exp_pass_last=row["pass_last"],
                           exp_step=step)
        value = 0
        for name, width in FIELDS:
            value = (value << width) | (row[name] & ((1 << width) - 1))
        value <<= VECTOR_BITS - sum(width for _, width in FIELDS)
        self.lines.append(f"{value:0{VECTOR_BITS // 4}x}")

    def idle(self, rng, count):
        for _ in range(count):
            # A sample value without its valid bit must not matter
            self.cycle(sample=rng.randrange(16), seg_last=rng.randrange(2))

    def pass_command(self, first_window, carr_word, code_word):
        self.cycle(pass_valid=1, first_window=first_window, carr_word=carr_word,
                   code_word=code_word)

    def window(self, rng, segments, seg_len, samples=None, max_pause=6):
        for segment in range(segments):
            for index in range(seg_len):
                value = samples.pop(0) if samples else rng.randrange(16)
                seg_last = index == seg_len - 1
                self.cycle(rep_valid=1, sample=value, seg_last=int(seg_last),
                           pass_last=int(seg_last and segment == segments - 1))
            self.idle(rng, rng.randint(1, max_pause))


def directed(writer, rng):
    # Every sample value in every sector, one sector a sample
    samples = [(k // 8) % 16 for k in range(128)]
    writer.pass_command(1, 0x2000_0000, 0x4000_0000)
    writer.idle(rng, 2)
    writer.window(rng, 2, 64, samples)

    # Backwards rotation, phase wrap on the first step
    writer.pass_command(1, 0xE000_0000, 0xC000_0000)
    writer.window(rng, 1, 64)

    # Fixed steps 0 to 3 and code words that wrap the accumulator
    for code_word in (0x0000_0000, 0x4000_0000, 0x8000_0000, 0xC000_0000, 0x5555_5555,
                      0xBFFF_FFFF, 0x0000_0001, 0x3FFF_FFFF):
        writer.pass_command(1, rng.getrandbits(32), code_word)
        writer.window(rng, 2, 40)

    # Continuation across windows of one half, including a command with its
    # valid bit next to a finished window
    carr_word, code_word = 0x1234_5678, 0x6666_6666
    writer.pass_command(1, carr_word, code_word)
    writer.window(rng, 3, 33)
    for _ in range(3):
        writer.pass_command(0, carr_word, code_word)
        writer.window(rng, 3, 33)

    # Abort and job start drop the sample in flight, the next half restarts
    writer.pass_command(1, 0x0800_0000, 0x7000_0000)
    for index in range(13):
        writer.cycle(rep_valid=1, sample=rng.randrange(16), abort=int(index == 12))
    writer.idle(rng, 3)
    writer.cycle(job_start=1)
    writer.pass_command(1, 0x0800_0000, 0x7000_0000)
    for index in range(6):
        writer.cycle(rep_valid=1, sample=rng.randrange(16), job_start=int(index == 5))
    writer.idle(rng, 2)


def random_job(writer, rng):
    halves = rng.randint(1, 2)
    windows = rng.randint(1, 4)
    segments = rng.randint(1, 4)
    seg_len = rng.randint(32, 80)
    for _ in range(halves):
        carr_word = rng.getrandbits(32)
        code_word = rng.randint(0, CODE_WORD_MAX)
        for window in range(windows):
            writer.pass_command(int(window == 0), carr_word, code_word)
            writer.idle(rng, rng.randint(0, 4))
            writer.window(rng, segments, seg_len)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=40)
    parser.add_argument("--out", required=True)
    options = parser.parse_args()

    rng = random.Random(options.seed)
    writer = Writer()
    writer.idle(rng, 4)
    directed(writer, rng)
    for _ in range(options.jobs):
        random_job(writer, rng)
    writer.idle(rng, 4)

    with open(options.out, "w") as handle:
        handle.write(f"// made by dv/unit/wipeoff/wipeoff_ref.py --seed {options.seed}\n")
        handle.write("\n".join(writer.lines) + "\n")


if __name__ == "__main__":
    main()
