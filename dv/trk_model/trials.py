#!/usr/bin/env python3
"""Lock, hold and sync trials of the tracking loops on the bit-true model."""

import argparse
import dataclasses
import json
import multiprocessing
import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import trial_settings  # noqa: E402
from mrj_trk_model import Engine, program, signal, sources  # noqa: E402

CA_RATE = 2
E1C_RATE = 1
START = 4000
TIC_BLOCKS = 310
CHUNK_SECONDS = 0.5
SEED_STRIDE = 100_000
DOPPLER_SPAN_HZ = 4000.0

FREQ_ERROR_HZ = 150.0
CA_CODE_ERROR = 0.5
E1C_CODE_ERROR = 0.25
CN0 = 38.0
WEAK_CN0 = 30.0
DOPPLER_RATE = 100.0

LOCK_SECONDS = 0.3
BIT_SYNC_SECONDS = 3.0
SEC_SYNC_SECONDS = 0.4
HOLD_SECONDS = 10.0

# Before secondary sync an E1C interval is one 4 ms epoch with unknown signs, so the FLL reads frequency
# modulo 125 Hz
ALIAS_HZ = 62.5

# A lock counts only when the replica really follows the signal 100 ms later. At 2.046 Msps, exactly two
# samples a chip, the sampled C/A correlation is flat for half a chip, so the code may sit anywhere on it.
SETTLE_SECONDS = 0.1
AVERAGE_SECONDS = 0.05
TRUE_FREQ_HZ = 5.0
TRUE_CODE_CA = 0.5
TRUE_CODE_BOC = 0.15

# The hold trials also probe the carrier every half second after the drop, independently of the lock detector
PROBE_SECONDS = 0.5


@dataclasses.dataclass
class Scenario:
    name: str
    trials: int
    seconds: float
    candidates: int = 1
    spacing: float = 0.0
    seeds: str = ""


# The candidate scenarios start one channel a frequency on the signals of e1c, so they compare trial by trial
SCENARIOS = {
    "ca": Scenario("C/A lock and bit sync, 38 dB-Hz", 200, 3.0),
    "e1c": Scenario("E1C lock and secondary sync, 38 dB-Hz", 200, 0.5),
    "hold": Scenario("C/A hold, 3 s at 38 dB-Hz, then 10 s at 30 dB-Hz and 100 Hz/s", 100, 13.0),
    "e1c3": Scenario("E1C lock and secondary sync, 38 dB-Hz, three channels 125 Hz apart", 200, 0.5, candidates=3,
                     spacing=125.0, seeds="e1c"),
    "e1c4": Scenario("E1C lock and secondary sync, 38 dB-Hz, four channels 75 Hz apart", 200, 0.5, candidates=4,
                     spacing=75.0, seeds="e1c"),
}


def make_samples(count, fs, sat, levels, seed):
    """Samples in chunks of CHUNK_SECONDS, each with the C/N0 of levels that holds at its start.

    Each chunk restarts the signal model from the satellite's state at the chunk's first sample, to
    keep the float arrays of a 13 s run small.
    """
    chunk = int(round(CHUNK_SECONDS * fs))
    parts = []
    for index, begin in enumerate(range(0, count, chunk)):
        t0 = begin / fs
        cn0 = [value for until, value in levels if t0 < until][0]
        moved = dataclasses.replace(sat, code_phase=sat.position(t0), doppler=sat.frequency(t0),
                                    carrier_phase=carrier_phase(sat, t0) % 1.0, cn0=cn0)
        parts.append(signal.make_samples(min(chunk, count - begin), fs, [moved], seed=seed * 1000 + index))
    return np.concatenate(parts)


def first_event(result, name, channel=0):
    times = [t for number, event, t in result.events if event == name and number == channel]
    return times[0] if times else None


