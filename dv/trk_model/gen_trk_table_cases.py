#!/usr/bin/env python3
"""Writes the tracking engine's residue-table case from the model."""

import argparse
import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from gen_trk_cases import PNR, expected_lines  # noqa: E402
from gen_trk_signal_cases import B1C_DATA_PRN1, B1C_PRIME, L1C_PILOT_PRN1, L1C_PRIME  # noqa: E402
from mrj_trk_model import engine, program, signal, sources  # noqa: E402
from mrj_trk_model.cases import stimulus_lines  # noqa: E402
from mrj_trk_model.config import ChannelConfig  # noqa: E402
from mrj_trk_model.engine import (ERR_CONFIG, ERR_FIELD, ERR_NONE, ERR_SLOT_USED, ERR_TABLE_BUSY,  # noqa: E402
                                  ERR_TABLE_INVALID, MEMCODE_BASE, REG, RESIDUE_BASE, SECCODE_BASE, Engine, Op)

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))
from mrj_model.codes import legendre_table  # noqa: E402

GENERATOR = "dv/trk_model/gen_trk_table_cases.py"
CASES = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases")
RATE = 1
FS = program.RATE_HZ[RATE]
CYCLES = engine.CYCLES_PER_SAMPLE[RATE]
BLOCK = engine.samples_per_block(RATE)
NEW_PRIME = 10007
TABLE_WORDS = 512

TABLE_BUILDING = 1 << 30
TABLE_VALID = 1 << 31
STATUS_TABLES = 0xF << 8


def build_word(table, prime):
    return table << 16 | prime


def build_cycles(prime):
    return 1024 + (prime - 1) // 2 + 32


