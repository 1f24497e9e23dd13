#!/usr/bin/env python3
"""Code generator vectors for Weil and memory codes: table builds, memory codes, starts and visits.

Chips, residue tables and memory-code words come from the acquisition model's code generators.
The window of a clock is chips base to base + 6 of the periodic code, the base starting two chips
before the start chip and advancing by the clock's step, as in the LFSR vectors.
"""

import argparse
import os
import random
import sys
from types import SimpleNamespace

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from mrj_model import codes  # noqa: E402

WINDOW = 7
HISTORY = 2
FRAME = 33
LEAD = 12
WRITE_BACK = 6
RESIDUE_WORDS = 512
MEM_WORDS = 128

SOURCE_LFSR, SOURCE_WEIL, SOURCE_MEMORY = 0, 1, 2


def channel(source, code_len, start, weil_mode=0, table=0, slot=0, index=0, pos=1, lfsr=None):
    fields = dict(lfsr_a_taps=0, lfsr_a_init=0, lfsr_a_out=0, lfsr_a_short=0,
                  lfsr_b_taps=0, lfsr_b_init=0, lfsr_b_out=0, lfsr_b_short=0)
    if lfsr:
        fields.update(lfsr)
    return dict(source=source, code_len=code_len, start=start, weil_mode=weil_mode, table=table,
                slot=slot, index=index, pos=pos, **fields)


