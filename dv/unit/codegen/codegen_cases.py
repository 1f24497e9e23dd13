#!/usr/bin/env python3
"""Write the command stream of one codegen testbench case as a $readmemh file."""

import argparse
import os
import random
import sys

import codegen_ref as ref

OP_JOB = 1
OP_CHIPS = 2
OP_PASS = 3
OP_MEM_WRITE = 4
OP_MEM_READ = 5
OP_TABLE = 6
OP_ABORT = 7
OP_END = 15

SRC_LFSR, SRC_WEIL, SRC_MEMORY = 0, 1, 2
SUB_NONE, SUB_SINE, SUB_COSINE = 0, 1, 2
SEL_CODE, SEL_RESIDUE = 0, 1
BUILD_NO, BUILD_YES, BUILD_ANY = 0, 1, 2


class Stream:
    def __init__(self):
        self.words = []

    def job(self, src, code_len, lfsr_a=(0, 0, 0, 0), lfsr_b=(0, 0, 0, 0), prime=0, index=0, pos=0,
            truncate=0, build=BUILD_ANY):
        self.words += [OP_JOB, src, truncate, code_len, *lfsr_a, *lfsr_b, prime, index, pos, build]

    def chips(self, chips):
        self.words += [OP_CHIPS, len(chips)]
        for base in range(0, len(chips), 32):
            self.words.append(sum(bit << j for j, bit in enumerate(chips[base:base + 32])))

    def run(self, seek, first, phase, sub, cycles):
        self.words += [OP_PASS, seek, first, phase, sub, cycles]

    def group(self, phase, cycles, subs=(SUB_NONE,)):
        """Seek a group, then per half a first window and one continued window."""
        for half, sub in enumerate(subs):
            self.run(1 if half == 0 else 0, 1, phase, sub, cycles)
            self.run(0, 0, phase, sub, cycles)

    def mem_write(self, word, data):
        self.words += [OP_MEM_WRITE, word, data]

    def mem_read(self, sel, word, expected):
        self.words += [OP_MEM_READ, sel, word, expected]

    def table(self, prime, valid):
        self.words += [OP_TABLE, prime, valid]

    def abort(self, delay):
        self.words += [OP_ABORT, delay]

    def write(self, path, title):
        self.words.append(OP_END)
        with open(path, "w") as handle:
            handle.write(f"// {title}, made by dv/unit/codegen/codegen_cases.py\n")
            for word in self.words:
                handle.write(f"{word & 0xFFFFFFFF:08x}\n")


def phases(code_len, rng, count):
    """Group phases at the code start, both parities, across the code wrap and at random."""
    chosen = [0, 1, 2 * code_len - 1, 2 * code_len - 6, 2 * code_len - 301]
    chosen = [p % (2 * code_len) for p in chosen]
    chosen += [rng.randrange(2 * code_len) for _ in range(count)]
    return chosen


def residue_words(prime):
    table = ref.residue_table(prime)
    words = []
    for base in range(0, prime, 32):
        words.append(sum(bit << j for j, bit in enumerate(table[base:base + 32])))
    return words


def case_lfsr_gps(out, rng):
    for prn in (1, 2, 7, 19, 32):
        cfg = ref.ca_config(prn)
        out.job(SRC_LFSR, cfg["code_len"], cfg["a"], cfg["b"])
        out.chips(ref.lfsr_code(cfg["a"], cfg["b"], cfg["code_len"]))
        for phase in phases(cfg["code_len"], rng, 2 if prn == 1 else 1):
            out.group(phase, 900)
    cfg = ref.ca_config(1)
    out.job(SRC_LFSR, cfg["code_len"], cfg["a"], cfg["b"])
    out.chips(ref.lfsr_code(cfg["a"], cfg["b"], cfg["code_len"]))
    out.run(1, 1, 1234, SUB_NONE, 3000)
    for _ in range(3):
        out.run(0, 0, 1234, SUB_NONE, 1500)


def case_lfsr_short(out, rng):
    configs = [
        # Stages 13 and 4, 3, 1 with a short cycle on A, C longer than the short cycle
        ((0x100D, 0x1FFF, 0x1000, 37), (0x21, 0x0ABC, 0x2001, 0), 300),
        ((0x3003, 0x0001, 0x2000, 100), (0x0E00, 0x3FFF, 0x0101, 29), 1000),
        ((0x0204, 0x03FF, 0x0200, 1), (0x03A6, 0x03FF, 0x0022, 5), 50),
        # Short cycle of 8190 in a 10230-chip code
        ((0x1B00, 0x1FFF, 0x1000, 8190), (0x18ED, 0x0F3A, 0x1000, 0), 10230),
    ]
    for cfg_a, cfg_b, code_len in configs:
        out.job(SRC_LFSR, code_len, cfg_a, cfg_b)
        out.chips(ref.lfsr_code(cfg_a, cfg_b, code_len))
        picks = [0, 2 * code_len - 3, rng.randrange(2 * code_len)]
        if code_len > 8200:
            picks.append(2 * 8188 + 1)
        for phase in picks:
            out.group(phase, 700)


def case_boc(out, rng):
    cfg = ref.ca_config(5)
    out.job(SRC_LFSR, cfg["code_len"], cfg["a"], cfg["b"])
    out.chips(ref.lfsr_code(cfg["a"], cfg["b"], cfg["code_len"]))
    for phase in (0, 3, 2045, rng.randrange(2046)):
        out.group(phase, 800, subs=(SUB_SINE, SUB_COSINE))
    out.group(77, 800, subs=(SUB_COSINE,))