def replica_error(result, sat, fs, code_len, after, channel=0):
    """Mean carrier error in hertz over AVERAGE_SECONDS from sample after, and the code error in chips at its end.

    The carrier word alone carries the PLL's proportional kick of a few hertz, so we compare the
    replica's carrier phase advance with that of the signal instead.
    """
    first_period = int(np.floor(sat.position(START / fs) / code_len))
    entries = []
    for _, first, table in result.tics:
        entry = table[channel]
        if entry.valid and first >= after and (not entries or first >= entries[0][0] + AVERAGE_SECONDS * fs):
            entries.append((first, entry))
            if len(entries) == 2:
                break
    if len(entries) < 2:
        return None, None
    (begin, old), (end, new) = entries
    cycles = (((new.carr_cycles - old.carr_cycles) % 2 ** 32) * 2 ** 32 + new.carr_phase - old.carr_phase) / 2 ** 32
    if cycles >= 2 ** 31:
        cycles -= 2 ** 32
    freq = (cycles - (carrier_phase(sat, end / fs) - carrier_phase(sat, begin / fs))) * fs / (end - begin)
    replica = new.epoch * code_len + ((new.chip << 32) + new.frac) / 2 ** 32
    code = replica - (sat.position(end / fs) - first_period * code_len)
    return freq, code


def phase_track(result, sat, fs, after):
    """RMS carrier phase error in degrees, modulo the Costas half cycle, and half-cycle slips from sample after."""
    offsets = []
    for _, first, table in result.tics:
        entry = table[0]
        if entry.valid and first >= after:
            replica = ((entry.carr_cycles << 32) + entry.carr_phase) / 2 ** 32
            offsets.append(replica - carrier_phase(sat, first / fs))
    if len(offsets) < 2:
        return None, None
    offsets = np.unwrap(2 * np.pi * (np.array(offsets) - offsets[0]), period=2 * np.pi * 2 ** 32) / (2 * np.pi)
    centre = np.angle(np.mean(np.exp(4j * np.pi * offsets))) / (4 * np.pi)
    halves = np.round(2 * (offsets - centre))
    residual = offsets - centre - halves / 2
    return float(360 * np.sqrt(np.mean(residual ** 2))), int(np.count_nonzero(np.diff(halves)))


def carrier_phase(sat, t):
    return sat.carrier_phase + sat.doppler * t + 0.5 * sat.doppler_rate * t * t


def seconds_after_start(sample, fs):
    return None if sample is None else (sample - START) / fs


def ca_trial(seed, seconds, hold, setup, settings):
    fs = program.RATE_HZ[CA_RATE]
    rng = np.random.default_rng(seed)
    prn = int(rng.integers(1, 33))
    sat = signal.Satellite(
        chips=sources.ca_chips(prn), code_phase=rng.uniform(0, 1023) + 1023 * int(rng.integers(0, 20)),
        doppler=rng.uniform(-DOPPLER_SPAN_HZ, DOPPLER_SPAN_HZ),
        doppler_rate=DOPPLER_RATE * rng.choice([-1.0, 1.0]) if hold else 0.0,
        bits=rng.integers(0, 2, int(seconds * 50) + 2), carrier_phase=rng.uniform())
    freq_error = rng.uniform(-FREQ_ERROR_HZ, FREQ_ERROR_HZ)
    code_error = rng.uniform(-CA_CODE_ERROR, CA_CODE_ERROR)
    levels = [(seconds - HOLD_SECONDS, CN0), (np.inf, WEAK_CN0)] if hold else [(np.inf, CN0)]
    samples = make_samples(int(seconds * fs), fs, sat, levels, seed)

    doppler = sat.frequency(START / fs) + freq_error
    phase = sat.position(START / fs) + code_error
    if setup == "test":
        ops = program.ca_setup(CA_RATE, tic_period=TIC_BLOCKS)
        cfg = program.ca_config(prn, fs, doppler, phase, START, coh=10)
    else:
        ops = trial_settings.setup_ops(settings, CA_RATE, tic_period=TIC_BLOCKS)
        cfg = trial_settings.ca_config(settings, prn, fs, doppler, phase, START)
    ops += program.config_ops(10, 0, cfg) + [program.start_op(11, 0)]
    result = Engine(channels=4).run(samples, ops)

    lock = first_event(result, "PHASE_LOCK")
    outcome = {"seed": seed, "freq_error": freq_error, "code_error": code_error,
               "lock": seconds_after_start(lock, fs)}
    if lock is not None:
        freq, code = replica_error(result, sat, fs, 1023, lock + int(SETTLE_SECONDS * fs))
        outcome.update(settled_freq_error=None if freq is None else float(freq),
                       settled_code_error=None if code is None else float(code))
        outcome["true_lock"] = bool(freq is not None and abs(freq) < TRUE_FREQ_HZ and abs(code) < TRUE_CODE_CA)

    bit_sync = first_event(result, "BIT_SYNC")
    outcome["bit_sync"] = seconds_after_start(bit_sync, fs)
    if bit_sync is not None:
        run = result.runs[0]
        first_period = int(np.floor(sat.position(START / fs) / 1023))
        outcome["boundary_ok"] = bool((run.sync.epoch0 - run.sync.pos0) % 20 == (-first_period) % 20)

    if hold:
        drop = START + int((seconds - HOLD_SECONDS) * fs)
        before = [u for u in result.updates if u.cut_sample < drop]
        losses = [t for _, event, t in result.events if event == "LOSS_OF_LOCK"]
        outcome["warm_up_losses"] = sum(t < drop for t in losses)
        outcome["losses"] = [seconds_after_start(t, fs) for t in losses if t >= drop]
        outcome["tracking_at_drop"] = bool(before) and before[-1].loop_state == 1
        outcome["bit_sync_at_drop"] = bit_sync is not None and bit_sync < drop
        errors = [replica_error(result, sat, fs, 1023, drop + int(k * PROBE_SECONDS * fs))[0]
                  for k in range(int(HOLD_SECONDS / PROBE_SECONDS))]
        outcome["worst_freq_error"] = max((abs(e) for e in errors if e is not None), default=None)
        outcome["phase_rms"], outcome["slips"] = phase_track(result, sat, fs, drop)
        freq, code = replica_error(result, sat, fs, 1023, int((seconds - 2 * AVERAGE_SECONDS) * fs))
        outcome["end_freq_error"] = None if freq is None else float(freq)
        outcome["end_code_error"] = None if code is None else float(code)
        outcome["end_state"] = result.updates[-1].loop_state
        outcome["end_cn0"] = result.updates[-1].cn0 / 8
    return outcome