def chips_of(cfg, primes, slots):
    if cfg["source"] == SOURCE_LFSR:
        return codes.lfsr_chips(SimpleNamespace(**cfg))
    if cfg["source"] == SOURCE_WEIL:
        job = SimpleNamespace(code_len=cfg["code_len"], weil_prime=primes[cfg["table"]],
                              weil_index=cfg["index"], weil_pos=cfg["pos"], weil_mode=cfg["weil_mode"])
        return codes.weil_chips(job)
    words = slots[cfg["slot"]]
    return [(words[n // 32] >> (n % 32)) & 1 for n in range(cfg["code_len"])]


def residue_words(prime):
    table = list(codes.legendre_table(prime)) + [0] * (32 * RESIDUE_WORDS - prime)
    return [sum(int(table[32 * i + b]) << b for b in range(32)) for i in range(RESIDUE_WORDS)]


def near(rng, anchor, length, spread=40):
    return (anchor + rng.randrange(-spread, spread)) % length


def configure(rng, mode):
    """Table primes, memory slots in use and the channels of one case."""
    primes = [10223, 10243]
    slots = {}
    chans = []
    if mode == "l1c":
        for _ in range(4):
            pos = rng.choice([1, 2, rng.randrange(1, 10224), 10223, 10222])
            start = rng.choice([near(rng, pos, 10230, 20), near(rng, 0, 10230), rng.randrange(10230)])
            chans.append(channel(SOURCE_WEIL, 10230, start, 0, 0, 0, rng.randrange(10223), pos))
    elif mode == "b1c":
        for _ in range(4):
            pos = rng.choice([1, rng.randrange(1, 10244), 10243])
            start = rng.choice([near(rng, 0, 10230), rng.randrange(10230), near(rng, 10243 - pos, 10230)])
            chans.append(channel(SOURCE_WEIL, 10230, start, 1, 1, 0, rng.randrange(10243), pos))
    elif mode == "memory":
        for number in range(4):
            slot = rng.randrange(16)
            slots[slot] = [rng.randrange(1 << 32) for _ in range(MEM_WORDS)]
            length = rng.choice([4092, 4096, rng.randrange(128, 4097)])
            start = rng.choice([near(rng, 0, length), rng.randrange(length)])
            chans.append(channel(SOURCE_MEMORY, length, start, slot=slot))
    else:
        # Short tables, codes longer than twice the prime, and an LFSR channel between them
        primes = [rng.choice([127, 131, 251, 1021]), rng.choice([61, 67, 509])]
        if mode == "tiny":
            primes = [rng.choice([3, 5, 7]), rng.choice([11, 13, 17])]
        for number in range(5):
            kind = rng.choice(["weil", "weil", "memory", "lfsr"]) if number else "lfsr"
            if kind == "lfsr":
                chans.append(channel(SOURCE_LFSR, 1023, rng.randrange(1023), lfsr=codes.ca_lfsr(1 + number)))
            elif kind == "memory":
                slot = rng.randrange(16)
                slots[slot] = [rng.randrange(1 << 32) for _ in range(MEM_WORDS)]
                length = rng.randrange(128, 4097)
                chans.append(channel(SOURCE_MEMORY, length, rng.randrange(length), slot=slot))
            else:
                table = rng.randrange(2)
                prime = primes[table]
                length = rng.choice([max(128, prime + 7), rng.randrange(128, 16384), max(128, prime - 3)])
                pos = rng.randrange(1, prime + 1)
                chans.append(channel(SOURCE_WEIL, length, rng.randrange(length), rng.randrange(2), table, 0,
                                     rng.randrange(prime), pos))
    return primes, slots, chans


def steps_of(rng, mode, clocks):
    if mode == "memory":
        return [rng.choice([1, 1, 1, 2, 0]) for _ in range(clocks)]
    return [rng.choice([2] * 6 + [1, 1, 0]) for _ in range(clocks)]


def schedule(rng, mode, chans, chip_lists, rounds):
    cycles = {}

    def at(cycle):
        return cycles.setdefault(cycle, dict(fetch=0, fetch_ch=0, write=0, write_ch=0, start=0, step_valid=0,
                                             step=0, end=0, check=0, window=0))

    bases = [(c["start"] - HISTORY) % c["code_len"] for c in chans]
    frame = 4
    for _ in range(rounds):
        for number, cfg in enumerate(chans):
            cut = rng.randrange(2)
            # Now and then a start visit whose first clock comes late in its frame
            delay = rng.choice([0] * 6 + [rng.randrange(1, FRAME)])
            if at(frame)["write"]:
                frame += 1
            at(frame).update(fetch=1, fetch_ch=number)
            start = frame + LEAD + delay
            clocks = FRAME + cut - delay
            at(start)["start"] = 1
            length = cfg["code_len"]
            for clock, step in enumerate(steps_of(rng, mode, clocks)):
                entry = at(start + clock + 1)
                entry["check"] = 1
                entry["window"] = sum(int(chip_lists[number][(bases[number] + i) % length]) << i
                                      for i in range(WINDOW))
                entry["step_valid"], entry["step"] = 1, step
                bases[number] = (bases[number] + step) % length
            last = start + clocks
            at(last)["end"] = 1
            at(last + WRITE_BACK).update(write=1, write_ch=number)
            frame += FRAME + cut + rng.choice([0] * 8 + [rng.randrange(1, 40)])
    last = max(cycles) + 4
    return [at(c) for c in range(last)]


def write(folder, primes, slots, chans, chip_lists, cycles):
    os.makedirs(folder, exist_ok=True)
    with open(os.path.join(folder, "tables.txt"), "w") as handle:
        handle.write(f"{primes[0]:x} {primes[1]:x}\n")
        for table, prime in enumerate(primes):
            for word in residue_words(prime):
                handle.write(f"{word:x}\n")
    with open(os.path.join(folder, "memory.txt"), "w") as handle:
        handle.write(f"{len(slots) * MEM_WORDS:x}\n")
        for slot, words in sorted(slots.items()):
            for index, word in enumerate(words):
                handle.write(f"{slot * MEM_WORDS + index:x} {word:x}\n")
    keys = ["source", "code_len", "weil_mode", "table", "slot", "index", "pos", "start",
            "lfsr_a_taps", "lfsr_a_init", "lfsr_a_out", "lfsr_a_short",
            "lfsr_b_taps", "lfsr_b_init", "lfsr_b_out", "lfsr_b_short"]
    with open(os.path.join(folder, "channels.txt"), "w") as handle:
        handle.write(f"{len(chans):x}\n")
        for cfg, chips in zip(chans, chip_lists):
            length = cfg["code_len"]
            base = (cfg["start"] - HISTORY) % length
            window = sum(int(chips[(base + i) % length]) << i for i in range(WINDOW))
            handle.write(" ".join(f"{cfg[key]:x}" for key in keys) + f" {window:x}\n")
    keys = ["fetch", "fetch_ch", "write", "write_ch", "start", "step_valid", "step", "end", "check", "window"]
    with open(os.path.join(folder, "cycles.txt"), "w") as handle:
        handle.write(f"{len(cycles):x}\n")
        for entry in cycles:
            handle.write(" ".join(f"{entry[key]:x}" for key in keys) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", required=True)
    parser.add_argument("--mode", choices=["l1c", "b1c", "memory", "mixed", "tiny"], required=True)
    parser.add_argument("--rounds", type=int, default=30)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    primes, slots, chans = configure(rng, args.mode)
    chip_lists = [chips_of(cfg, primes, slots) for cfg in chans]
    cycles = schedule(rng, args.mode, chans, chip_lists, args.rounds)
    write(args.out, primes, slots, chans, chip_lists, cycles)


if __name__ == "__main__":
    main()
