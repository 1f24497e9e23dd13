#!/usr/bin/env python3
"""Correlator lane vectors, with every sum computed sample by sample as the specification defines it."""

import argparse
import os
import random

MASK32 = (1 << 32) - 1
MASK64 = (1 << 64) - 1
CORR_W = 22
CODE_MAX = 2048
RATES = {20: 20.46e6, 4: 4.092e6, 2: 2.046e6}

# Sector table of the acquisition engine's carrier wipe-off: (cos, sin)
SECTORS = [(2, 1), (1, 2), (-1, 2), (-2, 1), (-2, -1), (-1, -2), (1, -2), (2, -1)]
STEP_CODE = {0: 0, 1: 1, -1: 2}


def level(bits):
    return (3 if bits & 1 else 1) * (-1 if bits & 2 else 1)


def wrap(value, width=CORR_W):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def signed32(value):
    return wrap(value, 32)


class Channel:
    wraps = 0

    def __init__(self, number, code, boc, near, far):
        self.number = number
        self.code = code
        self.length = len(code)
        self.boc = boc
        self.near = near
        self.far = far
        self.tag = 0
        self.phase = 0          # Phi, 64 bits
        self.position = 0       # X, units of 2^-32 chip
        self.carr_word = 0
        self.code_word = 0
        self.epoch = 0
        self.sums = [[0, 0] for _ in range(5)]

    def state(self):
        return (self.phase >> 32, self.phase & MASK32, self.carr_word,
                self.position >> 32, self.position & MASK32, self.code_word, self.epoch)

    def cut(self, update, records):
        if self.epoch != 0:
            records.append((self.number, self.tag, self.epoch, [list(pair) for pair in self.sums]))
        self.sums = [[0, 0] for _ in range(5)]
        self.epoch = (self.epoch + 1) & MASK32
        sigma = 0
        if update is not None:
            self.carr_word, self.code_word, sigma = update
        self.position += -(self.length << 32) + sigma * (1 << 31)

    def sample(self, value):
        cos, sin = SECTORS[(self.phase & MASK32) >> 29]
        i, q = level(value & 3), level(value >> 2)
        mix_i = i * cos + q * sin
        mix_q = q * cos - i * sin
        for tap, offset in enumerate((self.far, self.near, 0, -self.near, -self.far)):
            phase = self.position + offset * (1 << 28)
            replica = 1 - 2 * self.code[(phase >> 32) % self.length]
            if self.boc and (phase & MASK32) >> 31:
                replica = -replica
            for component, value in enumerate((mix_i * replica, mix_q * replica)):
                total = self.sums[tap][component] + value
                self.sums[tap][component] = wrap(total)
                Channel.wraps += self.sums[tap][component] != total
        self.phase = (self.phase + signed32(self.carr_word)) & MASK64
        self.position += self.code_word

    def visit(self, samples, update):
        """One visit; the cut is made before the first sample of the new epoch."""
        records = []
        cuts = 0
        for value in samples:
            if self.position >= self.length << 32:
                self.cut(update, records)
                update = None
                cuts += 1
            self.sample(value)
        return records, cuts


def word_limit(lanes, code_word):
    return lanes * (code_word + (code_word >> 10)) <= 5 << 31


def random_code_word(rng, lanes):
    while True:
        limit = (5 << 31) // lanes
        word = rng.choice([rng.randrange(1, limit), limit - rng.randrange(0, 1 << 20),
                           rng.randrange(1, 1 << 30)])
        if word_limit(lanes, word):
            return word


def doppler_words(lanes, chip_rate, sign):
    fs = RATES[lanes]
    doppler = sign * 42e3
    carr = int(round(doppler * (1 << 32) / fs)) & MASK32
    code = int(round(chip_rate * (1 + doppler / 1575.42e6) / fs * (1 << 32)))
    return carr, code


def update_for(rng, channel, lanes, mode):
    if rng.random() < 0.25:
        return None
    word = channel.code_word
    span = max(1, word >> 10)
    code = min(max(1, word + rng.randrange(-span, span + 1)), (1 << 33) - 1)
    while not word_limit(lanes, code):
        code -= span
    if mode == "doppler":
        carr = (channel.carr_word + rng.randrange(-2000, 2001)) & MASK32
    else:
        carr = rng.randrange(1 << 32)
    return carr, code, rng.choice((0, 0, 1, -1))


