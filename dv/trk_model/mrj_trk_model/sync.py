"""Record intake: bit and secondary-code sync, wipe-off, coherent intervals and data words."""

import numpy as np

HIST_MAX = 255
WINDOW_MAX = 32
WORD_BITS = 32
PROMPT = 2


class Interval:
    __slots__ = ("channel", "tag", "last_epoch", "epochs", "four_quadrant", "sums", "cut_sample")

    def __init__(self, channel, tag, last_epoch, epochs, four_quadrant, sums, cut_sample):
        self.channel = channel
        self.tag = tag
        self.last_epoch = last_epoch
        self.epochs = epochs
        self.four_quadrant = four_quadrant
        self.sums = sums
        self.cut_sample = cut_sample

    def line(self):
        values = " ".join(f"{i} {q}" for i, q in self.sums)
        return (f"INTERVAL {self.channel} {self.tag} {self.last_epoch} {self.epochs} "
                f"{int(self.four_quadrant)} {values}")


class DataWord:
    __slots__ = ("channel", "tag", "epoch", "bits", "cut_sample", "uncertain")

    def __init__(self, channel, tag, epoch, bits, cut_sample):
        self.channel = channel
        self.tag = tag
        self.epoch = epoch
        self.bits = bits
        self.cut_sample = cut_sample
        self.uncertain = False

    def line(self):
        return f"DATA {self.channel} {self.tag} {self.epoch} 0x{self.bits:08X}"


def match_secondary(window, code, errors):
    """Best phase and polarity of the sign window against the code, or None when not unique."""
    size = code.size
    width = len(window)
    index = (np.arange(size)[:, None] + np.arange(width)[None, :]) % size
    mismatches = np.sum(code[index] != np.asarray(window, dtype=np.uint8)[None, :], axis=1)
    candidates = np.concatenate([mismatches, width - mismatches])
    best = int(np.argmin(candidates))
    others = np.delete(candidates, best)
    if candidates[best] <= errors and np.all(others > errors + 2):
        return best % size, -1 if best >= size else 1
    return None


class ChannelSync:
    def __init__(self, channel, tag, cfg, secondary):
        self.channel = channel
        self.tag = tag
        self.pilot = bool(cfg.pilot)
        self.sec_len = cfg.sec_len
        self.secondary = secondary
        self.sec_errors = cfg.sec_errors
        self.bit_len = cfg.bit_len
        self.coh = cfg.coh
        self.bit_count = cfg.bit_count
        self.bit_margin = cfg.bit_margin

        if self.sec_len > 0:
            self.period = self.sec_len
            self.mode = "secondary"
        elif not self.pilot and self.bit_len > 1:
            self.period = self.bit_len
            self.mode = "bit"
        elif not self.pilot:
            self.period = 1
            self.mode = "direct"
        else:
            self.period = self.coh
            self.mode = "direct"

        self.aligned = False
        self.pos0 = 0
        self.epoch0 = 0
        self.polarity = 1
        self.previous_epoch = None
        self.previous_sign = 0
        self.histogram = [0] * self.bit_len
        self.histogram_on = self.mode == "bit"
        self.bit_start = None
        self.window = []
        self.window_new = 0
        self.pending = None
        self.open_sums = None
        self.open_epochs = 0
        self.bit_sum = 0
        self.bit_records = 0
        self.word = 0
        self.word_bits = 0
        self.bit_sync = False
        self.sec_sync = False

    def _discard(self):
        self.open_sums = None
        self.open_epochs = 0
        self.bit_sum = 0
        self.bit_records = 0
        self.window = []
        self.window_new = 0

    def take(self, record):
        """Process one record; returns (intervals, data words, events)."""
        intervals, words, events = [], [], []
        epoch = record.epoch
        if self.previous_epoch is not None and epoch != (self.previous_epoch + 1) & 0xFFFF_FFFF:
            self._discard()

        # Sync found at the previous record takes effect here
        if self.pending is not None:
            kind, values = self.pending
            self.pending = None
            if kind == "bit":
                self.aligned = True
                self.pos0 = (epoch - values) % self.bit_len
                self.epoch0 = epoch
                self.bit_sync = True
                events.append("BIT_SYNC")
            elif values is not None:
                phase, polarity = values[0], values[1]
                self.aligned = True
                self.pos0 = (phase + epoch - values[2]) % self.sec_len
                self.epoch0 = epoch
                self.polarity = polarity
                self.sec_sync = True
                self.window = []
                events.append("SEC_SYNC")
        if self.mode == "direct" and not self.aligned:
            self.aligned = True
            self.pos0 = 0
            self.epoch0 = epoch

        sums = list(record.sums)
        sign = 1 if sums[PROMPT][0] < 0 else 0
        pos = (self.pos0 + ((epoch - self.epoch0) & 0xFFFF_FFFF)) % self.period if self.aligned else None

        if self.aligned and self.sec_len > 0:
            factor = self.polarity * (1 - 2 * int(self.secondary[pos]))
            sums = [(factor * i, factor * q) for i, q in sums]

        if not self.aligned:
            intervals.append(Interval(self.channel, self.tag, epoch, 1, False, sums, record.cut_sample))
        else:
            if self.open_sums is None:
                self.open_sums = [(0, 0)] * 5
                self.open_epochs = 0
            self.open_sums = [(a + i, b + q) for (a, b), (i, q) in zip(self.open_sums, sums)]
            self.open_epochs += 1
            if (pos + 1) % self.coh == 0 or pos == self.period - 1:
                four_quadrant = self.pilot
                intervals.append(Interval(self.channel, self.tag, epoch, self.open_epochs, four_quadrant,
                                          self.open_sums, record.cut_sample))
                self.open_sums = None
                self.open_epochs = 0

            if not self.pilot:
                if pos == 0:
                    self.bit_sum = 0
                    self.bit_records = 0
                self.bit_sum += sums[PROMPT][0]
                self.bit_records += 1
                if pos == self.period - 1:
                    if self.bit_records == self.period:
                        self.word |= (1 if self.bit_sum < 0 else 0) << self.word_bits
                        self.word_bits += 1
                        if self.word_bits == WORD_BITS:
                            words.append(DataWord(self.channel, self.tag, epoch, self.word, record.cut_sample))
                            self.word = 0
                            self.word_bits = 0
                    self.bit_sum = 0
                    self.bit_records = 0

        # Bit sync histogram
        if self.histogram_on:
            if self.previous_epoch is not None and epoch == (self.previous_epoch + 1) & 0xFFFF_FFFF \
                    and sign != self.previous_sign:
                index = epoch % self.bit_len
                self.histogram[index] = min(HIST_MAX, self.histogram[index] + 1)
                best = max(range(self.bit_len), key=lambda b: (self.histogram[b], -b))
                runner_up = max([h for b, h in enumerate(self.histogram) if b != best], default=0)
                if self.histogram[best] >= self.bit_count and self.histogram[best] - runner_up >= self.bit_margin:
                    self.pending = ("bit", best)
                    self.histogram_on = False

        # Secondary-code window and search
        if self.sec_len > 0 and not self.aligned:
            width = min(WINDOW_MAX, self.sec_len)
            self.window = (self.window + [sign])[-width:]
            self.window_new += 1
            if self.window_new == width:
                self.window_new = 0
                found = match_secondary(self.window, self.secondary, self.sec_errors)
                oldest = epoch - width + 1
                self.pending = ("secondary", None if found is None else (found[0], found[1], oldest))

        self.previous_epoch = epoch
        self.previous_sign = sign
        return intervals, words, events
