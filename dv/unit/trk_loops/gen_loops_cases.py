#!/usr/bin/env python3
"""Vector file for the loops testbench, from the tracking engine model's loop arithmetic."""

import argparse
import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "trk_model"))

from mrj_trk_model import arith  # noqa: E402
from mrj_trk_model.config import ChannelConfig  # noqa: E402
from mrj_trk_model.loops import ChannelLoops, LockConfig, STEP_CODES  # noqa: E402
from mrj_trk_model.sync import Interval  # noqa: E402

CHANNEL_W = 6
INTERVAL_W = 27
STATE_LIMIT = 1 << 62
TAPS = 5
VE, E, P, L, VL = range(TAPS)


def pack(fields):
    """Packed struct value, first field in the most significant bits."""
    value = 0
    for width, field in fields:
        value = (value << width) | (field & ((1 << width) - 1))
    return value


def hexword(fields):
    return format(pack(fields), "x")


class Case:
    """One update: interval, loop state, settings and the expected outputs."""

    def __init__(self, rng):
        self.rng = rng
        self.channel = rng.randrange(1 << CHANNEL_W)
        self.tag = rng.randrange(4)
        self.last_epoch = rng.randrange(1 << 32)
        self.epochs = rng.randint(1, 20)
        self.four_quadrant = rng.randrange(2)
        self.sums = [(0, 0)] * TAPS
        self.state = dict(f1=0, f2=0, c2=0, mode=0, loss=0, pl=0, cn0_valid=0, cn0=0, sa=0, sq=0, sw=0,
                          cn0_count=0, cn0_epochs=0, prev_valid=0, prev_epoch=0, prev_epochs=0,
                          prev_angle=0, prev_four=0, early=0, late=0, seen=0)
        self.cfg = dict(pull_in=0, track=1, epoch_ms=1, bump_on=0, bump_window=1, bump_count=1, aid=0,
                        carr_word=0, code_word=1 << 30)
        self.profiles = [[(0, 0)] * 7 for _ in range(4)]
        self.lock = dict(pl_shift=0, cn0_log2=0, loss_count=0, pl_lock=0, pl_loss=0, cn0_thresh=0)

    # Reference
    def run(self):
        cfg = ChannelConfig(boc=self.cfg["bump_on"], bump_count=self.cfg["bump_count"] if self.cfg["bump_on"] else 0,
                            bump_window=self.cfg["bump_window"], pull_in=self.cfg["pull_in"],
                            track=self.cfg["track"], epoch_ms=self.cfg["epoch_ms"], aid=self.cfg["aid"],
                            carr_word=self.cfg["carr_word"],
                            code_word_frac=self.cfg["code_word"] & 0xFFFF_FFFF,
                            code_word_int=self.cfg["code_word"] >> 32)
        lock = LockConfig(self.lock["pl_shift"], self.lock["cn0_log2"], self.lock["loss_count"],
                          self.lock["pl_lock"], self.lock["pl_loss"], self.lock["cn0_thresh"])
        loops = ChannelLoops(self.channel, self.tag, cfg, self.profiles, lock)
        s = self.state
        loops.f1, loops.f2, loops.c2 = s["f1"], s["f2"], s["c2"]
        loops.state, loops.loss, loops.pl = s["mode"], s["loss"], s["pl"]
        loops.cn0, loops.cn0_valid = s["cn0"], bool(s["cn0_valid"])
        loops.sa, loops.sq, loops.sw = s["sa"], s["sq"], s["sw"]
        loops.cn0_count, loops.cn0_epochs = s["cn0_count"], s["cn0_epochs"]
        loops.previous = ((s["prev_epoch"], s["prev_epochs"], s["prev_angle"], bool(s["prev_four"]))
                          if s["prev_valid"] else None)
        loops.count_early, loops.count_late, loops.count_window = s["early"], s["late"], s["seen"]
        interval = Interval(self.channel, self.tag, self.last_epoch, self.epochs, bool(self.four_quadrant),
                            list(self.sums), 0)
        update, events = loops.take(interval)
        previous = loops.previous
        self.new_state = dict(f1=loops.f1, f2=loops.f2, c2=loops.c2, mode=loops.state, loss=loops.loss,
                              pl=loops.pl, cn0_valid=int(loops.cn0_valid), cn0=loops.cn0, sa=loops.sa,
                              sq=loops.sq, sw=loops.sw, cn0_count=loops.cn0_count,
                              cn0_epochs=loops.cn0_epochs or 0, prev_valid=1, prev_epoch=previous[0],
                              prev_epochs=previous[1], prev_angle=previous[2], prev_four=int(previous[3]),
                              early=loops.count_early, late=loops.count_late, seen=loops.count_window)
        self.update = update
        self.events = (int("PHASE_LOCK" in events), int("LOSS_OF_LOCK" in events))
        return self

    # Packing, in the field order of mrj_trk_pkg
    @staticmethod
    def state_fields(s):
        return [(64, s["f1"]), (64, s["f2"]), (64, s["c2"]), (1, s["mode"]), (8, s["loss"]), (17, s["pl"]),
                (1, s["cn0_valid"]), (10, s["cn0"]), (35, s["sa"]), (36, s["sq"]), (63, s["sw"]),
                (8, s["cn0_count"]), (5, s["cn0_epochs"]), (1, s["prev_valid"]), (32, s["prev_epoch"]),
                (5, s["prev_epochs"]), (16, s["prev_angle"]), (1, s["prev_four"]), (8, s["early"]),
                (8, s["late"]), (8, s["seen"])]

    def line(self):
        sums = []
        for tap in reversed(range(TAPS)):
            sums += [(INTERVAL_W, self.sums[tap][0]), (INTERVAL_W, self.sums[tap][1])]
        interval = [(CHANNEL_W, self.channel), (2, self.tag), (32, self.last_epoch), (5, self.epochs),
                    (1, self.four_quadrant), (20, 0)] + sums
        c = self.cfg
        cfg = [(2, c["pull_in"]), (2, c["track"]), (5, c["epoch_ms"]), (1, c["bump_on"]), (8, c["bump_window"]),
               (8, c["bump_count"]), (24, c["aid"]), (32, c["carr_word"]), (33, c["code_word"])]
        profiles = []
        for profile in reversed(self.profiles):
            for mant, shift in profile:
                profiles += [(16, mant), (6, shift)]
        k = self.lock
        lock = [(4, k["pl_shift"]), (4, k["cn0_log2"]), (8, k["loss_count"]), (16, k["pl_lock"]),
                (16, k["pl_loss"]), (10, k["cn0_thresh"])]
        u = self.update
        update = [(CHANNEL_W, u.channel), (2, u.tag), (32, u.target), (32, u.carr_word), (33, u.code_word),
                  (2, STEP_CODES[u.step]), (1, u.loop_state), (10, u.cn0)]
        words = [hexword(interval), hexword(self.state_fields(self.state)), hexword(cfg), hexword(profiles),
                 hexword(lock), hexword(update), hexword(self.state_fields(self.new_state)),
                 hexword([(1, self.events[0]), (1, self.events[1])])]
        return "C " + " ".join(words)