def e1c_codes():
    """The seeded E1C-like memory and secondary codes of the model's self-tests."""
    rng = np.random.default_rng(31)
    chips = rng.integers(0, 2, program.E1C_CODE_LEN).astype(np.uint8)
    secondary = rng.integers(0, 2, program.E1C_SECONDARY_LEN).astype(np.uint8)
    return chips, secondary


def e1c_trial(seed, seconds, settings, candidates=1, spacing=0.0):
    """One E1C start, or one channel a candidate frequency, spacing apart and centred on the estimate.

    Firmware keeps the candidate that reports SEC_SYNC first, or the first to report PHASE_LOCK when none
    does, and the trial is counted on that channel.
    """
    fs = program.RATE_HZ[E1C_RATE]
    chips, secondary = e1c_codes()
    code_len = program.E1C_CODE_LEN
    rng = np.random.default_rng(seed)
    sat = signal.Satellite(
        chips=chips, code_phase=rng.uniform(0, code_len) + code_len * int(rng.integers(0, 25)),
        doppler=rng.uniform(-DOPPLER_SPAN_HZ, DOPPLER_SPAN_HZ), secondary=secondary, boc=True,
        carrier_phase=rng.uniform())
    freq_error = rng.uniform(-FREQ_ERROR_HZ, FREQ_ERROR_HZ)
    code_error = rng.uniform(-E1C_CODE_ERROR, E1C_CODE_ERROR)
    samples = make_samples(int(seconds * fs), fs, sat, [(np.inf, CN0)], seed)

    ops = trial_settings.setup_ops(settings, E1C_RATE, tic_period=TIC_BLOCKS)
    ops += program.code_ops(1, 0, chips, 0, secondary)
    offsets = [spacing * (k - (candidates - 1) / 2) for k in range(candidates)]
    for channel, offset in enumerate(offsets):
        cfg = trial_settings.e1c_config(settings, fs, sat.frequency(START / fs) + freq_error + offset,
                                        sat.position(START / fs) + code_error, START)
        ops += program.config_ops(10, channel, cfg) + [program.start_op(11, channel)]
    result = Engine(channels=max(4, candidates)).run(samples, ops)

    synced = [(first_event(result, "SEC_SYNC", c), c) for c in range(candidates)]
    locked = [(first_event(result, "PHASE_LOCK", c), c) for c in range(candidates)]
    kept = min([x for x in synced if x[0] is not None] or [x for x in locked if x[0] is not None] or [(None, 0)])[1]

    lock = first_event(result, "PHASE_LOCK", kept)
    outcome = {"seed": seed, "freq_error": freq_error, "code_error": code_error, "kept_offset": offsets[kept],
               "lock": seconds_after_start(lock, fs)}
    if lock is not None:
        freq, code = replica_error(result, sat, fs, code_len, lock + int(SETTLE_SECONDS * fs), kept)
        outcome.update(settled_freq_error=None if freq is None else float(freq),
                       settled_code_error=None if code is None else float(code))
        outcome["true_lock"] = bool(freq is not None and abs(freq) < TRUE_FREQ_HZ and abs(code) < TRUE_CODE_BOC)
    sec_sync = first_event(result, "SEC_SYNC", kept)
    outcome["sec_sync"] = seconds_after_start(sec_sync, fs)
    if sec_sync is not None:
        run = [r for r in result.runs if r.channel == kept][0]
        first_period = int(np.floor(sat.position(START / fs) / code_len))
        outcome["phase_ok"] = bool(run.sync.pos0 == (first_period + run.sync.epoch0) % program.E1C_SECONDARY_LEN)
        outcome["polarity"] = run.sync.polarity
    return outcome


