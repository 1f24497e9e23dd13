#!/usr/bin/env python3
"""Checks of noncoh_ref.py against values worked out by hand from the specification."""

import os
import sys

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import noncoh_ref as ref  # noqa: E402


def hand_job(branches, thresh_pn, thresh_12):
    """Tiled N = 16, one valid branch, one pass a block, cells set through X only.

    Output positions 1, 2 and 3 hold bins -8, 4 and -4. Point 0 has 400 at bin -8,
    100 at bin 4 and 81 at bin -4. The lower guard point has 25 and the upper guard
    point 49 at bin -8, so the edge cell of point 0 resolves to 25 and that of the
    upper guard point to 49.
    """
    job = ref.Job(points=16, step=16, nc_shift=0, excl_phase=0, excl_bin=0, code_len=500,
                  thresh_pn=thresh_pn, thresh_12=thresh_12)
    values = {-1: {1: 5}, 0: {1: 20, 2: 10, 3: 9}, 1: {1: 7}}
    passes = []
    for point in (-1, 0, 1):
        cmd = ref.Block(first_pass=True, last_pass=True, last_block=point == 1,
                        guard_low=point == -1, guard_high=point == 1, point=point & 0x7F,
                        group_phase=7, valid_branches=1)
        cells = []
        for branch in range(branches):
            for pos in range(16):
                re = values[point].get(pos, 0) if branch == 0 else 3
                cells.append((branch, pos, re, 0, 0))
        passes.append((cmd, cells))
    return job, passes


# Point 0 leaves 100, 81, 25 and a zero cell of bin 0 in the list. The edge cell of the
# upper guard point is N bins above that of point 0, so the two match and 49 replaces 25.
# Kept cells are the 16 of point 0 (sum 206) and the upper edge cell (49). The window
# around 100 holds that cell alone, so n = 16 and the mean is 256 x 155 / 16 = 2480.
HAND_PEAKS = [(100, 0, 4), (81, 0, -4), (49, 1, -8), (0, 0, 0)]
HAND_NOISE = 2480
# 100 x 65536 >= Tpn x 2480 holds up to Tpn = 2642, 100 x 256 >= T12 x 81 up to T12 = 316
HAND_THRESHOLDS = [((2642, 316), True), ((2643, 316), False), ((2642, 317), False),
                   ((0, 0), True)]


def check_hand(branches):
    for (thresh_pn, thresh_12), detected in HAND_THRESHOLDS:
        job, passes = hand_job(branches, thresh_pn, thresh_12)
        result = ref.run_job(job, passes)
        got = [(p["value"], p["point"], p["bin"]) for p in result["peaks"]]
        assert got == HAND_PEAKS, got
        assert all(p["phase"] == 7 for p in result["peaks"])
        assert result["noise"] == HAND_NOISE, result["noise"]
        assert result["detected"] == detected, (thresh_pn, thresh_12)
        assert not result["saturated"]


def main():
    assert ref.power(3, 4, 0, 0) == (25, False)
    assert ref.power(3, 4, 0, 1) == (13, False)
    assert ref.power(3, 4, 1, 0) == (6, False)
    assert ref.power(-32768, -32768, 0, 0) == (65535, True)
    assert ref.power(-32768, -32768, 7, 18) == (1, False)
    assert ref.power(-32768, -32768, 7, 19) == (0, False)
    assert ref.power(255, 256, 0, 0) == (65535, True)
    assert ref.power(181, 0, 0, 0) == (32761, False)
    assert ref.bin_distance(17, 16) == 1
    assert ref.bin_distance(-15, 16) == 1
    assert ref.bin_distance(8, 16) == 8
    assert ref.phase_distance(-9, 10) == 1
    assert ref.bit_reverse(1, 4) == 8
    for branches in (1, 8):
        check_hand(branches)
    print("reference checks passed")


if __name__ == "__main__":
    main()