def signed_random(rng, bits):
    """Full-range value of a signed width, with small and extreme values mixed in."""
    pick = rng.random()
    if pick < 0.1:
        return rng.choice([0, 1, -1, (1 << (bits - 1)) - 1, -(1 << (bits - 1))])
    if pick < 0.4:
        return rng.randint(-(1 << rng.randint(1, bits - 1)), (1 << rng.randint(1, bits - 1)))
    return rng.randint(-(1 << (bits - 1)), (1 << (bits - 1)) - 1)


def random_tap(rng):
    limit = (1 << (INTERVAL_W - 1)) - 1
    i = max(-limit - 1, min(limit, signed_random(rng, INTERVAL_W)))
    q = max(-limit - 1, min(limit, signed_random(rng, INTERVAL_W)))
    return (i, q)


def random_case(rng):
    case = Case(rng)
    case.sums = [random_tap(rng) for _ in range(TAPS)]
    if rng.random() < 0.2:
        case.sums[E] = case.sums[L]
    if rng.random() < 0.1:
        case.sums[rng.choice([E, L, P])] = (0, 0)
    s = case.state
    for name in ("f1", "f2", "c2"):
        s[name] = rng.choice([rng.randint(-STATE_LIMIT, STATE_LIMIT - 1),
                              rng.randint(-(1 << 40), 1 << 40),
                              STATE_LIMIT - 1 - rng.randrange(1 << 50),
                              -STATE_LIMIT + rng.randrange(1 << 50)])
    s["mode"] = rng.randrange(2)
    s["loss"] = rng.randrange(256)
    s["pl"] = rng.randint(-(1 << 15), 1 << 15)
    s["cn0_valid"] = rng.randrange(2)
    s["cn0"] = rng.randrange(1024)
    case.lock = dict(pl_shift=rng.randrange(16), cn0_log2=rng.choice([0, rng.randint(1, 8)]),
                     loss_count=rng.randrange(256), pl_lock=rng.randint(-(1 << 15), (1 << 15) - 1),
                     pl_loss=rng.randint(-(1 << 15), (1 << 15) - 1), cn0_thresh=rng.randrange(1024))
    total = 1 << case.lock["cn0_log2"]
    if case.lock["cn0_log2"]:
        s["cn0_count"] = rng.choice([0, total - 1, rng.randrange(total)])
    else:
        s["cn0_count"] = rng.randrange(256)
    s["cn0_epochs"] = rng.choice([case.epochs, rng.randint(1, 20)])
    count = s["cn0_count"]
    if rng.random() < 0.5:
        # Sums of earlier intervals, so that the estimate sees real ratios
        for _ in range(count):
            i, q = random_tap(rng)
            s["sa"] += abs(i)
            s["sq"] += q if i >= 0 else -q
            s["sw"] += i * i + q * q
    else:
        s["sa"] = rng.randrange(1 << 34)
        s["sq"] = rng.randint(-(1 << 34), 1 << 34)
        s["sw"] = rng.randrange(1 << 61)
    s["prev_valid"] = rng.randrange(2)
    s["prev_epoch"] = rng.choice([(case.last_epoch - case.epochs) & 0xFFFF_FFFF, rng.randrange(1 << 32)])
    s["prev_epochs"] = rng.choice([case.epochs, rng.randint(1, 20)])
    s["prev_angle"] = rng.randint(-(1 << 15), (1 << 15) - 1)
    s["prev_four"] = rng.randrange(2)
    window = rng.choice([rng.randint(1, 255), rng.randint(1, 4)])
    s["seen"] = rng.choice([rng.randrange(window), window - 1])
    s["early"] = rng.randint(0, s["seen"])
    s["late"] = rng.randint(0, s["seen"])
    case.cfg = dict(pull_in=rng.randrange(4), track=rng.randrange(4), epoch_ms=rng.randint(1, 31),
                    bump_on=rng.randrange(2), bump_window=window, bump_count=rng.randint(1, window),
                    aid=rng.randrange(1 << 24), carr_word=rng.randrange(1 << 32),
                    code_word=rng.randint(1, 5 << 30))
    case.profiles = [[(rng.randrange(1 << 16), rng.choice([rng.randrange(64), rng.randint(28, 40)]))
                      for _ in range(7)] for _ in range(4)]
    return case.run()