def format_fields(values, widths):
    return " ".join(f"{value & ((1 << width) - 1):0{(width + 3) // 4}x}" for value, width in zip(values, widths))


def sums_fields(sums):
    return format_fields([value for pair in sums for value in pair], [CORR_W] * 10)


class Writer:
    def __init__(self, out, build_lanes, lanes, reset_rate):
        self.build_lanes = build_lanes
        self.reset_rate = reset_rate
        self.resets = 0
        self.lanes = lanes
        self.visits = open(os.path.join(out, "visits.txt"), "w")
        self.ends = open(os.path.join(out, "ends.txt"), "w")
        self.records = open(os.path.join(out, "records.txt"), "w")
        self.count = 0
        self.record_count = 0
        self.cuts = 0

    def visit(self, rng, channel, first_sample, update, mode):
        lanes = self.lanes
        block = 33 * lanes
        samples = [rng.randrange(16) for _ in range(block)]
        first_word, skip = divmod(first_sample, lanes)
        fetched = [list(pair) for pair in channel.sums]
        state = channel.state()
        records, cuts = channel.visit(samples[first_sample:], update)
        self.cuts += cuts
        upd = update if update is not None else (0, 0, 0)
        gap = rng.choice((0, 0, 0, 1, 3)) if mode != "tight" else 0
        # A reset in the middle of a visit without a cut, whose results are then dropped
        reset = 0
        if self.reset_rate and cuts == 0 and 33 - first_word >= 8 and rng.random() < self.reset_rate:
            reset = 1
            self.resets += 1
        # The window's history in front of a pending cut with a step back is two chips,
        # as the lanes leave it after any advance; elsewhere either
        pending = state[3] >= channel.length and update is not None and update[2] == -1
        history = 1 if pending else rng.randrange(2)
        self.visits.write(
            format_fields([channel.number, channel.tag, lanes, skip, 33 - first_word, channel.length,
                           channel.boc, channel.near, channel.far, gap, history, cuts, reset],
                          [8, 2, 8, 8, 8, 16, 1, 8, 8, 8, 1, 1, 1])
            + " " + format_fields(state, [32, 32, 32, 16, 32, 36, 32])
            + " " + format_fields([update is not None, upd[0], upd[1], STEP_CODE[upd[2]]], [1, 32, 36, 2])
            + "\n" + sums_fields(fetched) + "\n")
        digits = (self.build_lanes * 4 + 3) // 4
        for word in range(first_word, 33):
            value = 0
            for lane in range(lanes):
                value |= samples[word * lanes + lane] << (4 * lane)
            self.visits.write(f"{value:0{digits}x}\n")
        self.ends.write(format_fields(channel.state(), [32, 32, 32, 16, 32, 36, 32])
                        + " " + sums_fields(channel.sums) + "\n")
        for number, tag, epoch, sums in records:
            self.records.write(format_fields([number, tag, epoch], [8, 2, 32]) + " " + sums_fields(sums) + "\n")
            self.record_count += 1
        self.count += 1

    def close(self):
        for handle in (self.visits, self.ends, self.records):
            handle.close()


def new_channel(rng, number, mode, lanes):
    length = rng.choice((128, 129, 511, 1023, 2046, rng.randrange(128, CODE_MAX + 1)))
    code = [rng.randrange(2) for _ in range(length)]
    near = rng.randrange(1, 9)
    far = rng.randrange(near, 17)
    boc = {"boc": 1, "random": rng.randrange(2)}.get(mode, 0)
    channel = Channel(number, code, boc, near, far)
    if mode == "doppler":
        chip_rate = rng.choice((1.023e6, 2.046e6)) if lanes == 20 else 1.023e6
        channel.carr_word, channel.code_word = doppler_words(lanes, chip_rate, rng.choice((1, -1)))
    else:
        channel.carr_word = rng.randrange(1 << 32)
        channel.code_word = random_code_word(rng, lanes)
    return channel


def start(rng, channel, mode):
    """Start values, or a fetched state with random sums and epoch."""
    channel.tag = (channel.tag + 1) & 3
    channel.phase = 0
    channel.epoch = 0
    channel.sums = [[0, 0] for _ in range(5)]
    channel.position = (rng.randrange(channel.length) << 32) | rng.randrange(1 << 32)
    if mode == "wrap" or rng.random() < 0.5:
        channel.phase = rng.randrange(1 << 64)
        channel.epoch = rng.randrange(1 << 32) if rng.random() < 0.8 else 0
        edge = (1 << (CORR_W - 1))
        for pair in channel.sums:
            for component in range(2):
                if mode == "wrap":
                    pair[component] = wrap(rng.choice((edge, -edge)) + rng.randrange(-300, 300))
                else:
                    pair[component] = wrap(rng.randrange(1 << CORR_W))


