#!/usr/bin/env python3
"""Seek requests with held offers and aborts, and the code state each finished seek reports."""

import argparse
import os
import random
import sys
from types import SimpleNamespace

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from mrj_model import codes  # noqa: E402
from trk_codegen_vectors import (HISTORY, WINDOW, b1i_length_config, ca_config, random_config,  # noqa: E402
                                 stage_mask, window_bits)

STAGES = 14
CHANNELS = 64
TAGS = 4
SEEK_SLACK = 64
REQUESTS = 24

KINDS = ["ca", "b1i", "glonass", "random"]


def glonass_config():
    # 9-stage register with its output at stage 7, and the second register off
    return dict(code_len=511,
                lfsr_a_taps=stage_mask((5, 9)), lfsr_a_init=0x1FF, lfsr_a_out=stage_mask((7,)), lfsr_a_short=0,
                lfsr_b_taps=0, lfsr_b_init=0, lfsr_b_out=0, lfsr_b_short=0)


def parity(value):
    return bin(value).count("1") & 1


def register_trace(length, taps, init, out, short):
    """Stages, short-cycle count and output of one register at each chip of a period."""
    states, counts, chips = [], [], []
    state, count = init, 0
    for _ in range(length):
        states.append(state)
        counts.append(count)
        chips.append(parity(state & out))
        count += 1
        if short and count == short:
            state, count = init, 0
        else:
            state = ((state << 1) | parity(state & taps)) & ((1 << STAGES) - 1)
    return states, counts, chips


def code_config(rng, kind):
    if kind == "ca":
        return ca_config(rng.randrange(1, 33))
    if kind == "b1i":
        return b1i_length_config(*rng.choice([(0, 0), (0, 1023), (700, 0), (rng.randrange(1, 2046), 0)]))
    if kind == "glonass":
        return glonass_config()
    return random_config(rng)


def seek_result(cfg, start):
    """Code state that a seek to start leaves, with the window from two chips before it and the registers after it."""
    length = cfg["code_len"]
    a_states, a_counts, a_chips = register_trace(length, cfg["lfsr_a_taps"], cfg["lfsr_a_init"],
                                                 cfg["lfsr_a_out"], cfg["lfsr_a_short"])
    b_states, b_counts, b_chips = register_trace(length, cfg["lfsr_b_taps"], cfg["lfsr_b_init"],
                                                 cfg["lfsr_b_out"], cfg["lfsr_b_short"])
    chips = [a ^ b for a, b in zip(a_chips, b_chips)]

    # The register trace must give the acquisition model's chips
    reference = codes.lfsr_chips(SimpleNamespace(**cfg))
    if chips != [int(chip) for chip in reference]:
        raise SystemExit("register trace departs from the LFSR model")

    base = (start - HISTORY) % length
    index = (base + WINDOW) % length
    return dict(window=window_bits(chips, base), index=index,
                a_state=a_states[index], a_count=a_counts[index],
                b_state=b_states[index], b_count=b_counts[index])


def build(seed):
    rng = random.Random(seed)

    # Every kind with start chips 0 and 1 first, then random picks
    plan = [(kind, start) for start in (0, 1) for kind in KINDS]
    while len(plan) < REQUESTS:
        plan.append((rng.choice(KINDS), None))
    head, tail = plan[:4], plan[4:]
    rng.shuffle(tail)
    plan = head + tail

    aborted = {2, rng.randrange(5, REQUESTS - 2)}
    requests = []
    busy = 0
    previous_channel = None
    for number, (kind, start) in enumerate(plan):
        cfg = code_config(rng, kind)
        length = cfg["code_len"]
        if start is None:
            start = rng.choice([0, 1, 2, length - 1, rng.randrange(length), rng.randrange(length)])
        steps = (start - HISTORY) % length + WINDOW

        # Mostly raised while the previous seek runs, so that it is held
        roll = rng.random()
        if number == 0:
            gap = rng.randrange(4)
        elif roll < 0.2:
            gap = 0
        elif roll < 0.6:
            gap = rng.randrange(1, 16)
        elif roll < 0.8:
            gap = rng.randrange(max(1, busy // 2))
        else:
            gap = busy + rng.randrange(80)

        abort = 0
        if number in aborted or rng.random() < 0.1:
            abort = rng.randrange(1, steps // 2 + 2)
        busy = abort if abort else steps + 2

        channel = rng.choice([c for c in range(CHANNELS) if c != previous_channel])
        previous_channel = channel
        requests.append(dict(channel=channel, tag=rng.randrange(TAGS), cfg=cfg, start=start, gap=gap,
                             abort=abort))

    results = [dict(channel=r["channel"], tag=r["tag"], **seek_result(r["cfg"], r["start"]))
               for r in requests if not r["abort"]]
    limit = 4 * sum(r["cfg"]["code_len"] + SEEK_SLACK + r["gap"] for r in requests) + 10000
    return requests, results, limit


def write(folder, requests, results, limit):
    os.makedirs(folder, exist_ok=True)
    with open(os.path.join(folder, "requests.txt"), "w") as handle:
        handle.write(f"{len(requests):x} {limit:x}\n")
        for request in requests:
            cfg = request["cfg"]
            fields = [request["channel"], request["tag"], cfg["code_len"],
                      cfg["lfsr_a_taps"], cfg["lfsr_a_init"], cfg["lfsr_a_out"], cfg["lfsr_a_short"],
                      cfg["lfsr_b_taps"], cfg["lfsr_b_init"], cfg["lfsr_b_out"], cfg["lfsr_b_short"],
                      request["start"], request["gap"], request["abort"]]
            handle.write(" ".join(f"{value:x}" for value in fields) + "\n")
    keys = ["channel", "tag", "window", "index", "a_state", "a_count", "b_state", "b_count"]
    with open(os.path.join(folder, "results.txt"), "w") as handle:
        handle.write(f"{len(results):x}\n")
        for result in results:
            handle.write(" ".join(f"{result[key]:x}" for key in keys) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    write(args.out, *build(args.seed))


if __name__ == "__main__":
    main()
