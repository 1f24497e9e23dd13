#!/usr/bin/env python3
"""LFSR code generator vectors: seeks, then visits with their chip windows and write-backs.

Every chip comes from the acquisition model's LFSR generator, and the window of a clock is
chips base to base + 6 of the periodic code, the base advancing by the clock's step.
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
VISIT_CLOCKS = 33


def stage_mask(stages):
    mask = 0
    for stage in stages:
        mask |= 1 << (stage - 1)
    return mask


def ca_config(prn):
    fields = codes.ca_lfsr(prn)
    return dict(code_len=1023, **fields)


def b1i_length_config(short_a=0, short_b=0):
    # 11-stage pair with a period of 2,046 chips, one chip short of the m-sequence
    return dict(code_len=2046,
                lfsr_a_taps=stage_mask((1, 7, 8, 9, 10, 11)), lfsr_a_init=0x2AA,
                lfsr_a_out=stage_mask((11,)), lfsr_a_short=short_a,
                lfsr_b_taps=stage_mask((1, 2, 3, 4, 5, 8, 9, 11)), lfsr_b_init=0x2AA,
                lfsr_b_out=stage_mask((1, 3)), lfsr_b_short=short_b)


def random_config(rng):
    short_choices = [0, 0, 1, 2, 3, 4, 7, rng.randrange(5, 3000)]
    return dict(code_len=rng.choice([128, 129, 511, rng.randrange(128, 4000)]),
                lfsr_a_taps=rng.randrange(1 << 14), lfsr_a_init=rng.randrange(1 << 14),
                lfsr_a_out=rng.randrange(1 << 14), lfsr_a_short=rng.choice(short_choices),
                lfsr_b_taps=rng.randrange(1 << 14), lfsr_b_init=rng.randrange(1 << 14),
                lfsr_b_out=rng.randrange(1 << 14), lfsr_b_short=rng.choice(short_choices))


def window_bits(chips, base):
    length = len(chips)
    return sum(int(chips[(base + i) % length]) << i for i in range(WINDOW))


def step_list(rng, mode, clocks):
    if mode == "one":
        return [rng.choice([1] * 12 + [0, 2]) for _ in range(clocks)]
    if mode == "two":
        return [rng.choice([2] * 14 + [1, 3]) for _ in range(clocks)]
    if mode == "three":
        return [3] * clocks
    return [rng.randrange(4) for _ in range(clocks)]


def build(args):
    rng = random.Random(args.seed)
    if args.mode == "ca":
        configs = [ca_config(prn) for prn in (1, 7, 19, 32)]
        starts = [1023 - 40, 0, 1, 500]
        steps = "one"
    elif args.mode == "b1i":
        configs = [b1i_length_config(), b1i_length_config(0, 1023), b1i_length_config(700, 0)]
        starts = [2046 - 90, 1, rng.randrange(2046)]
        steps = "two"
    elif args.mode == "three":
        configs = [b1i_length_config(), ca_config(3)]
        starts = [2046 - 30, 1023 - 10]
        steps = "three"
    elif args.mode == "seek":
        configs = [ca_config(5), b1i_length_config(), ca_config(9), b1i_length_config(0, 1023)]
        starts = [0, 2045, 2, 1]
        steps = "mixed"
    elif args.mode == "single":
        configs = [ca_config(11)]
        starts = [1023 - 60]
        steps = "mixed"
    elif args.mode == "short":
        configs = [random_config(rng) for _ in range(3)]
        for cfg, (short_a, short_b) in zip(configs, [(1, 2), (2, 3), (3, 1)]):
            cfg.update(lfsr_a_short=short_a, lfsr_b_short=short_b)
        starts = [rng.randrange(cfg["code_len"]) for cfg in configs]
        steps = "mixed"
    else:
        configs = [random_config(rng) for _ in range(3)]
        starts = [rng.randrange(cfg["code_len"]) for cfg in configs]
        steps = "mixed"

    channels = []
    for number, (cfg, start) in enumerate(zip(configs, starts)):
        chips = codes.lfsr_chips(SimpleNamespace(**cfg))
        base = (start - HISTORY) % cfg["code_len"]
        abort_after = rng.choice([0, 3, 40]) if args.mode in ("seek", "random") else 0
        channels.append(dict(number=number, cfg=cfg, start=start, chips=chips, base=base,
                             abort_after=abort_after, last_end=None))

    cycles = {}

    def at(cycle):
        return cycles.setdefault(cycle, dict(start=0, load=0, load_ch=0, step_valid=0, step=0, end=0,
                                             end_ch=0, wb_window=0, wb_index=0, check=0, window=0))

    cycle = 2
    previous_start = 0
    for round_index in range(args.rounds):
        for channel in channels:
            clocks = VISIT_CLOCKS + rng.randrange(2)
            gap = rng.choice([0, 0, 0, 1, 5]) if round_index or channel["number"] else 0
            start = cycle + gap
            if channel["last_end"] is not None:
                start = max(start, channel["last_end"] + 2)
            # The fetch comes after the previous visit started and after this channel's write-back
            earliest = previous_start + 1
            if channel["last_end"] is not None:
                earliest = max(earliest, channel["last_end"] + 2)
            load = start if rng.random() < 0.2 else rng.randrange(earliest, start + 1)
            entry = at(load)
            entry["load"], entry["load_ch"] = 1, channel["number"]
            at(start)["start"] = 1
            length = channel["cfg"]["code_len"]
            for clock, step in enumerate(step_list(rng, steps, clocks)):
                entry = at(start + clock + 1)
                entry["check"], entry["window"] = 1, window_bits(channel["chips"], channel["base"])
                entry["step_valid"], entry["step"] = 1, step
                channel["base"] = (channel["base"] + step) % length
            end = start + clocks
            entry = at(end)
            entry["end"], entry["end_ch"] = 1, channel["number"]
            entry["wb_window"] = window_bits(channel["chips"], channel["base"])
            entry["wb_index"] = (channel["base"] + WINDOW) % length
            channel["last_end"] = end
            previous_start = start
            cycle = end
    last = max(cycles) + 4
    return channels, [at(c) for c in range(last)]


def write(folder, channels, cycles):
    os.makedirs(folder, exist_ok=True)
    with open(os.path.join(folder, "channels.txt"), "w") as handle:
        handle.write(f"{len(channels):x}\n")
        for channel in channels:
            cfg = channel["cfg"]
            length = cfg["code_len"]
            seek_base = (channel["start"] - HISTORY) % length
            fields = [channel["number"], length,
                      cfg["lfsr_a_taps"], cfg["lfsr_a_init"], cfg["lfsr_a_out"], cfg["lfsr_a_short"],
                      cfg["lfsr_b_taps"], cfg["lfsr_b_init"], cfg["lfsr_b_out"], cfg["lfsr_b_short"],
                      channel["start"], window_bits(channel["chips"], seek_base),
                      (seek_base + WINDOW) % length, channel["abort_after"]]
            handle.write(" ".join(f"{value:x}" for value in fields) + "\n")
    keys = ["start", "load", "load_ch", "step_valid", "step", "end", "end_ch", "wb_window", "wb_index",
            "check", "window"]
    with open(os.path.join(folder, "cycles.txt"), "w") as handle:
        handle.write(f"{len(cycles):x}\n")
        for entry in cycles:
            handle.write(" ".join(f"{entry[key]:x}" for key in keys) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", required=True)
    parser.add_argument("--mode", choices=["ca", "b1i", "three", "seek", "single", "short", "random"], required=True)
    parser.add_argument("--rounds", type=int, default=40)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    channels, cycles = build(args)
    write(args.out, channels, cycles)


if __name__ == "__main__":
    main()