def residue_words(prime):
    """RESIDUE words by Euler's criterion, checked against the acquisition model's Legendre table."""
    entries = np.zeros(TABLE_WORDS * 32, dtype=np.uint8)
    for x in range(1, prime):
        entries[x] = pow(x, (prime - 1) // 2, prime) == 1
    assert np.array_equal(entries[:prime], legendre_table(prime))
    return sources.chips_to_words(entries, TABLE_WORDS)


def channel_config(start, **fields):
    """Channel at 1.023 Mcps with 1 ms epochs on noise, its code given by fields."""
    word = program.code_word(1.023e6, FS)
    values = dict(code_len=1023, bit_len=1, coh=1, near=8, far=16, pull_in=0, track=1, epoch_ms=1,
                  carr_word=program.carrier_word(1500.0, FS), code_word_frac=word & 0xFFFF_FFFF,
                  code_word_int=word >> 32, start_chip=17, start_sample=start)
    values.update(fields)
    return ChannelConfig(**values)


def weil_config(table, index, position, truncate, start):
    return channel_config(start, source=1, table=table, truncate=truncate, weil_index=index, weil_pos=position)


class Plan:
    """Operations of the case, some with their outcome fixed here instead of by the model."""

    def __init__(self):
        self.ops = []
        self.own = {}

    def add(self, *ops):
        self.ops += ops

    def fixed(self, op, code, token):
        self.ops.append(op)
        self.own[id(op)] = (code, token)

    def read(self, time, addr, value, mask=None, other=None, code=ERR_NONE):
        if value is None:
            token = "x"
        elif mask is not None:
            token = f"0x{value:08X}/0x{mask:08X}"
        elif other is not None and other != value:
            token = f"0x{value:08X}|0x{other:08X}"
        else:
            token = f"0x{value:08X}"
        self.fixed(Op(time, "R", addr), code, token)


def table_register(table):
    return REG["TABLE0"] + 4 * table


def residue_address(table, word):
    return RESIDUE_BASE + 2048 * table + 4 * word


def poll(plan, table, time, old_prime, new_prime, probe):
    """TABLEt read at every sample from a build written at time to just past its bound."""
    ready = time + math.ceil(build_cycles(new_prime) / CYCLES) + 1
    busy = old_prime | TABLE_BUILDING
    done = new_prime | TABLE_VALID

    # The incremental method marks the squares one at a time, so the sample after the write
    # is always inside the build. Between that and the bound either state is taken, unless
    # probe asks for the build, so that the testbench prints the first read that saw it done.
    for sample in range(time + 1, ready + 3):
        if sample == time + 1 or probe:
            plan.read(sample, table_register(table), busy if sample < ready else done)
        else:
            plan.read(sample, table_register(table), busy if sample < ready else done,
                      other=done if sample < ready else None)
    return ready


def read_table(plan, table, prime, first, per_sample=3):
    for word, value in enumerate(residue_words(prime)):
        plan.read(first + word // per_sample, residue_address(table, word), value)
    return first + TABLE_WORDS // per_sample + 1


def write_top_tables(folder, probe=None):
    """Both residue tables built at once for the L1C and B1C primes, reads and Weil starts during the
    build, the tables read back, Weil channels on each, builds and code-slot writes refused while a
    running or armed channel uses them and accepted once it has stopped, and table 1 built again for
    another prime with a channel started on it."""
    plan = Plan()
    memory = np.random.default_rng(71).integers(0, 2, 1023).astype(np.uint8)
    secondary = np.random.default_rng(72).integers(0, 2, 25).astype(np.uint8)
    far = 1 << 20

    # Setup and code slots
    plan.add(*program.ca_setup(RATE))
    l1c = weil_config(0, *L1C_PILOT_PRN1, truncate=0, start=0)
    b1c = weil_config(1, *B1C_DATA_PRN1, truncate=1, start=0)
    mem = channel_config(0, source=2, mem_slot=5)
    armed_sec = channel_config(far, source=0, sec_len=25, sec_slot=6, **sources.ca_lfsr(9))
    armed_weil = weil_config(1, 100, 5, 1, far)
    memory_words = sources.chips_to_words(memory, 32)
    plan.add(*(Op(2, "W", MEMCODE_BASE + 512 * 5 + 4 * i, word) for i, word in enumerate(memory_words)))
    plan.add(Op(2, "W", SECCODE_BASE + 256 * 6, sources.chips_to_words(secondary, 1)[0]))
    for channel, cfg in enumerate((l1c, b1c, mem, armed_sec, armed_weil)):
        plan.add(*program.config_ops(2, channel, cfg))

    # Before any build
    plan.read(100, REG["STATUS"], 0, mask=STATUS_TABLES)
    plan.read(100, REG["TABLE0"], 0)
    plan.read(100, REG["TABLE1"], 0)
    plan.add(program.start_op(101, 0), Op(102, "W", REG["TABLE_BUILD"], build_word(0, L1C_PRIME + 1)),
             Op(102, "W", REG["TABLE_BUILD"], build_word(1, 1)))

    # Both builds at once
    build = 200
    plan.add(Op(build, "W", REG["TABLE_BUILD"], build_word(0, L1C_PRIME)),
             Op(build, "W", REG["TABLE_BUILD"], build_word(1, B1C_PRIME)))
    during = build + 1
    plan.read(during, REG["STATUS"], 0x3 << 8, mask=STATUS_TABLES)
    plan.read(during, residue_address(0, 0), None, code=ERR_TABLE_BUSY)
    plan.read(during, residue_address(1, 320), None, code=ERR_TABLE_BUSY)
    plan.fixed(program.start_op(during + 1, 0), ERR_TABLE_BUSY, "x")
    plan.fixed(program.start_op(during + 1, 1), ERR_TABLE_BUSY, "x")
    plan.add(Op(during + 2, "W", REG["TABLE_BUILD"], build_word(0, L1C_PRIME)))
    ready = max(poll(plan, 0, build, 0, L1C_PRIME, probe == 0),
                poll(plan, 1, build, 0, B1C_PRIME, probe == 1))
    plan.read(ready + 3, REG["STATUS"], 0x3 << 10, mask=STATUS_TABLES)

    # Read-back and Weil channels
    done = read_table(plan, 0, L1C_PRIME, ready + 4)
    done = read_table(plan, 1, B1C_PRIME, done)
    start = ready + 8
    first = start + 400
    for channel, cfg in enumerate((l1c, b1c, mem)):
        cfg.start_sample = first + 31 * channel
        plan.add(*program.config_ops(start, channel, cfg), program.start_op(start + 1, channel))
    plan.add(program.start_op(start + 2, 3), program.start_op(start + 2, 4))

    # Refusals while in use
    busy = first + 4 * BLOCK
    plan.add(Op(busy, "W", REG["TABLE_BUILD"], build_word(0, NEW_PRIME)),
             Op(busy, "W", REG["TABLE_BUILD"], build_word(1, NEW_PRIME)),
             Op(busy, "W", MEMCODE_BASE + 512 * 5 + 4 * 3, 0x1234_5678),
             Op(busy, "W", SECCODE_BASE + 256 * 6, 0x0155_AAAA))
    plan.read(busy + 1, residue_address(1, 7), residue_words(B1C_PRIME)[7])

    # Table 1 held by the armed channel alone, then free
    stop = first + 5 * 4092
    plan.add(program.stop_op(stop, 1))
    plan.add(Op(stop + 2 * BLOCK, "W", REG["TABLE_BUILD"], build_word(1, NEW_PRIME)))
    plan.add(program.stop_op(stop + 2 * BLOCK + 1, 4))
    rebuild = stop + 2 * BLOCK + 2
    plan.add(Op(rebuild, "W", REG["TABLE_BUILD"], build_word(1, NEW_PRIME)))
    plan.read(rebuild + 1, residue_address(1, 7), None, code=ERR_TABLE_BUSY)
    plan.read(rebuild + 1, residue_address(0, 7), residue_words(L1C_PRIME)[7])
    plan.read(rebuild + 1, REG["STATUS"], 0x6 << 8, mask=STATUS_TABLES)
    plan.fixed(program.start_op(rebuild + 1, 1), ERR_TABLE_BUSY, "x")
    ready = poll(plan, 1, rebuild, B1C_PRIME, NEW_PRIME, probe == 2)
    read_table(plan, 1, NEW_PRIME, ready + 3)

    # Memory and secondary slots freed
    plan.add(program.stop_op(rebuild, 2), program.stop_op(rebuild, 3))
    free = rebuild + 3 * BLOCK
    plan.add(Op(free, "W", MEMCODE_BASE + 512 * 5 + 4 * 3, 0x1234_5678),
             Op(free, "W", SECCODE_BASE + 256 * 6, 0x0155_AAAA),
             Op(free + 1, "R", MEMCODE_BASE + 512 * 5 + 4 * 3), Op(free + 1, "R", SECCODE_BASE + 256 * 6))

    # Channel 1 again on the new prime, and an index the new prime no longer allows
    again = ready + 200
    b1c.start_sample = again + 400
    wide = weil_config(1, NEW_PRIME + 50, 699, 1, again + 500)
    plan.add(*program.config_ops(again, 1, b1c), program.start_op(again + 1, 1))
    plan.add(*program.config_ops(again, 5, wide), program.start_op(again + 1, 5))
    total = again + 400 + 4 * 4092

    samples = signal.make_samples(total, FS, [], seed=73)
    model_ops = [op for op in plan.ops if id(op) not in plan.own]
    result = Engine(**PNR).run(samples, model_ops)
    outcome = {id(op): (code, "x" if value is None else f"0x{value:08X}") for op, code, value in result.responses}
    outcome.update(plan.own)
    assert not any(op.kind == "R" and outcome[id(op)][1] == "x" and id(op) not in plan.own for op in model_ops)

    # Refusals that the case is built around
    refused = [(op.time, hex(op.addr), outcome[id(op)][0]) for op in model_ops if outcome[id(op)][0] != ERR_NONE]
    assert [code for _, _, code in refused] == [ERR_TABLE_INVALID, ERR_FIELD, ERR_FIELD, ERR_TABLE_BUSY,
                                               ERR_SLOT_USED, ERR_SLOT_USED, ERR_SLOT_USED, ERR_SLOT_USED,
                                               ERR_SLOT_USED, ERR_CONFIG], refused
    assert [run.channel for run in result.runs].count(1) == 2

    ordered = sorted(plan.ops, key=lambda o: o.time)
    lines = [f"RESP {index} {op.kind} 0x{op.addr:04X} {outcome[id(op)][0]} {outcome[id(op)][1]}"
             for index, op in enumerate(ordered)]
    lines += [line for line in expected_lines(result) if not line.startswith("RESP ")]
    os.makedirs(folder, exist_ok=True)
    write(folder, "samples.hex", (f"{int(s):X}" for s in samples))
    write(folder, "stimulus.txt", stimulus_lines(Engine(**PNR), RATE, plan.ops))
    write(folder, "expected.txt", lines)
    return result


def write(folder, name, lines):
    with open(os.path.join(folder, name), "w") as handle:
        handle.write(f"// generated by {GENERATOR}\n")
        handle.writelines(line + "\n" for line in lines)


WRITERS = {"trk_top_tables": write_top_tables}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("names", nargs="*", help="cases to write, all when none")
    parser.add_argument("--out", help="folder for the one named case instead of dv/tests/cases/NAME")
    parser.add_argument("--probe", type=int, choices=(0, 1, 2),
                        help="expect every poll of build 0, 1 or 2 (the rebuild) to see it building, so that "
                             "the testbench prints the first read that saw it done")
    options = parser.parse_args()
    names = options.names or list(WRITERS)
    if options.out and len(names) != 1:
        parser.error("--out takes exactly one case name")
    for name in names:
        WRITERS[name](options.out or os.path.join(CASES, name), probe=options.probe)


if __name__ == "__main__":
    main()
