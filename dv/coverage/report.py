#!/usr/bin/env python3
"""Merge the coverage files of the test runs and report line, branch and cover point figures of rtl/."""

import argparse
import collections
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv"))

import run as runner  # noqa: E402

POINT = re.compile(r"C '((?:\x01[^\x01\x02']+\x02[^\x01\x02']*)+)' (\d+)")
KINDS = {
    "line": {"block", "if", "else", "elsif", "case"},
    "branch": {"if", "else", "cond_then", "cond_else"},
}


class CoverageError(Exception):
    pass


def read_points(path):
    """Every point of a coverage file as (fields, count); any other line is an error."""
    with open(path, errors="replace") as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            match = POINT.fullmatch(line)
            if not match:
                raise CoverageError(f"{path}:{number}: line not understood")
            fields = dict(item.split("\x02") for item in match.group(1).split("\x01")[1:])
            kind, label = fields.get("t"), fields.get("o")
            if "f" not in fields or "l" not in fields or not (kind == "user" or label in KINDS.get(kind, ())):
                raise CoverageError(f"{path}:{number}: point of type {kind} and kind {label} not expected")
            yield fields, int(match.group(2))


def line_set(text):
    lines = set()
    for part in filter(None, text.split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_exclusions(path):
    """Excluded lines per file, the inner lines of excluded blocks, and each entry with its lines."""
    excluded = collections.defaultdict(set)
    inner = collections.defaultdict(set)
    entries = []
    with open(path) as handle:
        rows = [(n, raw.strip()) for n, raw in enumerate(handle, 1) if raw.strip() and not raw.startswith("#")]
    for number, row in rows:
        parts = [part.strip() for part in row.split(" | ")]
        if len(parts) != 3 or not all(parts):
            raise CoverageError(f"{path}:{number}: expected 'file | text | reason'")
        name, text, reason = parts
        with open(os.path.join(ROOT, name), errors="replace") as handle:
            source = [line.split("//")[0] for line in handle.read().splitlines()]
        lines = set()
        for start in [index for index, content in enumerate(source) if text in content]:
            last = start
            if re.search(r"\bbegin\s*(:\s*\w+)?\s*$", source[start]):
                depth = 0
                for last in range(start, len(source)):
                    for token in re.findall(r"\b(?:begin|end)\b", source[last]):
                        depth += 1 if token == "begin" else -1
                    if depth == 0:
                        break
                if depth:
                    raise CoverageError(f"{name}:{start + 1}: no end closes the block")
            lines.update(range(start + 1, last + 2))
            inner[name].update(range(start + 2, last + 2))
        if not lines:
            raise CoverageError(f"{path}:{number}: no line of {name} contains '{text}'")
        excluded[name] |= lines
        entries.append((name, sorted(lines), reason))
    return excluded, inner, entries


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "coverage"))
    parser.add_argument("--only", default="", help="comma-separated name patterns, as for dv/run.py")
    parser.add_argument("--exclusions", default=os.path.join(ROOT, "dv", "coverage", "exclusions.txt"))
    parser.add_argument("--min-line", type=float, default=90.0)
    parser.add_argument("--min-branch", type=float, default=90.0)
    options = parser.parse_args()
    build = os.path.abspath(options.build)
    problems = []

    # Coverage file of every run, checked line by line because the merge passes lines it does not understand
    data = []
    for test in runner.load_tests(options.only):
        for seed in runner.run_seeds(test, "verilator"):
            path = os.path.join(build, "tests", f"{test['name']}.s{seed}", "coverage.dat")
            if os.path.exists(path):
                data.append(path)
            elif test.get("known_issue"):
                print(f"coverage: {test['name']}.s{seed} is a known issue and left no coverage file")
            else:
                problems.append(f"{os.path.relpath(path, ROOT)} is missing")
    try:
        for path in data:
            for _ in read_points(path):
                pass
        if not data:
            raise CoverageError("no coverage file to merge")
        merged = os.path.join(build, "merged.dat")
        for command in (["--write", merged] + data, ["--annotate", os.path.join(build, "annotated"), merged]):
            result = subprocess.run(["verilator_coverage"] + command, cwd=ROOT, capture_output=True, text=True)
            if result.returncode != 0:
                raise CoverageError(f"verilator_coverage {command[0]} failed: {result.stdout}{result.stderr}")
        points = collections.Counter()
        spans = collections.defaultdict(set)
        for fields, count in read_points(merged):
            name = os.path.normpath(os.path.relpath(fields["f"], ROOT) if os.path.isabs(fields["f"]) else fields["f"])
            if name.startswith("rtl" + os.sep):
                key = (name, int(fields["l"]), fields.get("n", ""), fields["t"], fields["o"])
                points[key] += count
                spans[key] |= line_set(fields.get("S", ""))
        excluded, inner, entries = read_exclusions(options.exclusions)
    except (CoverageError, OSError, ValueError) as error:
        for problem in problems + [str(error)]:
            print(f"coverage: {problem}")
        print("coverage: FAILED")
        return 1

    # Lines and arms after the exclusions; an implicit else has no lines and goes with an excluded block
    lines = collections.defaultdict(collections.Counter)
    arms, covers = {}, {}
    measured = set()
    for key, count in points.items():
        name, line, _, kind, label = key
        if kind == "user":
            covers[key] = count
            continue
        for number in spans[key]:
            measured.add((name, number))
            if number in excluded[name]:
                if count:
                    problems.append(f"{name}:{number} is excluded but was reached")
            else:
                lines[name][number] += count
        if label != "block":
            dropped = spans[key] <= excluded[name] if spans[key] else line in inner[name]
            if not dropped:
                arms[key] = count
            elif count:
                problems.append(f"{name}:{line} {label} arm is excluded but was reached")
    for name, hits, _ in entries:
        if not any((name, number) in measured for number in hits) and not any(
                key[0] == name and key[1] in hits for key in covers):
            problems.append(f"the exclusion of {name}:{hits[0]} names no measured line or cover point")

    # Figures per file, unit and in total
    files = sorted(set(lines) | {key[0] for key in arms})
    table = {}
    for name in files:
        file_arms = [count for key, count in arms.items() if key[0] == name]
        table[name] = (sum(1 for c in lines[name].values() if c), len(lines[name]),
                       sum(1 for c in file_arms if c), len(file_arms))
    units = collections.defaultdict(lambda: [0, 0, 0, 0])
    for name in files:
        units[name.split(os.sep)[1]] = [a + b for a, b in zip(units[name.split(os.sep)[1]], table[name])]
    total = [sum(tally[i] for tally in units.values()) for i in range(4)]

    def row(label, tally):
        return (f"{label:40} {tally[0]:5}/{tally[1]:<5} {percent(tally[0], tally[1]):5.1f}%"
                f"   {tally[2]:5}/{tally[3]:<5} {percent(tally[2], tally[3]):5.1f}%")

    header = f"{'':40} {'lines':>18}   {'branches':>18}"
    summary = [header] + [row(unit, units[unit]) for unit in sorted(units)] + [row("total", total)]

    # Cover points, each hit at least once unless its line is excluded
    cover_lines = []
    for key, count in sorted(covers.items()):
        name, line, _, _, label = key
        state = "hit" if count else ("excluded" if line in excluded[name] else "MISSED")
        cover_lines.append(f"{state:8} {name}:{line} {label} ({count})")
        if state == "MISSED":
            problems.append(f"cover point {label} at {name}:{line} was never hit")

    # Missed lines and arms with their source text
    missed = []
    for name in files:
        with open(os.path.join(ROOT, name), errors="replace") as handle:
            source = handle.read().splitlines()
        missed += [f"{name}:{n}: line: {source[n - 1].strip()}" for n in sorted(lines[name]) if not lines[name][n]]
        missed += [f"{name}:{k[1]}: {k[4]} arm: {source[k[1] - 1].strip()}"
                   for k in sorted(arms) if k[0] == name and not arms[k]]
    excluded_text = [f"{name}:{','.join(map(str, hits))}: {reason}" for name, hits, reason in entries]
    with open(os.path.join(build, "report.txt"), "w") as handle:
        sections = [summary, [header] + [row(name, table[name]) for name in files], ["Excluded"] + excluded_text,
                    ["Cover points"] + cover_lines, ["Missed"] + missed]
        handle.write("\n\n".join("\n".join(section) for section in sections) + "\n")

    print("\n".join(summary))
    print(f"coverage: {len(data)} coverage files merged, {sum(len(h) for _, h, _ in entries)} lines excluded, "
          f"{sum(1 for c in covers.values() if c)} of {len(covers)} cover points hit")
    print(f"coverage: files, exclusions, cover points and missed lines in {os.path.relpath(build, ROOT)}/report.txt")
    below = [unit for unit, t in sorted(units.items())
             if percent(t[0], t[1]) < options.min_line or percent(t[2], t[3]) < options.min_branch]
    if below:
        print(f"coverage: units below the target, listed only: {', '.join(below)}")
    if percent(total[0], total[1]) < options.min_line:
        problems.append(f"line coverage {percent(total[0], total[1]):.1f}% is below {options.min_line:.0f}%")
    if percent(total[2], total[3]) < options.min_branch:
        problems.append(f"branch coverage {percent(total[2], total[3]):.1f}% is below {options.min_branch:.0f}%")
    if not files:
        problems.append("the merged data holds no point of rtl/")
    for problem in problems:
        print(f"coverage: {problem}")
    print("coverage: FAILED" if problems else "coverage: passed")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
