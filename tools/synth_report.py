#!/usr/bin/env python3
"""Release figures of tools/synth.sh, from gatesyn's cell usage reports, netlist and log."""

import argparse
import re
import sys
from pathlib import Path

CLOCK_MHZ = 81.84
FLOPS_PER_BRANCH = 36
SRAM_BITS = 800 * 1024
PRODUCT_TOP = "mrj_top"
TRACKING_TOP = "mrj_trk_top"
TRACKING_SRAM_BITS = 320 * 1024
TRACKING_FLOPS = 12000
BRANCH = "mrj_corr_branch"
ARRAY = "mrj_corr_array"
LINE = "mrj_codegen_line"

MACRO = re.compile(r"RM_IHPSG13_[12]P_(\d+)x(\d+)_")
STAT_LINE = re.compile(r"^(\d+)\s+(?:([\d.]+)\s+(cells|\S+)|-\s+(ports|port bits|submodules)|-\s+(\S+))$")
SLACK = re.compile(r"^Note: \[FLOW-040\] (\d+) cells, \d+ of them registers, area [\d.]+; "
                   r"the clock of ([\d.]+) ns is (met with|missed by) ([\d.]+) ns")
ENDPOINT = re.compile(r"^Endpoint \S+, slack (-?[\d.]+), from \S+$")


class Missing(Exception):
    pass


def read(path):
    if not path.is_file():
        raise Missing(f"file {path}")
    return path.read_text(errors="replace")


def flop_cells(paths):
    """Liberty cells with an ff group."""
    flops = set()
    for path in paths:
        for chunk in re.split(r"\bcell\s*\(", read(Path(path)))[1:]:
            name = re.match(r'\s*"?([\w$]+)"?\s*\)', chunk)
            if name and re.search(r"\bff\s*\(", chunk):
                flops.add(name.group(1))
    if not flops:
        raise Missing("flip-flop cells in the Liberty files")
    return flops


def parse_stat(path):
    """Cells and submodules of every module in a cell usage report; every line must be understood."""
    modules = {}
    current = None
    for number, line in enumerate(read(path).splitlines(), 1):
        line = line.strip()
        if not line or line.startswith(("Chip area for ", "of which used for")):
            continue
        header = re.match(r"^=== (.+) ===$", line)
        if header:
            current = modules[header.group(1)] = {"cells": {}, "area": {}, "submodules": {}}
            continue
        found = STAT_LINE.match(line)
        if current is None or not found:
            raise Missing(f"a meaning for {path}:{number} '{line}'")
        count = int(found.group(1))
        if found.group(3) == "cells":
            current["count"], current["total"] = count, float(found.group(2))
        elif found.group(3):
            current["cells"][found.group(3)] = count
            current["area"][found.group(3)] = float(found.group(2))
        elif found.group(5):
            current["submodules"][found.group(5)] = count
    if not modules:
        raise Missing(f"modules in {path}")
    return modules


def totals(stat, top, path):
    design = stat.get("design hierarchy", stat.get(top))
    if design is None or "count" not in design:
        raise Missing(f"the totals of {top} in {path}")
    return design


def line_register_flops(path, flops):
    """Flip-flops of the shift line's register, apart from its feed."""
    text = read(path)
    body = re.search(rf"^module {LINE}\(.*?^endmodule", text, re.MULTILINE | re.DOTALL)
    if not body:
        raise Missing(f"module {LINE} in {path}")
    cells = re.findall(r"^\s+(\w+)\s+\\?(\S+)\s*\(", body.group(0), re.MULTILINE)
    line = sum(1 for cell, name in cells if cell in flops and name.startswith("line_q["))
    feed = sum(1 for cell, name in cells if cell in flops and not name.startswith("line_q["))
    if line == 0:
        raise Missing(f"the register line_q in {LINE}")
    return line, feed


def verdict(passed):
    return "PASS" if passed else "MISS"


