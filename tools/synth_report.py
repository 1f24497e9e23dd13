#!/usr/bin/env python3
"""Figures of the runs of tools/synth.sh, from gatesyn's netlists, cell usage reports and logs."""

import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

CLOCK_MHZ = 81.84
FLOPS_PER_BRANCH = 36
SRAM_BITS = 800 * 1024
PRODUCT_TOP = "mrj_top"
BRANCH = "mrj_corr_branch"
ARRAY = "mrj_corr_array"
LINE = "mrj_codegen_line"
LINE_REGISTER = "line_q"
SHOWN_PATHS = 30

MACRO = re.compile(r"RM_IHPSG13_[12]P_(\d+)x(\d+)_")
INSTANCE = re.compile(r"^\s+([A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(")
KEYWORDS = {"module", "input", "output", "inout", "wire", "reg", "assign", "supply0", "supply1"}


class Missing(Exception):
    pass


def need(value, what):
    if value is None:
        raise Missing(what)
    return value


def read(path):
    if not path.is_file():
        raise Missing(f"file {path}")
    return path.read_text(errors="replace")


# Liberty: which cells are flip-flops and latches

def liberty_cells(paths):
    kinds = {}
    for path in paths:
        text = read(Path(path))
        cell = None
        cell_depth = 0
        depth = 0
        for line in text.splitlines():
            stripped = line.strip()
            found = re.match(r'cell\s*\(\s*"?([\w$]+)"?\s*\)', stripped)
            if found and cell is None:
                cell = found.group(1)
                cell_depth = depth
                kinds.setdefault(cell, "logic")
            elif cell is not None and depth == cell_depth + 1:
                if re.match(r"ff\s*\(", stripped):
                    kinds[cell] = "flop"
                elif re.match(r"latch\s*\(", stripped):
                    kinds[cell] = "latch"
            depth += line.count("{") - line.count("}")
            if cell is not None and depth <= cell_depth:
                cell = None
    if not kinds:
        raise Missing("cells in the Liberty files")
    return kinds


# Cell usage report: cells and submodules of every module, and the totals

def parse_stat(text):
    modules = {}
    current = None
    in_submodules = False
    for line in text.splitlines():
        stripped = line.strip()
        if not stripped:
            continue
        header = re.match(r"^=== (.+) ===$", stripped)
        if header:
            current = {"cells": defaultdict(int), "submodules": defaultdict(int),
                       "count": None, "area": None, "cell_area": defaultdict(float)}
            modules[header.group(1)] = current
            in_submodules = False
            continue
        if current is None:
            raise Missing(f"a module header before '{stripped}' in the cell usage report")
        if re.match(r"^\d+\s+- (ports|port bits)$", stripped):
            continue
        if re.match(r"^\d+\s+- submodules$", stripped):
            in_submodules = True
            continue
        submodule = re.match(r"^(\d+)\s+-\s+(\S+)$", stripped)
        if submodule and in_submodules:
            current["submodules"][submodule.group(2)] += int(submodule.group(1))
            continue
        total = re.match(r"^(\d+)\s+([\d.]+) cells$", stripped)
        if total:
            current["count"] = int(total.group(1))
            current["area"] = float(total.group(2))
            continue
        cell = re.match(r"^(\d+)\s+([\d.]+)\s+(\S+)$", stripped)
        if cell:
            current["cells"][cell.group(3)] += int(cell.group(1))
            current["cell_area"][cell.group(3)] += float(cell.group(2))
            continue
        if stripped.startswith("Chip area for ") or stripped.startswith("of which used for"):
            continue
        raise Missing(f"a meaning for '{stripped}' in the cell usage report")
    if not modules:
        raise Missing("modules in the cell usage report")
    return modules


# Netlist: the instances of every module

def parse_netlist(text):
    modules = {}
    current = None
    for line in text.splitlines():
        found = re.match(r"^module\s+([\w$]+)", line)
        if found:
            current = modules.setdefault(found.group(1), [])
            continue
        if line.startswith("endmodule"):
            current = None
            continue
        if current is None:
            continue
        found = INSTANCE.match(line)
        if found and found.group(1) not in KEYWORDS:
            current.append((found.group(1), found.group(2).lstrip("\\")))
    if not modules:
        raise Missing("modules in the netlist")
    return modules


# Log: messages, results and the timing of the netlist

def parse_log(text):
    log = {"errors": [], "endpoints": []}
    for line in text.splitlines():
        if line.startswith("ERROR"):
            log["errors"].append(line)
        found = re.match(r"^Note: \[FLOW-040\] (\d+) cells, (\d+) of them registers, area ([\d.]+); "
                         r"the clock of ([\d.]+) ns is (met with|missed by) ([\d.]+) ns", line)
        if found:
            spare = float(found.group(6))
            log["flow_cells"] = int(found.group(1))
            log["flow_registers"] = int(found.group(2))
            log["flow_area"] = float(found.group(3))
            log["flow_period"] = float(found.group(4))
            log["flow_slack"] = spare if found.group(5) == "met with" else -spare
            continue
        if line.startswith("Note: [FLOW-040]"):
            raise Missing(f"a meaning for '{line}'")
        found = re.match(r"^Note: \[FLOW-046\] the latest path runs from (\S+) to (\S+?)[;,]", line)
        if found:
            log["flow_path"] = (found.group(1), found.group(2))
            log["flow_whole"] = "by a timing of the whole" in line
            continue
        found = re.match(r"^(cells|registers|area|worst slack|total negative slack) (\S+)$", line)
        if found:
            log[found.group(1)] = found.group(2)
            continue
        found = re.match(r"^Endpoint (\S+), slack (\S+), from (\S+)$", line)
        if found:
            log["endpoints"].append((found.group(3), found.group(1), float(found.group(2))))
    return log