def saturation_case(rng):
    """Filter states at the clamp, pushed outward by the largest errors."""
    case = random_case(rng)
    sign = rng.choice([1, -1])
    s = case.state
    for name in ("f1", "f2", "c2"):
        s[name] = STATE_LIMIT - 1 - rng.randrange(1 << 20) if sign > 0 else -STATE_LIMIT + rng.randrange(1 << 20)
    case.profiles = [[(0xFFFF, rng.randrange(8)) for _ in range(7)] for _ in range(4)]
    angle = rng.randint(1 << 12, 1 << 14)
    case.sums[P] = (1 << 20, sign * angle * 64)
    case.sums[E] = (1 << 24, 0) if sign > 0 else (0, 0)
    case.sums[L] = (0, 0) if sign > 0 else (1 << 24, 0)
    return case.run()


def threshold_case(rng):
    """Lock and loss thresholds equal to the PL and C/N0 that the interval leaves."""
    case = random_case(rng)
    case.lock["cn0_log2"] = rng.choice([0, 1, 2])
    case.state["cn0_count"] = (1 << case.lock["cn0_log2"]) - 1 if case.lock["cn0_log2"] else 0
    case.run()
    case.lock["pl_lock"] = case.new_state["pl"] if case.new_state["pl"] < (1 << 15) else (1 << 15) - 1
    case.lock["pl_loss"] = case.lock["pl_lock"]
    case.lock["cn0_thresh"] = case.new_state["cn0"]
    case.lock["loss_count"] = min(255, case.state["loss"] + 1)
    return case.run()


def divider_edge_cases(rng):
    """E and L of equal, zero and one-sided magnitudes, and a zero prompt."""
    cases = []
    for pattern in range(8):
        case = random_case(rng)
        if pattern == 0:
            case.sums[E] = case.sums[L] = (0, 0)
        elif pattern == 1:
            case.sums[E] = case.sums[L]
        elif pattern == 2:
            case.sums[E] = (0, 0)
        elif pattern == 3:
            case.sums[L] = (0, 0)
        elif pattern == 4:
            case.sums[P] = (0, 0)
        elif pattern == 5:
            case.sums[P] = (rng.randint(1, 1 << 26), 0)
        elif pattern == 6:
            case.sums[P] = (0, rng.randint(1, 1 << 26))
        else:
            value = rng.randint(1, 1 << 25)
            case.sums[P] = (value, -value)
        cases.append(case.run())
    return cases


