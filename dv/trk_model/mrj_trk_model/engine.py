"""Time base, register operations, channel runs, TIC measurements and the merged outputs."""

import bisect
import math
from dataclasses import dataclass

import numpy as np

from . import arith, config, corr, loops, sources, sync
from .config import ChannelConfig

ID_VALUE = 0x4D52_4A54
CYCLES_PER_SAMPLE = {0: 4, 1: 20, 2: 40}
LANES = {0: 20, 1: 4, 2: 2}
MEMCODE_SLOTS = 16
MEMCODE_WORDS = 128
SECCODE_SLOTS = 8
SECCODE_WORDS = 64
SEEK_OVERHEAD = 64
IN_FLIGHT_CYCLES = 20000
SEEK_GAP_SLACK = 8
DATA_FIFO_DEPTH = 32

STATUS_OFFSETS = {0x00, 0x04, 0x08, 0x0C, 0x10} | set(range(0x20, 0x44, 4))

STOPPED, ARMED, RUNNING, STOPPING = range(4)

ERR_NONE, ERR_FIELD, ERR_BUSY, ERR_CONFIG, ERR_SLOT_USED, ERR_TABLE_BUSY, ERR_TABLE_INVALID, \
    ERR_UNMAPPED, ERR_READ_ONLY, ERR_DATA_EMPTY = range(10)

# Global register offsets
REG = {
    "ID": 0x00, "BUILD": 0x04, "CTRL": 0x08, "CH_CMD": 0x0C, "STATUS": 0x10, "IRQ_STATUS": 0x14,
    "IRQ_ENABLE": 0x18, "ERR_CODE": 0x1C, "RATE": 0x20, "SAMPLE_COUNT": 0x24, "BLOCK_COUNT": 0x28,
    "TIC_PERIOD": 0x2C, "TIC_COUNT": 0x30, "TIC_SAMPLE": 0x34, "EVENT_MASK": 0x38,
    "CH_EVENT_SUM0": 0x3C, "CH_EVENT_SUM1": 0x40, "CH_ACTIVE0": 0x44, "CH_ACTIVE1": 0x48,
    "DATA_OVERFLOW": 0x4C, "VISIT_MAX": 0x50, "UPDATE_MAX": 0x54, "LOCK_CFG": 0x58,
    "LOCK_THRESH": 0x5C, "CN0_THRESH": 0x60, "TABLE_BUILD": 0x70, "TABLE0": 0x74, "TABLE1": 0x78,
    "DATA_INFO": 0x80, "DATA_EPOCH": 0x84, "DATA_WORD": 0x88,
}
PROFILE_BASE = 0x100
CONFIG_BASE = 0x2000
STATUS_BASE = 0x4000
MEMCODE_BASE = 0x8000
SECCODE_BASE = 0xA000
RESIDUE_BASE = 0xC000
CHANNEL_STRIDE = 128

RW_MASKS = {
    REG["IRQ_ENABLE"]: 0xFF, REG["RATE"]: 0x3, REG["TIC_PERIOD"]: 0xFF_FFFF, REG["EVENT_MASK"]: 0xFF,
    REG["LOCK_CFG"]: 0xFFFF, REG["LOCK_THRESH"]: 0xFFFF_FFFF, REG["CN0_THRESH"]: 0x3FF,
}
BUSY_REGS = {REG["RATE"], REG["LOCK_CFG"], REG["LOCK_THRESH"], REG["CN0_THRESH"]}
COMMAND_REGS = {REG["CTRL"], REG["CH_CMD"], REG["TABLE_BUILD"]}


class ModelAmbiguity(Exception):
    """The stimulus makes an outcome depend on cycle timing that the model does not know."""


@dataclass
class Op:
    """Register access that completes after strobe time - 1 and before strobe time.

    idle, when given, asks the testbench for exactly that many idle cycles after the access before
    it. The model's outcomes do not depend on it.
    """
    time: int
    kind: str
    addr: int
    data: int = 0
    strobe: int = 0xF
    idle: int = None


def samples_per_block(rate):
    return LANES[rate] * 33


def merge_strobe(old, new, strobe):
    """Written word under the byte strobes, None where an unwritten RAM word keeps unknown bytes."""
    if old is None:
        return new if strobe == 0xF else None
    mask = 0
    for byte in range(4):
        if (strobe >> byte) & 1:
            mask |= 0xFF << (8 * byte)
    return (old & ~mask) | (new & mask)


