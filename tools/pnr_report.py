#!/usr/bin/env python3
"""Release figures of make pnr, from the reports of the layout flow on laypnr and of eqcheck."""

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("slow", "fast")
CHECKS = ("setup", "hold")
REPORTS = "reports/ihp-sg13g2/mrj_pnr/base"
LOGS = "logs/ihp-sg13g2/mrj_pnr/base"
SHOWN_PATHS = 10

ENDPOINT = re.compile(r"^(.+?)\s+(-?\d+\.\d+)\s+(-?\d+\.\d+)\s+(-?\d+\.\d+) \((MET|VIOLATED)\)$")
GROUP = re.compile(r"^(max_delay/setup|min_delay/hold) group (\S+)$")
TABLE_LINES = re.compile(r"^(Required\s+Actual|Endpoint\s+Delay\s+Delay\s+Slack|-+)$")
DRC_ENTRY = re.compile(r"^\s*violation type:", re.IGNORECASE)
WIRING = re.compile(r"^wiring_faults (\d+)$", re.MULTILINE)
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
        if not words:
            continue
        if len(words) != 2:
            raise Missing(f"{path}:{number}: cannot read '{line}'")
        figures[words[0]] = float(words[1])
    for key in ("cells", "macros", "cell_area", "macro_area", "die_area", "signal_nets", "unrouted_nets"):
        if key not in figures:
            raise Missing(f"{key} in {path}")
    return figures


def endpoint_slacks(path):
    """Slack of every endpoint in a report_checks -format end listing, by path group."""
    groups = {}
    current = None
    for number, line in enumerate(read(path).splitlines(), 1):
        line = line.rstrip()
        if not line.strip() or TABLE_LINES.match(line.strip()):
            continue
        group = GROUP.match(line)
        if group:
            current = groups.setdefault(group.group(2), [])
            continue
        endpoint = ENDPOINT.match(line)
        if endpoint and current is not None:
            current.append((float(endpoint.group(4)), endpoint.group(1)))
            continue
        if line.strip() == "No paths found.":
            continue
        raise Missing(f"{path}:{number}: cannot read '{line}'")
    if not groups:
        raise Missing(f"path groups in {path}")
    return groups


def drc_count(report_path, log_path):
    """Violations in the router's final report, which must agree with the last count in its log."""
    listed = sum(1 for line in read(report_path).splitlines() if DRC_ENTRY.match(line))
    counts = ROUTER_COUNT.findall(read(log_path))
    if not counts:
        raise Missing(f"violation count in {log_path}")
    if int(counts[-1]) != listed:
        raise Missing(f"agreement of {report_path} ({listed}) with {log_path} ({counts[-1]})")
    return listed


def wiring_faults(path):
    found = WIRING.findall(read(path))
    if len(found) != 1:
        raise Missing(f"wiring fault count in {path}")
    return int(found[0])


def flow_seconds(path):
    text = read(path).strip()
    if not text.isdigit():
        raise Missing(f"run time in {path}")
    return int(text)


def equivalence(folder):
    code = read(folder / "eqcheck.rc").strip()
    if not code.isdigit():
        raise Missing(f"exit code in {folder / 'eqcheck.rc'}")
    verdict = ""
    for line in read(folder / "eqcheck.txt").splitlines():
        if "Verdict:" in line:
            verdict = line.split("Verdict:", 1)[1].strip()
    if not verdict:
        raise Missing(f"verdict in {folder / 'eqcheck.txt'}")
    return int(code), verdict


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
    misses = []

    def limit(name, good, shown):
        print(f"{name:<34} {shown:>14}  {'PASS' if good else 'MISS'}")
        if not good:
            misses.append(name)

    design = signoff_figures(reports / "6_signoff.rpt")
    faults = wiring_faults(flow / "wiring.log")
    drc = drc_count(reports / "5_route_drc.rpt", flow / LOGS / "5_2_route.log")
    timing = {}
    for corner in CORNERS:
        for check in CHECKS:
            groups = endpoint_slacks(reports / f"6_{check}_{corner}.rpt")
            slacks = [entry for entries in groups.values() for entry in entries]
            if not slacks:
                raise Missing(f"endpoints in {reports / f'6_{check}_{corner}.rpt'}")
            worst = min(slacks)[0]
            total = sum(slack for slack, _ in slacks if slack < 0)
            failing = sorted(entry for entry in slacks if entry[0] < 0)
            timing[corner, check] = (worst, total, failing)
    code, verdict = equivalence(equiv)
    seconds = flow_seconds(flow / "seconds")

    print(f"{'Cells (no fillers)':<34} {int(design['cells']):>14}")
    print(f"{'SRAM macros':<34} {int(design['macros']):>14}")
    print(f"{'Cell area (um2)':<34} {design['cell_area']:>14.0f}")
    print(f"{'Macro area (um2)':<34} {design['macro_area']:>14.0f}")
    print(f"{'Die area (mm2)':<34} {design['die_area'] / 1e6:>14.3f}")
    print(f"{'Flow run time (min)':<34} {seconds / 60:>14.1f}")
    nets = int(design["signal_nets"])
    unrouted = int(design["unrouted_nets"])
    limit("Routed signal nets", unrouted == 0, f"{nets - unrouted}/{nets}")
    limit("Wiring opens and faults", faults == 0, str(faults))
    limit("Router DRC violations", drc == 0, str(drc))
    for corner in CORNERS:
        for check in CHECKS:
            worst, total, _ = timing[corner, check]
            limit(f"{check.capitalize()} WNS / TNS {corner} (ns)", worst >= 0, f"{worst:.3f} / {total:.2f}")
    limit("Equivalence with the RTL", code == 0, f"exit {code}")
    print(f"eqcheck: {verdict}")

    for corner in CORNERS:
        for check in CHECKS:
            failing = timing[corner, check][2]
            if failing:
                print(f"\n{len(failing)} {check} endpoints fail at {corner}, the worst:")
                for slack, name in failing[:SHOWN_PATHS]:
                    print(f"  {slack:8.3f}  {name}")
                print(f"  full paths in {reports / f'6_{check}_{corner}_paths.rpt'}")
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
        print(f"pnr: missing {missing}", file=sys.stderr)
        return 1
    if misses:
        print(f"\npnr: {len(misses)} targets missed: {', '.join(misses)}", file=sys.stderr)
        return 1
    print("\npnr: all targets met")
    return 0


if __name__ == "__main__":
    sys.exit(main())