def place_cut(rng, channel, sample):
    """Put the first sample of the next epoch at the visit's sample index given."""
    word = channel.code_word
    channel.position = (channel.length << 32) - sample * word + rng.randrange(word)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--build-lanes", type=int, default=20)
    parser.add_argument("--lanes", type=int, default=20)
    parser.add_argument("--mode", default="random",
                        choices=["random", "cuts", "boc", "doppler", "wrap", "tight"])
    parser.add_argument("--channels", type=int, default=4)
    parser.add_argument("--visits", type=int, default=200)
    parser.add_argument("--reset-rate", type=float, default=0.0,
                        help="share of the visits without a cut that are reset half way")
    options = parser.parse_args()
    if options.lanes > options.build_lanes or options.lanes not in RATES:
        parser.error("lanes must be 20, 4 or 2 and at most the build's lanes")

    rng = random.Random(options.seed)
    os.makedirs(options.out, exist_ok=True)
    lanes = options.lanes
    block = 33 * lanes
    writer = Writer(options.out, options.build_lanes, lanes, options.reset_rate)
    channels = [new_channel(rng, number, options.mode, lanes) for number in range(options.channels)]

    # Directed cuts: every lane position of the first, a middle and the last clock
    if options.mode in ("cuts", "boc", "tight"):
        for where in ("first", "middle", "last"):
            for lane in range(lanes):
                channel = channels[rng.randrange(len(channels))]
                start(rng, channel, options.mode)
                word = {"first": 0, "middle": rng.randrange(1, 32), "last": 32}[where]
                place_cut(rng, channel, word * lanes + lane)
                writer.visit(rng, channel, 0, update_for(rng, channel, lanes, options.mode), options.mode)
        # Cuts at a clock's first lane with half-chip steps, the far taps a whole chip out
        for sigma in (-1, 1, -1, 1, -1, 1, -1, 1):
            for word in (0, rng.randrange(1, 33)):
                channel = channels[rng.randrange(len(channels))]
                start(rng, channel, options.mode)
                channel.far = 16
                place_cut(rng, channel, word * lanes)
                update = update_for(rng, channel, lanes, options.mode)
                if update is None:
                    update = (channel.carr_word, channel.code_word, 0)
                writer.visit(rng, channel, 0, update[:2] + (sigma,), options.mode)
        # Starts part way into a block, with the cut in the start word
        for _ in range(2 * lanes):
            channel = channels[rng.randrange(len(channels))]
            start(rng, channel, options.mode)
            first_sample = rng.randrange(block)
            if rng.random() < 0.5:
                channel.position = (channel.length << 32) - rng.randrange(1, lanes) * channel.code_word
            writer.visit(rng, channel, first_sample, update_for(rng, channel, lanes, options.mode), options.mode)

    # Channels visited in turn over many blocks, restarted now and then
    for channel in channels:
        start(rng, channel, options.mode)
    fresh = {channel.number: True for channel in channels}
    for _ in range(options.visits):
        channel = channels[rng.randrange(len(channels))]
        if rng.random() < 0.03:
            start(rng, channel, options.mode)
            fresh[channel.number] = True
        first_sample = rng.randrange(block) if fresh[channel.number] and rng.random() < 0.5 else 0
        fresh[channel.number] = False
        if rng.random() < 0.15:
            place_cut(rng, channel, rng.randrange(first_sample, block))
        writer.visit(rng, channel, first_sample, update_for(rng, channel, lanes, options.mode), options.mode)

    writer.close()
    with open(os.path.join(options.out, "codes.hex"), "w") as handle:
        for number in range(options.channels):
            code = channels[number].code
            for chip in range(CODE_MAX):
                handle.write(f"{code[chip] if chip < len(code) else 0}\n")
    with open(os.path.join(options.out, "counts.txt"), "w") as handle:
        handle.write(f"{writer.count:x} {writer.record_count:x} {writer.cuts:x} {writer.resets:x} "
                     f"{options.channels:x}\n")
    print(f"{writer.count} visits, {writer.record_count} records, {writer.cuts} cuts, {Channel.wraps} sum wraps, "
          f"{writer.resets} resets")


if __name__ == "__main__":
    main()