class Run:
    def __init__(self, channel, tag, cfg):
        self.channel = channel
        self.tag = tag
        self.cfg = cfg
        self.start = None
        self.end = None
        self.stop_boundary = None
        self.chips = None
        self.secondary = None
        self.close_restart = False
        self.restart_time = None
        self.start_time = None


class Measurement:
    __slots__ = ("tic_index", "valid", "loop_state", "cn0", "epoch", "chip", "frac", "carr_cycles",
                 "carr_phase", "carr_word", "code_word")

    def __init__(self, **values):
        for name in self.__slots__:
            setattr(self, name, values.get(name))

    def copy(self):
        return Measurement(**{name: getattr(self, name) for name in self.__slots__})

    def line(self, tic, channel):
        def show(value, digits=None):
            if value is None:
                return "x"
            return f"0x{value:0{digits}X}" if digits else str(value)
        return (f"MEAS {tic} {channel} {self.valid} {show(self.tic_index)} {show(self.loop_state)} "
                f"{show(self.cn0)} {show(self.epoch)} {show(self.chip)} {show(self.frac, 8)} "
                f"{show(self.carr_cycles, 8)} {show(self.carr_phase, 8)} {show(self.carr_word, 8)} "
                f"{show(self.code_word, 9)}")


class Result:
    def __init__(self):
        self.responses = []
        self.records = []
        self.intervals = []
        self.updates = []
        self.data_words = []
        self.events = []
        self.tics = []
        self.runs = []
        self.blocks = 0
        self.uncertain = set()

    def channel_records(self, channel):
        return [r for r in self.records if r.channel == channel]

    def channel_words(self, channel):
        return [w for w in self.data_words if w.channel == channel]

    def channel_events(self, channel):
        return [e for e in self.events if e[0] == channel]


