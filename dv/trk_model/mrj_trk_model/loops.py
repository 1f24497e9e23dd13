"""Discriminators, carrier and code loop filters, lock detectors, loop state and bump jumping."""

from . import arith

PULL_IN = 0
TRACK = 1
STEP_NONE = 0
STEP_PLUS = 1
STEP_MINUS = -1
STEP_CODES = {STEP_NONE: 0, STEP_PLUS: 1, STEP_MINUS: 2}

# Coefficient order inside a profile
KP0, KP1, KP2, KF1, KF2, KC0, KC1 = range(7)
VE, E, P, L, VL = range(5)


class LockConfig:
    def __init__(self, pl_shift=0, cn0_log2=0, loss_count=0, lock=0, loss=0, cn0_thresh=0):
        self.pl_shift = pl_shift
        self.cn0_log2 = cn0_log2
        self.loss_count = loss_count
        self.lock = lock
        self.loss = loss
        self.cn0_thresh = cn0_thresh


class Update:
    __slots__ = ("channel", "tag", "target", "carr_word", "code_word", "step", "loop_state", "cn0",
                 "cut_sample")

    def __init__(self, channel, tag, target, carr_word, code_word, step, loop_state, cn0, cut_sample):
        self.channel = channel
        self.tag = tag
        self.target = target
        self.carr_word = carr_word
        self.code_word = code_word
        self.step = step
        self.loop_state = loop_state
        self.cn0 = cn0
        self.cut_sample = cut_sample

    def line(self):
        return (f"UPDATE {self.channel} {self.tag} {self.target} 0x{self.carr_word:08X} "
                f"0x{self.code_word:09X} {STEP_CODES[self.step]} {self.loop_state} {self.cn0}")


def wrap_angle(value, width):
    return ((value + (1 << (width - 1))) % (1 << width)) - (1 << (width - 1))


class ChannelLoops:
    def __init__(self, channel, tag, cfg, profiles, lock_cfg):
        self.channel = channel
        self.tag = tag
        self.cfg = cfg
        self.profiles = profiles
        self.lock_cfg = lock_cfg
        self.carr_word = cfg.carr_word
        self.code_word = cfg.code_word
        self.bump_on = bool(cfg.boc) and cfg.bump_count > 0

        self.f1 = 0
        self.f2 = 0
        self.c2 = 0
        self.state = PULL_IN
        self.loss = 0
        self.pl = 0
        self.cn0 = 0
        self.cn0_valid = False
        self.sa = self.sq = self.sw = 0
        self.cn0_count = 0
        self.cn0_epochs = None
        self.previous = None
        self.count_early = self.count_late = self.count_window = 0
        self.trace = []

    def take(self, interval):
        """Process one interval; returns (update, events)."""
        events = []
        cfg = self.cfg
        n = interval.epochs
        profile = self.profiles[cfg.pull_in if self.state == PULL_IN else cfg.track]
        sums = interval.sums

        prompt = arith.cordic(*sums[P])
        early = arith.cordic(*sums[E])
        late = arith.cordic(*sums[L])

        # Discriminators
        phase_error = prompt.theta4 if interval.four_quadrant else prompt.theta2
        first_epoch = (interval.last_epoch - n + 1) & 0xFFFF_FFFF
        freq_error = 0
        previous = self.previous
        if previous is not None and previous[0] == (first_epoch - 1) & 0xFFFF_FFFF and previous[1] == n:
            difference = prompt.theta4 - previous[2]
            if interval.four_quadrant and previous[3]:
                freq_error = wrap_angle(difference, 16)
            else:
                freq_error = wrap_angle(difference, 15)
        self.previous = (interval.last_epoch, n, prompt.theta4, interval.four_quadrant)
        code_error = arith.signed_ratio(early.magnitude, late.magnitude)
        lock = arith.lock_value(prompt)

        # Carrier loop
        self.f2 = arith.sat(self.f2 + n * arith.mulk(phase_error, profile[KP2])
                            + arith.mulk(freq_error, profile[KF2]))
        self.f1 = arith.sat(self.f1 + n * self.f2 + n * arith.mulk(phase_error, profile[KP1])
                            + arith.mulk(freq_error, profile[KF1]))
        delta = arith.rshr(self.f1 + arith.mulk(phase_error, profile[KP0]), 32)
        self.carr_word = (cfg.carr_word + delta) & arith.M32

        # Code loop
        w0 = cfg.code_word
        self.c2 = arith.sat(self.c2 + n * arith.mulk(code_error, profile[KC1]))
        aid = arith.rshr(delta * cfg.aid, 32)
        word = w0 + aid + arith.rshr(self.c2 + arith.mulk(code_error, profile[KC0]), 32)
        self.code_word = max(w0 - (w0 >> 10), min(w0 + (w0 >> 10), word))

        # Lock detectors
        lock_cfg = self.lock_cfg
        self.pl += arith.rshr(lock - self.pl, lock_cfg.pl_shift)
        if lock_cfg.cn0_log2:
            total = 1 << lock_cfg.cn0_log2
            if self.cn0_count and n != self.cn0_epochs:
                self.sa = self.sq = self.sw = 0
                self.cn0_count = 0
            i_sum, q_sum = sums[P]
            self.sa += abs(i_sum)
            self.sq += q_sum if i_sum >= 0 else -q_sum
            self.sw += i_sum * i_sum + q_sum * q_sum
            self.cn0_epochs = n
            self.cn0_count += 1
            if self.cn0_count == total:
                narrow = self.sa * self.sa + self.sq * self.sq
                self.cn0 = arith.cn0_estimate(narrow - self.sw, total * self.sw - narrow, n, cfg.epoch_ms)
                self.cn0_valid = True
                self.sa = self.sq = self.sw = 0
                self.cn0_count = 0

        # Bump jumping, counted in TRACK before the state changes
        step = STEP_NONE
        if self.bump_on and self.state == TRACK:
            prompt_magnitude = prompt.magnitude
            if arith.cordic(*sums[VE]).magnitude > prompt_magnitude:
                self.count_early += 1
            if arith.cordic(*sums[VL]).magnitude > prompt_magnitude:
                self.count_late += 1
            self.count_window += 1
            if self.count_window >= cfg.bump_window:
                if self.count_early >= cfg.bump_count and self.count_early > self.count_late:
                    step = STEP_PLUS
                elif self.count_late >= cfg.bump_count and self.count_late > self.count_early:
                    step = STEP_MINUS
                self.count_early = self.count_late = self.count_window = 0

        # Loop state
        if self.state == PULL_IN:
            if self.pl >= lock_cfg.lock:
                self.state = TRACK
                self.loss = 0
                self.count_early = self.count_late = self.count_window = 0
                events.append("PHASE_LOCK")
        else:
            weak = self.pl < lock_cfg.loss or (self.cn0_valid and self.cn0 < lock_cfg.cn0_thresh)
            self.loss = min(255, self.loss + 1) if weak else 0
            if lock_cfg.loss_count and self.loss >= lock_cfg.loss_count:
                self.state = PULL_IN
                self.loss = 0
                events.append("LOSS_OF_LOCK")

        self.trace.append((interval.last_epoch, phase_error, freq_error, code_error, self.pl, self.cn0))
        update = Update(self.channel, self.tag, (interval.last_epoch + 2) & 0xFFFF_FFFF, self.carr_word,
                        self.code_word, step, self.state, self.cn0, interval.cut_sample)
        return update, events