def one_trial(args):
    key, seed, setup, settings = args
    scenario = SCENARIOS[key]
    begin = time.time()
    if key.startswith("e1c"):
        outcome = e1c_trial(seed, scenario.seconds, settings, scenario.candidates, scenario.spacing)
    else:
        outcome = ca_trial(seed, scenario.seconds, key == "hold", setup, settings)
    outcome["run_seconds"] = time.time() - begin
    return outcome


def share(count, total):
    return f"{count} of {total} ({100.0 * count / max(1, total):.1f}%)"


def within(outcomes, key, limit):
    return [o for o in outcomes if o.get(key) is not None and o[key] <= limit]


def lock_lines(outcomes, limit):
    locked = within(outcomes, "lock", limit)
    true = [o for o in locked if o.get("true_lock")]
    times = sorted(o["lock"] for o in outcomes if o.get("true_lock"))
    lines = [f"  phase lock within {limit * 1000:.0f} ms, replica on the signal: {share(len(true), len(outcomes))}"]
    if len(locked) > len(true):
        lines.append(f"  locks within {limit * 1000:.0f} ms that were false: {len(locked) - len(true)}")
    if times:
        lines.append(f"  lock time of true locks: median {1000 * np.median(times):.0f} ms, "
                     f"95th percentile {1000 * np.percentile(times, 95):.0f} ms, largest {1000 * times[-1]:.0f} ms")
    missed = [o for o in outcomes if not (o in locked and o.get("true_lock"))]
    if missed:
        worst = ", ".join(f"{o['freq_error']:+.0f} Hz/{o['code_error']:+.2f}" for o in missed[:12])
        lines.append(f"  initial errors of the misses (up to 12): {worst}")
    return lines