class Engine:
    def __init__(self, channels=64, lanes=20):
        self.channels = channels
        self.lanes = lanes
        self.regs = {offset: 0 for offset in RW_MASKS}
        self.profiles = [[(0, 0)] * 7 for _ in range(4)]
        self.config_words = [dict() for _ in range(channels)]
        self.memcode = [[None] * MEMCODE_WORDS for _ in range(MEMCODE_SLOTS)]
        self.seccode = [[None] * SECCODE_WORDS for _ in range(SECCODE_SLOTS)]
        self.tables = [{"prime": 0, "valid": False, "ready": 0} for _ in range(2)]
        self.state = [STOPPED] * channels
        self.tags = [0] * channels
        self.runs = [None] * channels
        self.err_code = 0
        self.seek_free = 0
        self.tic_count = 0
        self.block_count = 0

    def reset(self):
        """Reset: control state returns to its reset values, the RAM windows keep their words."""
        kept = (self.config_words, self.memcode, self.seccode)
        self.__init__(self.channels, self.lanes)
        self.config_words, self.memcode, self.seccode = kept

    # Register accesses

    def _active(self):
        return any(state != STOPPED for state in self.state)

    def _active_configs(self):
        return [self.runs[c].cfg for c in range(self.channels) if self.state[c] != STOPPED]

    def _rate(self):
        return self.regs[REG["RATE"]]

    def _refuse(self, code):
        self.err_code = code
        return code

    def write(self, op):
        addr = op.addr & 0xFFFC
        data = op.data & 0xFFFF_FFFF
        if addr in COMMAND_REGS:
            if op.strobe != 0xF:
                return self._refuse(ERR_FIELD)
            if addr == REG["CTRL"]:
                if data != 1:
                    return self._refuse(ERR_FIELD)
                return ERR_NONE
            if addr == REG["CH_CMD"]:
                return self._command(op, data)
            return self._table_build(op, data)
        if addr in RW_MASKS:
            if addr in BUSY_REGS and self._active():
                return self._refuse(ERR_BUSY)
            value = merge_strobe(self.regs[addr], data, op.strobe) & RW_MASKS[addr]
            if addr == REG["RATE"] and (value == 3 or LANES[value] > self.lanes):
                return self._refuse(ERR_FIELD)
            if addr == REG["LOCK_CFG"] and ((value >> 4) & 0xF) > 8:
                return self._refuse(ERR_FIELD)
            self.regs[addr] = value
            return ERR_NONE
        if addr in (REG["VISIT_MAX"], REG["UPDATE_MAX"]):
            return ERR_NONE
        if addr == REG["IRQ_STATUS"]:
            return ERR_NONE
        if PROFILE_BASE <= addr < PROFILE_BASE + 128:
            profile, index = divmod(addr - PROFILE_BASE, 32)
            index //= 4
            if index > 6:
                return self._refuse(ERR_UNMAPPED)
            if self._active():
                return self._refuse(ERR_BUSY)
            mantissa, shift = self.profiles[profile][index]
            value = merge_strobe(shift << 16 | mantissa, data, op.strobe) & 0x3F_FFFF
            self.profiles[profile][index] = (value & 0xFFFF, value >> 16)
            return ERR_NONE
        if CONFIG_BASE <= addr < STATUS_BASE:
            channel, offset = divmod(addr - CONFIG_BASE, CHANNEL_STRIDE)
            if channel >= self.channels or offset not in config.CHANNEL_FIELDS:
                return self._refuse(ERR_UNMAPPED)
            if self.state[channel] != STOPPED:
                return self._refuse(ERR_BUSY)
            words = self.config_words[channel]
            value = merge_strobe(words.get(offset), data, op.strobe)
            words[offset] = None if value is None else value & config.window_mask(offset)
            return ERR_NONE
        if STATUS_BASE <= addr < MEMCODE_BASE:
            channel, offset = divmod(addr - STATUS_BASE, CHANNEL_STRIDE)
            if channel >= self.channels or offset not in STATUS_OFFSETS:
                return self._refuse(ERR_UNMAPPED)
            if offset == 0x04:
                return ERR_NONE
            return self._refuse(ERR_READ_ONLY)
        if MEMCODE_BASE <= addr < SECCODE_BASE:
            slot, index = divmod(addr - MEMCODE_BASE, 512)
            if any(c.source == 2 and c.mem_slot == slot for c in self._active_configs()):
                return self._refuse(ERR_SLOT_USED)
            self.memcode[slot][index // 4] = merge_strobe(self.memcode[slot][index // 4], data, op.strobe)
            return ERR_NONE
        if SECCODE_BASE <= addr < SECCODE_BASE + SECCODE_SLOTS * 256:
            slot, index = divmod(addr - SECCODE_BASE, 256)
            if any(c.sec_len and c.sec_slot == slot for c in self._active_configs()):
                return self._refuse(ERR_SLOT_USED)
            self.seccode[slot][index // 4] = merge_strobe(self.seccode[slot][index // 4], data, op.strobe)
            return ERR_NONE
        if RESIDUE_BASE <= addr < RESIDUE_BASE + 2 * 2048:
            return self._refuse(ERR_READ_ONLY)
        if addr in REG.values():
            return self._refuse(ERR_READ_ONLY)
        return self._refuse(ERR_UNMAPPED)

    def read(self, op):
        """Error code and value of a read, the value None where it depends on timing."""
        addr = op.addr & 0xFFFC
        if addr == REG["ID"]:
            return ERR_NONE, ID_VALUE
        if addr == REG["BUILD"]:
            return ERR_NONE, self.channels | self.lanes << 8 | MEMCODE_SLOTS << 16 | SECCODE_SLOTS << 24
        if addr in (REG["CTRL"], REG["CH_CMD"], REG["TABLE_BUILD"]):
            return ERR_NONE, 0
        if addr in RW_MASKS:
            return ERR_NONE, self.regs[addr]
        if addr == REG["ERR_CODE"]:
            return ERR_NONE, self.err_code
        if addr == REG["SAMPLE_COUNT"]:
            return ERR_NONE, op.time & 0xFFFF_FFFF
        if addr == REG["BLOCK_COUNT"]:
            return ERR_NONE, self.block_count & 0xFFFF_FFFF
        if addr in (REG["CH_ACTIVE0"], REG["CH_ACTIVE1"]):
            base = 0 if addr == REG["CH_ACTIVE0"] else 32
            value = 0
            for c in range(base, min(base + 32, self.channels)):
                value |= int(self.state[c] != STOPPED) << (c - base)
            return ERR_NONE, value
        if PROFILE_BASE <= addr < PROFILE_BASE + 128:
            profile, index = divmod(addr - PROFILE_BASE, 32)
            index //= 4
            if index > 6:
                return self._refuse(ERR_UNMAPPED), 0
            mantissa, shift = self.profiles[profile][index]
            return ERR_NONE, shift << 16 | mantissa
        if CONFIG_BASE <= addr < STATUS_BASE:
            channel, offset = divmod(addr - CONFIG_BASE, CHANNEL_STRIDE)
            if channel >= self.channels or offset not in config.CHANNEL_FIELDS:
                return self._refuse(ERR_UNMAPPED), 0
            return ERR_NONE, self.config_words[channel].get(offset)
        if MEMCODE_BASE <= addr < SECCODE_BASE:
            slot, index = divmod(addr - MEMCODE_BASE, 512)
            return ERR_NONE, self.memcode[slot][index // 4]
        if SECCODE_BASE <= addr < SECCODE_BASE + SECCODE_SLOTS * 256:
            slot, index = divmod(addr - SECCODE_BASE, 256)
            return ERR_NONE, self.seccode[slot][index // 4]
        if STATUS_BASE <= addr < MEMCODE_BASE:
            channel, offset = divmod(addr - STATUS_BASE, CHANNEL_STRIDE)
            if channel >= self.channels or offset not in STATUS_OFFSETS:
                return self._refuse(ERR_UNMAPPED), 0
            return ERR_NONE, None
        if addr in REG.values() or RESIDUE_BASE <= addr < RESIDUE_BASE + 2 * 2048:
            return ERR_NONE, None
        return self._refuse(ERR_UNMAPPED), 0

    def _command(self, op, data):
        start = (data >> 8) & 1
        stop = (data >> 9) & 1
        channel = data & 0xFF
        if start + stop != 1 or channel >= self.channels:
            return self._refuse(ERR_FIELD)
        if stop:
            if self.state[channel] == ARMED:
                self.state[channel] = STOPPED
                self.runs[channel].start = None
                self.pending_events.append((channel, "STOPPED", op.time))
            elif self.state[channel] == RUNNING:
                self.state[channel] = STOPPING
            return ERR_NONE
        if self.state[channel] != STOPPED:
            return self._refuse(ERR_BUSY)
        words = self.config_words[channel]
        if any(words.get(offset) is None for offset in config.CHANNEL_FIELDS):
            raise ModelAmbiguity(f"start of channel {channel} with configuration words never written")
        cfg = ChannelConfig.from_words(words)
        if cfg.source == 1:
            table = self.tables[cfg.table]
            if op.time < table["ready"]:
                raise ModelAmbiguity(f"start of channel {channel} at {op.time} may meet the table build")
            if not table["valid"]:
                return self._refuse(ERR_TABLE_INVALID)
        prime = self.tables[cfg.table]["prime"]
        if not config.start_config_ok(cfg, LANES[self._rate()], prime):
            return self._refuse(ERR_CONFIG)
        self.tags[channel] = (self.tags[channel] + 1) % 4
        run = Run(channel, self.tags[channel], cfg)
        run.rate = self._rate()
        run.profiles = [list(profile) for profile in self.profiles]
        run.lock_cfg = self.lock_config()
        run.chips = sources.channel_chips(cfg, self.memcode, [t["prime"] for t in self.tables])
        run.secondary = sources.slot_chips(self.seccode[cfg.sec_slot], cfg.sec_len) if cfg.sec_len else None
        if run.chips is None or (cfg.sec_len and run.secondary is None):
            raise ModelAmbiguity(f"start of channel {channel} with code words never written")
        # Data words that the old run pushes after this start may be dropped by their stale tag
        previous = self.runs[channel]
        if previous is not None and previous.stop_boundary is not None:
            limit = previous.stop_boundary + math.ceil(IN_FLIGHT_CYCLES / CYCLES_PER_SAMPLE[self._rate()])
            previous.close_restart = op.time < limit
            previous.restart_time = op.time
        self.runs[channel] = run
        self.state[channel] = ARMED
        run.start_time = op.time
        cycles = cfg.code_len + SEEK_OVERHEAD if cfg.source == 0 else SEEK_OVERHEAD
        self.seek_free = max(self.seek_free, op.time) + math.ceil(cycles / CYCLES_PER_SAMPLE[self._rate()])
        run.seek_done = self.seek_free
        return ERR_NONE

    def _table_build(self, op, data):
        prime = data & 0x3FFF
        table = (data >> 16) & 1
        if prime < 3 or prime % 2 == 0:
            return self._refuse(ERR_FIELD)
        if any(c.source == 1 and c.table == table for c in self._active_configs()):
            return self._refuse(ERR_SLOT_USED)
        if op.time < self.tables[table]["ready"]:
            return self._refuse(ERR_TABLE_BUSY)
        cycles = 1024 + (prime - 1) // 2 + 32
        self.tables[table] = {"prime": prime, "valid": True,
                              "ready": op.time + math.ceil(cycles / CYCLES_PER_SAMPLE[self._rate()]) + 1}
        return ERR_NONE

    # Time base

    def run(self, samples, ops):
        """Replay the sample stream and the register operations; returns a Result."""
        samples = np.asarray(samples, dtype=np.uint8)
        total = samples.size
        ops = sorted(ops, key=lambda o: o.time)
        result = Result()
        self.pending_events = []
        runs = []
        block_starts = []
        tic_blocks = []
        index = 0
        block_start = 0
        tic_counter = 0

        def apply(op):
            """True for an accepted RATE or TIC_PERIOD write, which clears the TIC counter."""
            if op.kind == "W":
                code = self.write(op)
                result.responses.append((op, code, None))
                return code == ERR_NONE and (op.addr & 0xFFFC) in (REG["RATE"], REG["TIC_PERIOD"])
            code, value = self.read(op)
            result.responses.append((op, code, value))
            return False

        while block_start < total:
            restart = False
            while index < len(ops) and ops[index].time <= block_start:
                if apply(ops[index]):
                    tic_counter = 0
                index += 1
            period = self.regs[REG["TIC_PERIOD"]]
            tic = False
            if period:
                tic_counter += 1
                if tic_counter == period:
                    tic = True
                    tic_counter = 0
            size = samples_per_block(self._rate())
            boundary = block_start + size - 1
            while index < len(ops) and ops[index].time <= boundary:
                op = ops[index]
                index += 1
                if apply(op):
                    tic_counter = 0

                    # A new rate starts a new block at the next strobe
                    if (op.addr & 0xFFFC) == REG["RATE"]:
                        block_start = op.time
                        restart = True
                        break
            if restart:
                continue
            if boundary >= total:
                break
            block_starts.append(block_start)
            self._boundary(block_start, size, runs)
            self.block_count += 1
            if tic:
                self.tic_count += 1
                tic_blocks.append((self.tic_count, block_start))
            block_start = boundary + 1

        while index < len(ops):
            apply(ops[index])
            index += 1

        last_sample = block_starts[-1] + samples_per_block(self._rate()) - 1 if block_starts else -1
        for run in runs:
            if run.end is None:
                run.end = last_sample
        result.runs = runs
        result.blocks = len(block_starts)
        self._process_runs(samples, runs, block_starts, tic_blocks, result)
        self._data_fifo(result)
        return result

    def _data_fifo(self, result):
        """Pops, data reads and the overflow count, replayed against the words' push times.

        A word is pushed at the earliest at its cut sample and at the latest one bound on an item's
        time in flight later. Reads of the FIFO while a push may be under way, or after a word that
        a stale tag may drop, are left open, and a pop whose outcome such a word decides raises
        ModelAmbiguity.
        """
        in_flight = {(run.channel, run.tag): math.ceil(IN_FLIGHT_CYCLES / CYCLES_PER_SAMPLE[run.rate])
                     for run in result.runs}
        words = result.data_words
        fifo = []
        pushed = 0
        dropped = 0
        unsure = False
        err_code = 0
        fifo_regs = (REG["DATA_INFO"], REG["DATA_EPOCH"], REG["DATA_WORD"], REG["DATA_OVERFLOW"])
        responses = []
        for op, code, value in result.responses:
            addr = op.addr & 0xFFFC

            # Words surely pushed before this access, in push order
            while pushed < len(words) and words[pushed].cut_sample + \
                    in_flight[(words[pushed].channel, words[pushed].tag)] < op.time:
                if words[pushed].uncertain:
                    unsure = True
                elif len(fifo) < DATA_FIFO_DEPTH:
                    fifo.append(words[pushed])
                else:
                    dropped += 1
                pushed += 1
            open_push = unsure or (pushed < len(words) and words[pushed].cut_sample < op.time)

            if op.kind == "W" and addr == REG["CTRL"] and code == ERR_NONE:
                if open_push and len(fifo) in (0, DATA_FIFO_DEPTH):
                    raise ModelAmbiguity(f"pop at {op.time} meets a data word that may be pushed")
                if fifo:
                    fifo.pop(0)
                else:
                    code = self._refuse(ERR_DATA_EMPTY)
            elif op.kind == "R" and addr in fifo_regs:
                if open_push and (addr == REG["DATA_OVERFLOW"] or not fifo):
                    value = None
                elif addr == REG["DATA_OVERFLOW"]:
                    value = min(dropped, 0xFFFF)
                elif not fifo:
                    value = 0
                else:
                    word = fifo[0]
                    value = {REG["DATA_INFO"]: word.channel | word.tag << 8 | 1 << 31,
                             REG["DATA_EPOCH"]: word.epoch, REG["DATA_WORD"]: word.bits}[addr]
            elif op.kind == "R" and addr == REG["ERR_CODE"]:
                value = err_code
            if code != ERR_NONE:
                err_code = code
            responses.append((op, code, value))
        result.responses = responses
        self.err_code = err_code

    def _boundary(self, first, size, runs):
        """Starts and stops seen at the boundary of the block whose first sample is first."""
        for channel in [c for c in range(self.channels) if self.state[c] != STOPPED]:
            state = self.state[channel]
            run = self.runs[channel]
            if state == STOPPING:
                self.state[channel] = STOPPED
                run.end = first - 1
                run.stop_boundary = first + size - 1
                self.pending_events.append((channel, "STOPPED", first + size - 1))
            elif state == ARMED:
                distance = (run.cfg.start_sample - first) % (1 << 32)
                boundary = first + size - 1
                if distance < size and boundary >= run.seek_done:
                    self.state[channel] = RUNNING
                    run.start = first + distance
                    runs.append(run)
                elif distance < size and boundary < run.seek_done and distance < (1 << 31):
                    if not self._seek_surely_late(run, boundary):
                        raise ModelAmbiguity(f"channel {channel}: seek may not be done at the boundary {boundary}")
                    self.state[channel] = STOPPED
                    self.pending_events.append((channel, "START_LATE", boundary))
                elif distance >= (1 << 31) or distance < size:
                    self.state[channel] = STOPPED
                    self.pending_events.append((channel, "START_LATE", boundary))

    def _seek_surely_late(self, run, boundary):
        """True when an LFSR seek cannot reach the start chip by the boundary.

        The seek steps one chip a clock from chip 0, so it needs at least START_CHIP cycles. We
        allow each strobe gap up to SEEK_GAP_SLACK cycles more than R, which covers the
        testbench's late strobes.
        """
        if run.cfg.source != 0:
            return False
        gap = CYCLES_PER_SAMPLE[self._rate()] + SEEK_GAP_SLACK
        return (boundary - run.start_time + 1) * gap < run.cfg.start_chip

    # Channel datapath

    def _process_runs(self, samples, runs, block_starts, tic_blocks, result):
        i_all, q_all = corr.decode_samples(samples)
        tic_samples = tic_blocks
        measured = {}
        outputs = []
        self.uncertain_items = result.uncertain
        for run in runs:
            items = self._run_channel(run, i_all, q_all, tic_samples, measured)
            outputs.extend(items)

        # Records, intervals, updates and words in the order that the correlator wrote their records
        def order(item):
            return (bisect.bisect_right(block_starts, item[0]) - 1, item[1], item[2])
        outputs.sort(key=order)
        for _, channel, _, kind, value in outputs:
            getattr(result, kind).append(value)
        for channel, name, time in self.pending_events:
            result.events.append((channel, name, time))
        result.events.sort(key=lambda e: (e[2], e[0]))

        # Measurement entries of the channels that ran, kept from one TIC to the next when not rewritten
        entries = {run.channel: Measurement(valid=0) for run in runs}
        for count, first in tic_blocks:
            table = {}
            for channel, entry in entries.items():
                if (count, channel) in measured:
                    entry = measured[(count, channel)]
                    entry.tic_index = count & 0xFF
                    entries[channel] = entry
                else:
                    entry.valid = 0
                table[channel] = entry.copy()
            result.tics.append((count, first, table))

    def _run_channel(self, run, i_all, q_all, tic_samples, measured):
        cfg = run.cfg
        channel = run.channel
        chips = run.chips
        secondary = run.secondary
        code_len = cfg.code_len
        offsets = corr.tap_offsets(cfg.near, cfg.far)
        nco = corr.NcoState(cfg.carr_word, cfg.code_word, cfg.start_chip, cfg.start_frac)
        channel_sync = sync.ChannelSync(channel, run.tag, cfg, secondary)
        channel_loops = loops.ChannelLoops(channel, run.tag, cfg, run.profiles, run.lock_cfg)
        run.sync = channel_sync
        run.loops = channel_loops
        pending = {}
        applied = (loops.PULL_IN, 0)
        items = []
        sequence = 0
        start = run.start
        tic_index = bisect.bisect_left([first for _, first in tic_samples], start)
        in_flight_samples = math.ceil(IN_FLIGHT_CYCLES / CYCLES_PER_SAMPLE[run.rate])

        first = start
        while True:
            count = corr.epoch_length(nco.code_phase, nco.code_word, code_len)
            last = first + count - 1

            # TIC samples in this epoch
            while tic_index < len(tic_samples) and tic_samples[tic_index][1] <= min(last, run.end):
                tic, sample = tic_samples[tic_index]
                carrier, code = nco.at(sample - first)
                epoch = nco.epoch
                if code < 0:
                    epoch -= 1
                    code += code_len << 32
                measured[(tic, channel)] = Measurement(
                    valid=1, loop_state=applied[0], cn0=applied[1], epoch=epoch & 0xFFFF_FFFF,
                    chip=code >> 32, frac=code & arith.M32, carr_cycles=carrier >> 32,
                    carr_phase=carrier & arith.M32, carr_word=nco.carr_word, code_word=nco.code_word)
                tic_index += 1

            cut = first + count
            if cut > run.end:
                break
            sums = corr.correlate(i_all[first:cut], q_all[first:cut], nco, count, chips, offsets, cfg.boc)

            if nco.epoch >= 1:
                record = corr.Record(channel, run.tag, nco.epoch & 0xFFFF_FFFF, sums, cut)
                items.append((cut, channel, sequence, "records", record))
                sequence += 1
                intervals, words, events = channel_sync.take(record)
                for name in events:
                    self.pending_events.append((channel, name, cut))

                # Work of a run that restarts while it is in flight may be dropped by its stale tag
                in_flight = run.restart_time is not None and cut + in_flight_samples > run.restart_time
                for word in words:
                    word.uncertain = in_flight
                    items.append((cut, channel, sequence, "data_words", word))
                    sequence += 1
                for interval in intervals:
                    items.append((cut, channel, sequence, "intervals", interval))
                    sequence += 1
                    update, events = channel_loops.take(interval)
                    for name in events:
                        self.pending_events.append((channel, name, cut))
                    items.append((cut, channel, sequence, "updates", update))
                    sequence += 1
                    pending[update.target] = update
                    if in_flight:
                        self.uncertain_items.update((id(interval), id(update)))

            # Cut: words and step of the update whose target is the new epoch
            step = 0
            update = pending.pop((nco.epoch + 1) & 0xFFFF_FFFF, None)
            nco.phase = (nco.phase + count * nco.carr_signed()) & corr.M64
            code_end = nco.code_phase + count * nco.code_word - (code_len << 32)
            if update is not None:
                step = update.step
                nco.carr_word = update.carr_word
                nco.code_word = update.code_word
                applied = (update.loop_state, update.cn0)
            nco.code_phase = code_end + step * (1 << 31)
            nco.epoch += 1
            first = cut
        return items

    def lock_config(self):
        lock_cfg = self.regs[REG["LOCK_CFG"]]
        thresholds = self.regs[REG["LOCK_THRESH"]]
        return loops.LockConfig(
            pl_shift=lock_cfg & 0xF, cn0_log2=(lock_cfg >> 4) & 0xF, loss_count=(lock_cfg >> 8) & 0xFF,
            lock=arith.wrap_signed(thresholds & 0xFFFF, 16), loss=arith.wrap_signed(thresholds >> 16, 16),
            cn0_thresh=self.regs[REG["CN0_THRESH"]])
