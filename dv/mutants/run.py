#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the repository and run its test."""

import argparse
import csv
import os
import re
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
ACTIVE = os.path.join(ROOT, "dv", "mutants", "active_units.txt")
COPIED = ["rtl", "dv", "formal", "lint", "tools", "Makefile"]
PROOF_TIMEOUT_S = 900


def active_units():
    with open(ACTIVE) as handle:
        return {line.split("#")[0].strip() for line in handle if line.split("#")[0].strip()}


def words(text):
    """A line with its white space folded, as the table compares lines."""
    return " ".join(text.split())


def previous_line(lines, number):
    """Words of the nearest non-blank line above line number (1-based)."""
    index = number - 2
    while index >= 0 and not lines[index].strip():
        index -= 1
    return words(lines[index]) if index >= 0 else ""


def build_sources(base, listing):
    """Defines and absolute source paths of a file list, nested lists included."""
    defines, sources = [], []
    with open(os.path.join(base, listing)) as handle:
        for item in handle.read().split():
            if item.startswith("+define+"):
                defines.append("-D " + item[len("+define+"):])
            elif item.startswith("+incdir+"):
                defines.append("-I " + os.path.join(base, item[len("+incdir+"):]))
            elif item.endswith(".f"):
                more_defines, more_sources = build_sources(base, item)
                defines += more_defines
                sources += more_sources
            elif item != "-f":
                sources.append(os.path.join(base, item))
    return defines, sources


def build_of(row):
    """Layout build list and top of the engine that holds the row's file."""
    if row["file"].startswith("rtl/trk/"):
        return "rtl/trk_pnr.f", "mrj_trk_top"
    return "rtl/pnr.f", "mrj_top"


def expand(text, roots):
    """Fill a proof file's placeholders: @GOLD@ and @GATE@ are the two trees,
    @GOLD:list.f@ and @GATE:list.f@ the defines and sources of a build list."""
    def listing(match):
        defines, sources = build_sources(roots[match.group(1)], match.group(2))
        return " ".join(defines + sources)
    text = re.sub(r"@(GOLD|GATE):([^@]+)@", listing, text)
    return text.replace("@GOLD@", roots["GOLD"]).replace("@GATE@", roots["GATE"])


def prove_equivalent(row, copy):
    """Run the row's equivalence proof: eqy on the unmutated tree (gold) and the copy (gate)."""
    source = os.path.join(ROOT, "dv", "mutants", "proofs", row["proof"])
    work = os.path.join(copy, "build", "equivalence")
    os.makedirs(work, exist_ok=True)
    with open(source) as handle:
        text = expand(handle.read(), {"GOLD": ROOT, "GATE": copy})
    config = os.path.join(work, "mutant.eqy")
    with open(config, "w") as handle:
        handle.write(text)
    try:
        result = subprocess.run(["eqy", "-f", "-d", os.path.join(work, "run"), config], cwd=work,
                                capture_output=True, text=True, timeout=PROOF_TIMEOUT_S)
    except subprocess.TimeoutExpired:
        return "proof time-out"
    if result.returncode == 0 and "DONE (PASS" in result.stdout:
        return "proved equivalent"
    return "proof failed"