def summary(key, outcomes, wall):
    scenario = SCENARIOS[key]
    total = len(outcomes)
    lines = [f"{scenario.name}: {total} trials"]
    if key == "ca":
        lines += lock_lines(outcomes, LOCK_SECONDS)
        synced = within(outcomes, "bit_sync", BIT_SYNC_SECONDS)
        right = [o for o in synced if o.get("boundary_ok")]
        lines.append(f"  bit sync within {BIT_SYNC_SECONDS:.0f} s at the right boundary: {share(len(right), total)}, "
                     f"wrong boundary {len(synced) - len(right)}")
        if right:
            lines.append(f"  bit sync time: largest {max(o['bit_sync'] for o in right):.2f} s")
    elif key.startswith("e1c"):
        lines += lock_lines(outcomes, LOCK_SECONDS)
        synced = within(outcomes, "sec_sync", SEC_SYNC_SECONDS)
        right = [o for o in synced if o.get("phase_ok")]
        lines.append(f"  secondary sync within {SEC_SYNC_SECONDS * 1000:.0f} ms at the right phase: "
                     f"{share(len(right), total)}, wrong phase {len(synced) - len(right)}")
        if scenario.candidates > 1:
            offsets = sorted(set(o["kept_offset"] for o in outcomes))
            kept = ", ".join(f"{sum(o['kept_offset'] == x for o in outcomes)} at {x:+.1f} Hz" for x in offsets)
            lines.append(f"  channel kept: {kept}")
        near = [o for o in outcomes if abs(o["freq_error"]) < ALIAS_HZ]
        near_locked = [o for o in near if o.get("true_lock") and o["lock"] <= LOCK_SECONDS]
        near_right = [o for o in near if o in right]
        lines.append(f"  of the {len(near)} trials started within {ALIAS_HZ} Hz: {len(near_locked)} in phase lock, "
                     f"{len(near_right)} in secondary sync")
    else:
        held = [o for o in outcomes if o["tracking_at_drop"] and o["bit_sync_at_drop"] and not o["losses"]
                and o["end_freq_error"] is not None and abs(o["end_freq_error"]) < TRUE_FREQ_HZ
                and abs(o["end_code_error"]) < TRUE_CODE_CA]
        lines.append(f"  in TRACK and bit-synced at the drop, no loss of lock after it, on the signal at the end: "
                     f"{share(len(held), total)}")
        lines.append(f"  not in TRACK or not bit-synced at the drop: "
                     f"{sum(not (o['tracking_at_drop'] and o['bit_sync_at_drop']) for o in outcomes)}, "
                     f"with a loss of lock after the drop: {sum(bool(o['losses']) for o in outcomes)}, "
                     f"with a loss of lock before it: {sum(o['warm_up_losses'] > 0 for o in outcomes)}")
        probed = [o["worst_freq_error"] for o in held if o.get("worst_freq_error") is not None]
        if probed:
            lines.append(f"  largest carrier error of the held trials at the half-second probes: {max(probed):.1f} Hz")
        rms = [o["phase_rms"] for o in outcomes if o.get("phase_rms") is not None]
        if rms:
            lines.append(f"  carrier phase error after the drop: median RMS {np.median(rms):.1f} degrees, "
                         f"half-cycle slips in {sum(o['slips'] > 0 for o in outcomes if o.get('slips') is not None)} "
                         f"trials")
        cn0 = [o["end_cn0"] for o in outcomes]
        lines.append(f"  C/N0 read at the end: median {np.median(cn0):.1f} dB-Hz, lowest {min(cn0):.1f} dB-Hz")
    per_trial = np.mean([o["run_seconds"] for o in outcomes])
    lines.append(f"  run time {wall:.0f} s, {per_trial:.1f} s a trial in one process")
    return lines


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--scenarios", default="hold,ca,e1c,e1c3,e1c4")
    parser.add_argument("--trials", type=int, default=0, help="trials of each scenario, 0 for its own count")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--setup", choices=("tuned", "test"), default="tuned",
                        help="C/A profiles and lock settings: the tuned ones or those of the self-tests")
    parser.add_argument("--settings", choices=tuple(trial_settings.SETS), default="second",
                        help="tuned profiles and lock settings of trial_settings.py")
    parser.add_argument("--set", action="append", default=[], metavar="NAME=VALUE",
                        help="change one setting, such as ca_coh=5 or ca_track.pll=15")
    parser.add_argument("--record", help="file that takes one JSON line a trial")
    options = parser.parse_args()
    settings = trial_settings.override(trial_settings.SETS[options.settings], options.set)
    if options.setup == "tuned":
        print(f"settings {options.settings} {' '.join(options.set)}".rstrip())
    record = open(options.record, "w") if options.record else None
    begin = time.time()
    with multiprocessing.Pool(options.jobs) as pool:
        for key in options.scenarios.split(","):
            count = options.trials or SCENARIOS[key].trials
            if count > SEED_STRIDE:
                sys.exit(f"at most {SEED_STRIDE} trials a scenario, or their seeds overlap")
            base = options.seed * 1_000_000 + list(SCENARIOS).index(SCENARIOS[key].seeds or key) * SEED_STRIDE
            start = time.time()
            outcomes = pool.map(one_trial, [(key, base + i, options.setup, settings) for i in range(count)])
            for line in summary(key, outcomes, time.time() - start):
                print(line)
            if record:
                for outcome in outcomes:
                    record.write(json.dumps({"scenario": key, "setup": options.setup, "settings": options.settings,
                                                 "changes": options.set, **outcome}) + "\n")
    if record:
        record.close()
    print(f"total {time.time() - begin:.0f} s with {options.jobs} processes")


if __name__ == "__main__":
    sys.stdout.reconfigure(line_buffering=True)
    main()