def number(text):
    try:
        return float(text)
    except ValueError:
        raise Missing(f"a number in '{text}'") from None


def word(passed):
    return "PASS" if passed else "MISS"


def flops_of(module, stat, kinds):
    return sum(count for cell, count in stat[module]["cells"].items() if kinds.get(cell) == "flop")


def hierarchy_flops(module, stat, kinds, seen=()):
    if module not in stat:
        raise Missing(f"module {module} in the cell usage report")
    if module in seen:
        raise Missing(f"a hierarchy without a loop at {module}")
    total = flops_of(module, stat, kinds)
    for submodule, count in stat[module]["submodules"].items():
        total += count * hierarchy_flops(submodule, stat, kinds, seen + (module,))
    return total


def check_netlist_against_stat(netlist, stat):
    for module, instances in netlist.items():
        if module not in stat:
            raise Missing(f"module {module} of the netlist in the cell usage report")
        counted = defaultdict(int)
        for cell, _ in instances:
            counted[cell] += 1
        listed = dict(stat[module]["cells"])
        listed.update(stat[module]["submodules"])
        if dict(counted) != listed:
            raise Missing(f"the same cells for {module} in the netlist and the cell usage report")


class Run:
    """Netlist, cell usage and log of one synthesis run."""

    def __init__(self, folder, top, kinds):
        self.folder = Path(folder)
        self.stat = parse_stat(read(self.folder / "stat.txt"))
        self.netlist = parse_netlist(read(self.folder / "netlist.v"))
        self.log = parse_log(read(self.folder / "synth.log"))
        if self.log["errors"]:
            raise Missing(f"a log without errors in {self.folder}: {self.log['errors'][0]}")
        check_netlist_against_stat(self.netlist, self.stat)
        self.totals = need(self.stat.get("design hierarchy", self.stat.get(top)),
                           f"the totals of {top} in {self.folder / 'stat.txt'}")
        unknown = sorted(cell for cell in self.totals["cells"] if cell not in kinds)
        if unknown:
            raise Missing(f"a Liberty cell for {', '.join(unknown)}")
        area = need(self.log.get("flow_area"), f"the area in {self.folder / 'synth.log'}")
        if abs(area - need(self.totals["area"], "the area")) > 1.0:
            raise Missing(f"the same area in the log and the cell usage report of {self.folder}")
        if self.count(kinds, "flop") + self.count(kinds, "latch") != self.log["flow_registers"]:
            raise Missing(f"the same register count in the log and the cell usage report of {self.folder}")

    def count(self, kinds, kind):
        return sum(count for cell, count in self.totals["cells"].items() if kinds[cell] == kind)

    def macros(self):
        return {cell: count for cell, count in self.totals["cells"].items() if MACRO.match(cell)}


