#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the repository and run its test."""

import argparse
import csv
import os
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
ACTIVE = os.path.join(ROOT, "dv", "mutants", "active_units.txt")
COPIED = ["rtl", "dv", "formal", "lint", "tools", "Makefile"]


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
    """Layout build list, formal build list and top of the engine that holds the row's file."""
    if row["file"].startswith("rtl/trk/"):
        return "rtl/trk_pnr.f", "rtl/trk_formal.f", "mrj_trk_top"
    return "rtl/pnr.f", "rtl/formal.f", "mrj_top"


def prove_equivalent(row, copy):
    """Prove the mutated module equal to the original with eqy on the formal build."""
    module = os.path.splitext(os.path.basename(row["file"]))[0]
    work = os.path.join(copy, "build", "equivalence")
    os.makedirs(work, exist_ok=True)
    sections = []
    for name, base in (("gold", ROOT), ("gate", copy)):
        defines, sources = build_sources(base, build_of(row)[1])
        sections.append(f"[{name}]\nread_slang -D SYNTHESIS {' '.join(defines)} "
                        f"{' '.join(sources)} --top {module}\n"
                        f"prep -top {module}\n")
    config = os.path.join(work, "mutant.eqy")
    with open(config, "w") as handle:
        handle.write("\n".join(sections) + "\n[strategy simple]\nuse sat\ndepth 5\n")
    try:
        result = subprocess.run(["eqy", "-f", "-d", os.path.join(work, "run"), config], cwd=work,
                                capture_output=True, text=True, timeout=600)
    except subprocess.TimeoutExpired:
        return False
    return result.returncode == 0 and "DONE (PASS" in result.stdout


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
    layout_list, _, top = build_of(row)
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
    elif row["file"].startswith("rtl/trk/"):
        # eqy passed a tracking mutant that a test later showed to differ
        verdict = "survived"
    elif prove_equivalent(row, copy):
        verdict = "proved equivalent"
    else:
        verdict = "survived"
    return row, verdict, output.strip().splitlines()[-1] if output.strip() else ""


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "mutants"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--python", default=sys.executable)
    parser.add_argument("--units", default="", help="comma-separated units to run instead of the active ones")
    options = parser.parse_args()

    with open(TABLE) as handle:
        rows = list(csv.DictReader(handle, delimiter="\t"))
    units = set(options.units.split(",")) if options.units else active_units()
    # The copies run with their own folder as the working folder
    options.build = os.path.abspath(options.build)
    chosen = [row for row in rows if row["unit"] in units]
    waived = {row["id"] for row in rows if row.get("waiver")}
    if not chosen:
        print("no active mutants")
        print("0 passed, 1 failed")
        return 1

    os.makedirs(options.build, exist_ok=True)
    failures = 0
    with ThreadPoolExecutor(max_workers=options.jobs) as pool:
        for row, verdict, last in pool.map(lambda r: run_mutant(r, options.build, options.python), chosen):
            print(f"{row['id']} {row['unit']:8} {row['file']}:{row['line']} {verdict} ({row['test']})")
            if not verdict.startswith(("killed", "proved")) and row["id"] not in waived:
                failures += 1
    print(f"mutants: {len(chosen) - failures} killed or proved equivalent, {failures} not killed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