def chain(rng, steps, prompt_of, setup):
    """Intervals in sequence, each from the loop state that the one before left."""
    cases = []
    case = Case(rng)
    setup(case)
    epoch = rng.randrange(1 << 32)
    for index in range(steps):
        case.last_epoch = epoch
        case.sums = [random_tap(rng) for _ in range(TAPS)]
        case.sums[P] = prompt_of(index)
        cases.append(case.run())
        following = Case(rng)
        following.__dict__.update({k: v for k, v in case.__dict__.items()
                                   if k in ("channel", "tag", "epochs", "four_quadrant", "cfg", "profiles", "lock")})
        following.state = dict(case.new_state)
        case = following
        epoch = (epoch + case.epochs) & 0xFFFF_FFFF
    return cases


def lock_chains(rng):
    """Pull-in to tracking on an in-phase prompt, then loss of lock on a quadrature one."""

    def setup(case):
        case.epochs = rng.choice([1, 5, 20])
        case.four_quadrant = 0
        case.lock = dict(pl_shift=rng.randint(1, 4), cn0_log2=rng.choice([0, 2, 3]),
                         loss_count=rng.randint(1, 6), pl_lock=rng.randint(8000, 20000),
                         pl_loss=rng.randint(-4000, 4000), cn0_thresh=rng.choice([0, 200]))
        case.cfg = dict(pull_in=0, track=1, epoch_ms=rng.choice([1, 4, 20]), bump_on=rng.randrange(2),
                        bump_window=rng.randint(2, 6), bump_count=1, aid=2788940, carr_word=rng.randrange(1 << 32),
                        code_word=214748365 if rng.random() < 0.5 else 107374182)
        case.profiles = [[(rng.randrange(1 << 16), rng.randint(14, 40)) for _ in range(7)] for _ in range(4)]

    def prompt(index):
        amplitude = rng.randint(1 << 14, 1 << 22)
        noise = amplitude // 8
        if index < 30:
            return (rng.choice([1, -1]) * amplitude + rng.randint(-noise, noise), rng.randint(-noise, noise))
        return (rng.randint(-noise, noise), rng.choice([1, -1]) * amplitude)

    return chain(rng, 50, prompt, setup)


def cordic_lines(rng):
    limit = (1 << 28) - 1
    values = [0, 1, -1, 2, -2, limit, -limit, 1 << 27, -(1 << 27), (1 << 27) + 1, 12345, -12345]
    points = [(x, y) for x in values for y in values]
    for _ in range(300):
        points.append((rng.randint(-limit, limit), rng.randint(-limit, limit)))
        scale = rng.randint(0, 28)
        points.append((rng.randint(-(1 << scale), 1 << scale), rng.randint(-(1 << scale), 1 << scale)))
    lines = []
    for x, y in points:
        v = arith.cordic(x, y)
        lines.append("R " + " ".join(format(value & ((1 << width) - 1), "x") for value, width in
                                     ((x, 29), (y, 29), (v.theta2, 16), (v.theta4, 16), (v.magnitude, 32),
                                      (v.xn, 30), (v.yn, 30))))
    return lines


def divider_lines(rng):
    top = (1 << 34) - 1
    pairs = [(0, 0), (0, 1), (1, 1), (top, top), (top - 1, top), (1, top), (0, top), (5, 7), (3, 3)]
    for _ in range(200):
        den = rng.randint(1, 1 << rng.randint(1, 34)) & top or 1
        pairs.append((rng.randint(0, den), den))
    lines = []
    for numerator, denominator in pairs:
        negative = rng.randrange(2)
        quotient = 0 if denominator == 0 else arith.divide(numerator, denominator)
        if negative:
            quotient = -quotient
        lines.append(f"D {negative:x} {numerator:x} {denominator:x} {quotient & 0x1FFFF:x}")
    return lines


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--mode", choices=["random", "edges", "chains"], required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=300)
    parser.add_argument("--out", required=True)
    options = parser.parse_args()
    rng = random.Random(options.seed)

    lines = []
    if options.mode == "random":
        lines += [random_case(rng).line() for _ in range(options.count)]
    elif options.mode == "edges":
        lines += cordic_lines(rng) + divider_lines(rng)
        for _ in range(10):
            lines += [case.line() for case in divider_edge_cases(rng)]
        lines += [saturation_case(rng).line() for _ in range(40)]
        lines += [threshold_case(rng).line() for _ in range(60)]
    else:
        for _ in range(6):
            lines += [case.line() for case in lock_chains(rng)]

    with open(options.out, "w") as handle:
        handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