def report(args):
    product = args.top == PRODUCT_TOP
    kinds = liberty_cells(args.lib)
    timing = Run(args.timing, args.top, kinds)
    counts = timing if Path(args.counts) == Path(args.timing) else Run(args.counts, args.top, kinds)
    stat = counts.stat
    netlist = counts.netlist
    totals = counts.totals

    print(f"Synthesis of {args.top} at the slow corner (1.08 V, 125 C), clock {CLOCK_MHZ} MHz")
    print()

    # Cells and area of each run
    runs = [("flat", timing)] if counts is timing else [("flat", timing), ("kept modules", counts)]
    print(f"  {'run':14s} {'cells':>10s} {'area (um2)':>12s} {'SRAM area':>12s} {'flip-flops':>11s} "
          f"{'latches':>8s}")
    for name, run in runs:
        macro_area = sum(area for cell, area in run.totals["cell_area"].items() if MACRO.match(cell))
        print(f"  {name:14s} {need(run.totals['count'], 'the cell count'):>10,} "
              f"{run.totals['area']:>12,.0f} {macro_area:>12,.0f} {run.count(kinds, 'flop'):>11,} "
              f"{run.count(kinds, 'latch'):>8,}")
    if timing.macros() != counts.macros():
        raise Missing("the same SRAM macros in both runs")
    print()

    # SRAM
    bits = 0
    for cell, count in sorted(totals["cells"].items()):
        found = MACRO.match(cell)
        if found:
            words, width = int(found.group(1)), int(found.group(2))
            bits += count * words * width
            print(f"  {count:3d} x {cell:36s} {count * words * width:>10,} bits")
    if bits == 0 and product:
        raise Missing("SRAM macros in the product netlist")
    print(f"  SRAM bits                  {bits:>12,}   limit {SRAM_BITS:,}   {word(bits <= SRAM_BITS)}")
    print()

    # Correlator branches
    branch_modules = sorted(name for name in stat if name.startswith(BRANCH))
    array_modules = sorted(name for name in stat if name.startswith(ARRAY))
    line_modules = sorted(name for name in netlist if name.startswith(LINE))
    if product and not (branch_modules and array_modules and line_modules):
        raise Missing(f"the kept modules {BRANCH}, {ARRAY} and {LINE} in the product netlist")
    if branch_modules:
        per_branch = max(hierarchy_flops(name, stat, kinds) for name in branch_modules)
        print(f"  flip-flops of one branch   {per_branch:>12}   limit {FLOPS_PER_BRANCH}   "
              f"{word(per_branch <= FLOPS_PER_BRANCH)}")
    if array_modules:
        branches = sum(stat[name]["submodules"].get(branch, 0)
                       for name in array_modules for branch in branch_modules)
        if branches != args.branches:
            raise Missing(f"{args.branches} branches in the array (found {branches})")
        array_flops = sum(hierarchy_flops(name, stat, kinds) for name in array_modules)
        line_flops = 0
        feed_flops = 0
        for name in line_modules:
            for cell, instance in netlist[name]:
                if kinds.get(cell) == "flop":
                    if instance.startswith(LINE_REGISTER + "["):
                        line_flops += 1
                    else:
                        feed_flops += 1
        if line_modules and line_flops == 0:
            raise Missing(f"the register {LINE_REGISTER} in {LINE}")
        print(f"  flip-flops of the array    {array_flops:>12,}")
        if line_modules:
            print(f"  flip-flops of the line     {line_flops:>12,}   "
                  f"({feed_flops} more in its feed, outside the array)")
            per_branch_array = (array_flops + line_flops) / branches
            print(f"  array per branch           {per_branch_array:>12.2f}   limit {FLOPS_PER_BRANCH}   "
                  f"{word(per_branch_array <= FLOPS_PER_BRANCH)}")
        else:
            print(f"  array per branch           {array_flops / branches:>12.2f}   "
                  "without the shift line, which is not in this run")
    elif not branch_modules:
        print("  no correlator branch in this run")
    print()

    # Setup timing
    log = timing.log
    directory = timing.folder
    slack = need(log.get("flow_slack"), "the slack of FLOW-040")
    if abs(log["flow_period"] - 1000.0 / CLOCK_MHZ) > 0.006:
        raise Missing(f"a clock of {CLOCK_MHZ} MHz in the constraints (found {log['flow_period']} ns)")
    start, end = need(log.get("flow_path"), "the latest path of FLOW-046")
    basis = "timing of the whole" if log["flow_whole"] else "estimate of the layout"
    print(f"  setup slack, {basis:22s} {slack:+8.2f} ns   {word(slack >= 0)}")
    print(f"    latest path from {start}")
    print(f"                  to {end}")
    worst = number(need(log.get("worst slack"), "the worst slack of report_results"))
    negative = number(need(log.get("total negative slack"), "the total negative slack"))
    endpoints = log["endpoints"]
    if not endpoints:
        raise Missing("endpoints of report_checks")
    print(f"  before repair, ideal clock     {worst:+8.2f} ns   total {negative:+.1f} ns")

    # Endpoints below zero, a line for each pair of registers or ports
    late = [path for path in endpoints if path[2] < 0]
    if not late:
        print(f"    no endpoint below zero, the worst is {endpoints[0][1]} at {endpoints[0][2]:+.3f} ns")
        return
    groups = {}
    for start, end, path_slack in late:
        key = (bus(start), bus(end))
        count, worst_slack = groups.get(key, (0, 0.0))
        groups[key] = (count + 1, min(worst_slack, path_slack))
    more = " or more" if len(late) == len(endpoints) else ""
    print(f"    {len(late)}{more} endpoints below zero, by start and end (worst slack, endpoints):")
    ranked = sorted(groups.items(), key=lambda item: item[1][1])
    for (start, end), (count, worst_slack) in ranked[:SHOWN_PATHS]:
        print(f"      {worst_slack:+7.3f} {count:4d}  {start} -> {end}")
    if len(ranked) > SHOWN_PATHS:
        print(f"      and {len(ranked) - SHOWN_PATHS} more pairs in {directory / 'synth.log'}")


def bus(name):
    """Register or port name without its pin, cell tag and bit index."""
    name = re.sub(r"/[A-Z_]+$", "", name)
    name = re.sub(r"\$_\w+$", "", name)
    return re.sub(r"(\[\d+\])+$", "", name)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--timing", required=True, help="folder of the run without kept modules")
    parser.add_argument("--counts", required=True, help="folder of the run with kept modules")
    parser.add_argument("--top", required=True)
    parser.add_argument("--branches", required=True, type=int)
    parser.add_argument("--lib", required=True, action="append", help="Liberty file, once each")
    args = parser.parse_args()
    try:
        report(args)
    except Missing as missing:
        print(f"synth_report: cannot find {missing}", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
