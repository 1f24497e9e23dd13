#!/usr/bin/env python3
"""Release figures of make pnr, from the reports of the layout flow on laypnr and of eqcheck."""

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("slow", "fast")
CHECKS = ("setup", "hold")
REPORTS = "reports/ihp-sg13g2/mrj_pnr/base"
ROUTE_LOG = "logs/ihp-sg13g2/mrj_pnr/base/5_2_route.log"

ENDPOINT = re.compile(r"^\S.*?\s+-?\d+\.\d+\s+-?\d+\.\d+\s+(-?\d+\.\d+) \((MET|VIOLATED)\)$")
LISTING = re.compile(r"^((max_delay/setup|min_delay/hold) group \S+|Required\s+Actual|"
                     r"Endpoint\s+Delay\s+Delay\s+Slack|-+|No paths found\.)$")
ROUTER_COUNT = re.compile(r"\[INFO DRT-0199\]\s+Number of violations = (\d+)")


class Missing(Exception):
    pass


def read(path):
    if not path.is_file():
        raise Missing(f"file {path}")
    return path.read_text(errors="replace")


def signoff_figures(path):
    figures = {}
    for number, line in enumerate(read(path).splitlines(), 1):
        words = line.split()
        if len(words) != 2 or not re.fullmatch(r"-?[\d.]+", words[1]):
            raise Missing(f"a meaning for {path}:{number} '{line}'")
        figures[words[0]] = float(words[1])
    for key in ("cells", "macros", "die_area", "signal_nets", "unrouted_nets"):
        if key not in figures:
            raise Missing(f"{key} in {path}")
    return figures


def worst_slack(path):
    """Worst slack of a report_checks -format end listing; every line must be understood."""
    slacks = []
    for number, line in enumerate(read(path).splitlines(), 1):
        line = line.strip()
        if not line or LISTING.match(line):
            continue
        found = ENDPOINT.match(line)
        if not found:
            raise Missing(f"a meaning for {path}:{number} '{line}'")
        slacks.append(float(found.group(1)))
    if not slacks:
        raise Missing(f"endpoints in {path}")
    return min(slacks)


def drc_count(report_path, log_path):
    """Violations in the router's final report, which must agree with the last count in its log."""
    listed = sum(1 for line in read(report_path).splitlines()
                 if re.match(r"^\s*violation type:", line, re.IGNORECASE))
    counts = ROUTER_COUNT.findall(read(log_path))
    if not counts:
        raise Missing(f"the violation count in {log_path}")
    if int(counts[-1]) != listed:
        raise Missing(f"the same count in {report_path} ({listed}) and {log_path} ({counts[-1]})")
    return listed


def wiring_faults(path):
    found = re.findall(r"^wiring_faults (\d+)$", read(path), re.MULTILINE)
    if len(found) != 1:
        raise Missing(f"the wiring fault count in {path}")
    return int(found[0])


def equivalence(folder):
    code = read(folder / "eqcheck.rc").strip()
    verdicts = [line.split("Verdict:", 1)[1].strip()
                for line in read(folder / "eqcheck.txt").splitlines() if "Verdict:" in line]
    if not code.isdigit() or not verdicts or not verdicts[-1]:
        raise Missing(f"the exit code and verdict of eqcheck in {folder}")
    return int(code), verdicts[-1]


def write_job(path, stages, libs):
    # eqcheck refuses inputs in its working folder, so they sit one folder below
    lines = [
        "input_paths:",
        "  - ['in/ref.v', 'in/ref.v.boxes']",
        "  - ['in/routed.v', 'in/ref.v.boxes']",
        "verilog_design1_top: 'mrj_top'",
        "verilog_design2_top: 'mrj_top'",
        "liberty_files: [" + ", ".join(f"'{Path(lib).resolve()}'" for lib in libs) + "]",
        "mode: replace",
        "golden_x: dont_care",
        "coarse_cells: true",
        "clock: ['clk_i']",
        f"hints: ['{Path(stages).resolve()}']",
        "report_json: 'eqcheck.json'",
        "log_file: 'eqcheck.log'",
        "budget_wall_s: 3600",
    ]
    Path(path).write_text("\n".join(lines) + "\n")


def report(flow, equiv):
    reports = flow / REPORTS
    design = signoff_figures(reports / "6_signoff.rpt")
    faults = wiring_faults(flow / "wiring.log")
    drc = drc_count(reports / "5_route_drc.rpt", flow / ROUTE_LOG)
    slacks = {(check, corner): worst_slack(reports / f"6_{check}_{corner}.rpt")
              for check in CHECKS for corner in CORNERS}
    code, verdict = equivalence(equiv)

    misses = []

    def row(name, shown, passed=None):
        tag = "" if passed is None else ("PASS" if passed else "MISS")
        print(f"{name:<30} {shown:>16}  {tag}")
        if passed is False:
            misses.append(name)

    row("Cells (no fillers)", f"{int(design['cells']):,}")
    row("SRAM macros", f"{int(design['macros'])}")
    row("Die area (mm2)", f"{design['die_area'] / 1e6:.3f}")
    nets = int(design["signal_nets"])
    unrouted = int(design["unrouted_nets"])
    row("Routed signal nets", f"{nets - unrouted:,} of {nets:,}", unrouted == 0)
    row("Wiring opens and faults", f"{faults}", faults == 0)
    row("Router DRC violations", f"{drc}", drc == 0)
    for (check, corner), slack in slacks.items():
        row(f"Worst {check} slack, {corner} (ns)", f"{slack:+.2f}", slack >= 0)
    row("Equivalence with the RTL", f"exit {code}", code == 0)
    print(f"eqcheck: {verdict}")
    return misses


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--flow", type=Path, help="WORK_HOME of the layout flow")
    parser.add_argument("--equiv", type=Path, help="folder of the eqcheck run")
    parser.add_argument("--write-job", type=Path, help="write the eqcheck job and stop")
    parser.add_argument("--stages", help="synthesis stages, as hints for eqcheck")
    parser.add_argument("libs", nargs="*", help="Liberty files for eqcheck")
    args = parser.parse_args()

    if args.write_job:
        if not args.stages or not args.libs:
            parser.error("--write-job needs --stages and the Liberty files")
        write_job(args.write_job, args.stages, args.libs)
        return 0
    if not args.flow or not args.equiv:
        parser.error("--flow and --equiv are needed")
    try:
        misses = report(args.flow, args.equiv)
    except Missing as missing:
        print(f"pnr: cannot find {missing}", file=sys.stderr)
        return 1
    if misses:
        print(f"pnr: {len(misses)} targets missed: {', '.join(misses)}", file=sys.stderr)
        return 1
    print("pnr: all targets met")
    return 0


if __name__ == "__main__":
    sys.exit(main())