def run_mutant(row, build, python):
    copy = os.path.join(build, row["id"])
    shutil.rmtree(copy, ignore_errors=True)
    os.makedirs(copy)
    for item in COPIED:
        source = os.path.join(ROOT, item)
        target = os.path.join(copy, item)
        if os.path.isdir(source):
            shutil.copytree(source, target, ignore=shutil.ignore_patterns("__pycache__"))
        else:
            shutil.copy2(source, target)

    path = os.path.join(copy, row["file"])
    with open(path) as handle:
        lines = handle.readlines()
    number = int(row["line"])
    old = words(row["old"])
    # Edits above the line move it and formatting may realign it, so the line
    # is found by its words; one whose text stands more than once is told
    # apart by the line above it
    matches = [i + 1 for i, text in enumerate(lines) if words(text) == old]
    context = words(row.get("context", ""))
    if len(matches) > 1 and context:
        matches = [m for m in matches if previous_line(lines, m) == context]
    if not matches:
        return row, "line gone", ""
    number = min(matches, key=lambda candidate: abs(candidate - number))
    indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    with open(path, "w") as handle:
        handle.writelines(lines)

    # A mutant that does not build is no kill; it leaves the table instead
    # Both front ends of the lint step must take it, as they take every build
    layout_list, top = build_of(row)
    for command in (["verilator", "--lint-only", "-Wno-fatal", "-f", layout_list, "--top-module", top],
                    ["slang", "-q", "-f", layout_list, "--top", top]):
        build_check = subprocess.run(command, cwd=copy, capture_output=True, text=True)
        if build_check.returncode != 0:
            text = (build_check.stderr + build_check.stdout).strip()
            return row, "build error", text.splitlines()[0] if text else ""

    # The tracking engine's top-level tests are long, so its rows run one seed of each test
    first_seed = ["--first-seed"] if row["file"].startswith("rtl/trk/") else []
    result = subprocess.run(
        [python, os.path.join(copy, "dv", "run.py"), "--only", row["test"].replace("|", ","), "--jobs", "1", *first_seed,
         "--build", os.path.join(copy, "build", "tests")],
        cwd=copy, capture_output=True, text=True)
    output = result.stdout + result.stderr
    # Only a failure seen by the testbench or the simulator is a kill. A known
    # issue that fails as its entry states prints KNOWN, not FAIL, so it kills nothing.
    failed = "\n".join(line for line in result.stdout.splitlines() if line.startswith("FAIL "))
    if "wall-clock time-out" in failed:
        verdict = "time-out"
    elif "no simulator command" in failed:
        verdict = "not run"
    elif "testbench reported a failure" in failed or "exit code" in failed:
        verdict = "killed"
    elif "prep failed" in failed:
        # The unmutated tests pass the same preparation in make test, so a
        # failing preparation here is the test's own check seeing the fault
        verdict = "killed by the preparation check"
    elif result.returncode != 0:
        verdict = "not run"
    elif row.get("proof"):
        # Only a row that names its own proof gets one. A proof over a whole
        # build once passed a mutant that a test later showed to differ.
        verdict = prove_equivalent(row, copy)
        if verdict != "proved equivalent":
            verdict = f"survived ({verdict})"
    else:
        verdict = "survived"
    return row, verdict, output.strip().splitlines()[-1] if output.strip() else ""


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "mutants"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--python", default=sys.executable)
    parser.add_argument("--units", default="", help="comma-separated units to run instead of the active ones")
    parser.add_argument("--ids", default="", help="comma-separated rows to run instead of the active ones")
    options = parser.parse_args()

    with open(TABLE) as handle:
        rows = list(csv.DictReader(handle, delimiter="\t"))
    if options.ids:
        wanted = set(options.ids.split(","))
        chosen = [row for row in rows if row["id"] in wanted]
    else:
        units = set(options.units.split(",")) if options.units else active_units()
        chosen = [row for row in rows if row["unit"] in units]
    # The copies run with their own folder as the working folder
    options.build = os.path.abspath(options.build)
    if not chosen:
        print("no active mutants")
        print("0 passed, 1 failed")
        return 1

    os.makedirs(options.build, exist_ok=True)
    counts = {"killed": 0, "proved equivalent": 0, "waived": 0, "not killed": 0}
    with ThreadPoolExecutor(max_workers=options.jobs) as pool:
        for row, verdict, last in pool.map(lambda r: run_mutant(r, options.build, options.python), chosen):
            waived = bool(row.get("waiver")) and not verdict.startswith(("killed", "proved"))
            shown = f"{verdict}, waived" if waived else verdict
            print(f"{row['id']} {row['unit']:11} {row['file']}:{row['line']} {shown} ({row['test']})")
            if verdict.startswith("killed"):
                counts["killed"] += 1
            elif verdict == "proved equivalent":
                counts["proved equivalent"] += 1
            elif waived:
                counts["waived"] += 1
            else:
                counts["not killed"] += 1
    skipped = len(rows) - len(chosen)
    print(f"mutants: {len(chosen)} of {len(rows)} rows run ({skipped} not run), "
          + ", ".join(f"{value} {name}" for name, value in counts.items()))
    return 1 if counts["not killed"] else 0


if __name__ == "__main__":
    sys.exit(main())