def case_memcode(out, rng):
    code = [rng.randrange(2) for _ in range(ref.MEMCODE_CHIPS)]
    words = [sum(bit << j for j, bit in enumerate(code[base:base + 32])) for base in range(0, len(code), 32)]
    for word, data in enumerate(words):
        out.mem_write(word, data)
    for word, data in enumerate(words):
        out.mem_read(SEL_CODE, word, data)
    for code_len in (4096, 1000, 1, 3, 37):
        out.job(SRC_MEMORY, code_len)
        out.chips(code[:code_len])
        for phase in phases(code_len, rng, 1)[:4]:
            out.group(phase, 600)
    out.mem_write(5, 0xDEADBEEF)
    out.mem_read(SEL_CODE, 5, 0xDEADBEEF)
    out.mem_read(SEL_CODE, 4, words[4])


def case_residue(out, rng):
    primes = [p for p in range(3, 62, 2) if all(p % d for d in range(3, p, 2))] + [10223, 10243]
    for prime in primes:
        out.job(SRC_WEIL, prime + 7, prime=prime, index=1, pos=1, build=BUILD_YES)
        out.table(prime, 1)
        words = residue_words(prime)
        for word in range(max(len(words), 2)):
            out.mem_read(SEL_RESIDUE, word, words[word] if word < len(words) else 0)
    out.job(SRC_WEIL, 10250, prime=10243, index=5, pos=3, build=BUILD_NO)
    out.table(10243, 1)
    # Abort a build, then the same prime builds again
    out.job(SRC_WEIL, 68, prime=61, index=3, pos=5, build=BUILD_YES)
    out.abort(700)
    out.table(10243, 0)
    out.job(SRC_WEIL, 68, prime=61, index=3, pos=5, build=BUILD_YES)
    out.table(61, 1)
    for word, data in enumerate(residue_words(61)):
        out.mem_read(SEL_RESIDUE, word, data)


def weil_job(out, rng, prime, index, pos, truncate, code_len, count=1, cycles=700):
    out.job(SRC_WEIL, code_len, prime=prime, index=index, pos=pos, truncate=truncate)
    out.chips(ref.weil_code(prime, index, pos, truncate, code_len))
    for phase in phases(code_len, rng, count):
        out.group(phase, cycles)


def case_weil_insert(out, rng):
    weil_job(out, rng, 10223, 5111, 412, 0, 10230, count=2, cycles=1200)
    weil_job(out, rng, 61, 5, 10, 0, 68)
    weil_job(out, rng, 61, 60, 1, 0, 68)
    weil_job(out, rng, 61, 7, 0, 0, 68)
    weil_job(out, rng, 13, 4, 30, 0, 40)
    weil_job(out, rng, 10223, 1, 10220, 0, 10230)


def case_weil_truncate(out, rng):
    weil_job(out, rng, 10243, 2678, 699, 1, 10230, count=2, cycles=1200)
    weil_job(out, rng, 61, 7, 20, 1, 50)
    weil_job(out, rng, 61, 100, 0, 1, 61)
    weil_job(out, rng, 13, 3, 40, 1, 45)


def case_weil_short(out, rng):
    # Runs that straddle a word and the table wrap cost three reads a period per stream,
    # which the port sustains at three quarters a sample from five chips up.
    for code_len in (5, 6, 9, 17):
        weil_job(out, rng, 17, 3, 16, 1, code_len, count=1, cycles=400)
        weil_job(out, rng, 61, 7, 47, 1, code_len, count=1, cycles=400)
        weil_job(out, rng, 61, 2, 12, 0, code_len + 7, count=1, cycles=400)


def case_abort(out, rng):
    cfg = ref.ca_config(3)
    out.job(SRC_LFSR, cfg["code_len"], cfg["a"], cfg["b"])
    out.chips(ref.lfsr_code(cfg["a"], cfg["b"], cfg["code_len"]))
    # Abort inside the seek, then inside the prefill
    out.run(1, 1, 2000, SUB_NONE, 0)
    out.abort(300)
    out.run(1, 1, 2, SUB_NONE, 0)
    out.abort(5)
    out.job(SRC_LFSR, cfg["code_len"], cfg["a"], cfg["b"])
    out.group(1500, 500)
    weil_job(out, rng, 61, 9, 4, 0, 68)
    out.run(1, 1, 11, SUB_NONE, 0)
    out.abort(5)
    out.group(11, 400)


CASES = {
    "lfsr_gps": case_lfsr_gps,
    "lfsr_short": case_lfsr_short,
    "boc": case_boc,
    "memcode": case_memcode,
    "residue": case_residue,
    "weil_insert": case_weil_insert,
    "weil_truncate": case_weil_truncate,
    "weil_short": case_weil_short,
    "abort": case_abort,
}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("case", choices=sorted(CASES))
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    options = parser.parse_args()
    ref.self_check()
    rng = random.Random(options.seed)
    out = Stream()
    CASES[options.case](out, rng)
    os.makedirs(options.out, exist_ok=True)
    out.write(os.path.join(options.out, "case.hex"), f"codegen case {options.case}, seed {options.seed}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
