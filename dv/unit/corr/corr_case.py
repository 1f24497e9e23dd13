#!/usr/bin/env python3
"""Write one correlator test case: mixed samples, replica bits and the expected FFT input."""

import argparse
import os
import random

FFT_CODES = {16: 0, 32: 1, 64: 2}
COH_W = 8


def requantize(x, shift):
    v = (x + (1 << (shift - 1))) >> shift if shift > 0 else x
    return max(-127, min(127, v))


def clamps(x, shift):
    """Whether the requantizer clamps the sum."""
    v = (x + (1 << (shift - 1))) >> shift if shift > 0 else x
    return v != requantize(x, shift)


def redundant_sign_bits(v):
    """Bits below the sign equal to it, in an 8-bit two's complement value."""
    bits = v & 0xFF
    sign = (bits >> 7) & 1
    count = 0
    for position in range(6, -1, -1):
        if (bits >> position) & 1 != sign:
            break
        count += 1
    return count


def frame_points(entries, points):
    frame = entries + [(0, 0)] * (points - len(entries))
    exponent = min(min(redundant_sign_bits(a), redundant_sign_bits(b)) for a, b in frame)
    shifted = []
    for a, b in frame:
        shifted.append(((a << exponent) & 0xFF, (b << exponent) & 0xFF))
    return exponent, shifted


def make_stream(rng, branches, segments, seg_len, gap_rate, anti=False):
    """One pass of samples. Each branch follows the sign of I with its own probability.

    With anti, odd branches follow the opposite sign, so their sums run negative.
    """
    follow = [rng.choice([0.5, 0.5, 0.8, 1.0]) for _ in range(branches)]
    silent = rng.random() < 0.2
    samples = []
    for _ in range(segments * seg_len):
        gap = rng.randint(1, 4) if rng.random() < gap_rate else 0
        if silent:
            i, q = 0, 0
        else:
            i, q = rng.randint(-9, 9), rng.randint(-9, 9)
        replica = 0
        for k in range(branches):
            if rng.random() < follow[k]:
                bit = 1 if (i < 0) != (anti and k % 2 == 1) else 0
            else:
                bit = rng.getrandbits(1)
            replica |= bit << k
        samples.append((gap, i, q, replica))
    return samples


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--branches", type=int, required=True)
    parser.add_argument("--segments", type=int, required=True)
    parser.add_argument("--seg-len", type=int, required=True)
    parser.add_argument("--points", type=int, required=True, choices=sorted(FFT_CODES))
    parser.add_argument("--coh-shift", type=int, required=True)
    parser.add_argument("--passes", type=int, required=True)
    parser.add_argument("--ready", type=int, default=70, help="FFT ready percentage")
    parser.add_argument("--gaps", type=float, default=0.1)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--anti", action="store_true", help="odd branches follow the opposite sign")
    args = parser.parse_args()

    assert 1 <= args.segments <= args.points
    assert 0 <= args.coh_shift <= 15
    rng = random.Random(args.seed * 7919 + args.branches)
    os.makedirs(args.out, exist_ok=True)

    stim_lines = []
    expect_lines = []
    sat_lines = []
    saturated = False
    for _ in range(args.passes):
        samples = make_stream(rng, args.branches, args.segments, args.seg_len, args.gaps, args.anti)
        for gap, i, q, replica in samples:
            stim_lines.append(f"{gap:x} {i & 0x1F:02x} {q & 0x1F:02x} {replica:x}")

        # Coherent sums per branch and segment
        for k in range(args.branches):
            entries = []
            for seg in range(args.segments):
                sum_i = sum_q = 0
                for gap, i, q, replica in samples[seg * args.seg_len:(seg + 1) * args.seg_len]:
                    sign = -1 if (replica >> k) & 1 else 1
                    sum_i += sign * i
                    sum_q += sign * q
                entries.append((requantize(sum_i, args.coh_shift), requantize(sum_q, args.coh_shift)))
                saturated = saturated or clamps(sum_i, args.coh_shift) or clamps(sum_q, args.coh_shift)
            exponent, points = frame_points(entries, args.points)
            for p, (re, im) in enumerate(points):
                first = int(p == 0)
                last = int(p == args.points - 1)
                pass_last = int(k == args.branches - 1)
                expect_lines.append(f"{re:02x} {im:02x} {k:x} {exponent:x} {first} {last} {pass_last}")
        # The saturation flag once this pass is written: any clamp so far in the job
        sat_lines.append(f"{int(saturated)}")

    with open(os.path.join(args.out, "case.txt"), "w") as handle:
        handle.write(f"{args.branches} {args.segments} {args.seg_len} {FFT_CODES[args.points]} "
                     f"{args.coh_shift} {args.passes} {args.ready}\n")
    with open(os.path.join(args.out, "stim.hex"), "w") as handle:
        handle.write("\n".join(stim_lines) + "\n")
    with open(os.path.join(args.out, "expect.hex"), "w") as handle:
        handle.write("\n".join(expect_lines) + "\n")
    with open(os.path.join(args.out, "sat.txt"), "w") as handle:
        handle.write("\n".join(sat_lines) + "\n")


if __name__ == "__main__":
    main()