def report(args):
    """Print the figures and return the specification's limits that the acquisition engine misses."""
    misses = []

    def check(passed, figure):
        if not passed and args.top == PRODUCT_TOP:
            misses.append(figure)
        return verdict(passed)

    flops = flop_cells(args.lib)
    flat_stat = parse_stat(args.timing / "stat.txt")
    flat = totals(flat_stat, args.top, args.timing / "stat.txt")
    kept_stat = parse_stat(args.counts / "stat.txt")
    kept = totals(kept_stat, args.top, args.counts / "stat.txt")

    print(f"Synthesis of {args.top} at the slow corner (1.08 V, 125 C), clock {CLOCK_MHZ} MHz")

    # Cells and area of the flat run, SRAM of both
    macro_area = sum(area for cell, area in flat["area"].items() if MACRO.match(cell))
    macros = {cell: count for cell, count in flat["cells"].items() if MACRO.match(cell)}
    if macros != {cell: count for cell, count in kept["cells"].items() if MACRO.match(cell)}:
        raise Missing("the same SRAM macros in both runs")
    print(f"  cells {flat['count']:,}, area {flat['total'] / 1e6:.2f} mm2, "
          f"of which SRAM {macro_area / 1e6:.2f} mm2")
    bits = 0
    for cell, count in sorted(macros.items()):
        words, width = (int(group) for group in MACRO.match(cell).groups())
        bits += count * words * width
        print(f"  {count:3d} x {cell}")
    if args.top in (PRODUCT_TOP, TRACKING_TOP) and not macros:
        raise Missing("SRAM macros in the product netlist")
    if args.top == TRACKING_TOP:
        print(f"  SRAM bits {bits:,} in {sum(macros.values())} macros, plan's budget "
              f"{TRACKING_SRAM_BITS:,}, {verdict(bits <= TRACKING_SRAM_BITS)}")
        total = sum(count for cell, count in flat["cells"].items() if cell in flops)
        if total == 0:
            raise Missing(f"flip-flops in {args.timing / 'stat.txt'}")
        print(f"  flip-flops {total:,}, plan's budget {TRACKING_FLOPS:,}, {verdict(total <= TRACKING_FLOPS)}")
    elif args.top == PRODUCT_TOP:
        print(f"  SRAM bits {bits:,} in {sum(macros.values())} macros, specification's limit {SRAM_BITS:,}, "
              f"{check(bits <= SRAM_BITS, 'SRAM bits')}")
    else:
        print(f"  SRAM bits {bits:,} in {sum(macros.values())} macros")

    # Flip-flops of the branch, and of the array and shift line per branch
    if args.top == PRODUCT_TOP:
        if args.branches is None:
            raise Missing("the branch count of the product build")
        for module in (BRANCH, ARRAY, LINE):
            if module not in kept_stat:
                raise Missing(f"the kept module {module} in {args.counts / 'stat.txt'}")
        branch = sum(count for cell, count in kept_stat[BRANCH]["cells"].items() if cell in flops)
        if branch == 0:
            raise Missing(f"flip-flops of {BRANCH} in {args.counts / 'stat.txt'}")
        array = kept_stat[ARRAY]["submodules"].get(BRANCH, 0)
        if array != args.branches:
            raise Missing(f"{args.branches} branches in {ARRAY} (found {array})")
        array_flops = array * branch + sum(count for cell, count in kept_stat[ARRAY]["cells"].items()
                                           if cell in flops)
        line, feed = line_register_flops(args.counts / "netlist.v", flops)
        per_branch = (array_flops + line) / array
        print(f"  flip-flops of one branch {branch}, specification's limit {FLOPS_PER_BRANCH}, "
              f"{check(branch <= FLOPS_PER_BRANCH, 'flip-flops of one branch')}")
        print(f"  flip-flops of the array and shift line per branch {per_branch:.3f} "
              f"({array_flops:,} + {line}, {feed} more in the line's feed), specification's limit {FLOPS_PER_BRANCH}, "
              f"{check(per_branch <= FLOPS_PER_BRANCH, 'flip-flops of the array per branch')}")

    # Setup slack, and the endpoints before repair
    log = read(args.timing / "synth.log")
    found = [SLACK.match(line) for line in log.splitlines() if line.startswith("Note: [FLOW-040]")]
    if len(found) != 1 or found[0] is None:
        raise Missing(f"one readable FLOW-040 line in {args.timing / 'synth.log'}")
    cells, period, sign, spare = found[0].groups()
    if int(cells) != flat["count"] or abs(float(period) - 1000.0 / CLOCK_MHZ) > 0.006:
        raise Missing(f"the cells and clock of {args.timing / 'stat.txt'} in FLOW-040")
    slack = float(spare) if sign == "met with" else -float(spare)
    endpoints = [float(match.group(1)) for match in map(ENDPOINT.match, log.splitlines()) if match]
    if not endpoints:
        raise Missing(f"endpoints of report_checks in {args.timing / 'synth.log'}")
    late = sum(1 for value in endpoints if value < 0)
    more = " or more" if late == len(endpoints) else ""
    print(f"  setup slack {slack:+.2f} ns, layout estimate of the flat run, {check(slack >= 0, 'setup slack')}")
    print(f"  before repair with ideal clocks {min(endpoints):+.2f} ns, {late}{more} endpoints below zero")
    return misses


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--timing", required=True, type=Path, help="folder of the flat run")
    parser.add_argument("--counts", required=True, type=Path, help="folder of the run with kept modules")
    parser.add_argument("--top", required=True)
    parser.add_argument("--branches", type=int, help="branches of the acquisition build")
    parser.add_argument("--lib", required=True, action="append", help="Liberty file, once each")
    args = parser.parse_args()
    try:
        misses = report(args)
    except Missing as missing:
        print(f"synth_report: cannot find {missing}", file=sys.stderr)
        return 1
    if misses:
        print(f"synth_report: {args.top} misses the specification's limit of {', '.join(misses)}", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
