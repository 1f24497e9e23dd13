#!/usr/bin/env python3
"""Merge the Verilator coverage of the test runs and report line and branch coverage of rtl/."""

import argparse
import collections
import hashlib
import json
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
EXCLUSIONS = os.path.join(ROOT, "dv", "coverage", "exclusions.txt")

# Verilator point kinds: blocks give lines only, the others are branch arms too
LINE_KINDS = {"block"}
ARM_KINDS = {
    "line": {"if", "else", "elsif", "case"},
    "branch": {"if", "else", "cond_then", "cond_else"},
}


class CoverageError(Exception):
    pass


def parse_lines(text):
    lines = set()
    for part in text.split(","):
        if not part:
            continue
        first, _, last = part.partition("-")
        if not first.isdigit() or (last and not last.isdigit()):
            raise CoverageError(f"line list '{text}' not understood")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_points(path):
    """Yield (fields, count) for every point of a Verilator coverage file."""
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, errors="replace") as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            match = pattern.match(line)
            if not match:
                raise CoverageError(f"{path}:{number}: line not understood")
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                name, separator, value = item.partition("\x02")
                if not separator:
                    raise CoverageError(f"{path}:{number}: field '{item}' not understood")
                fields[name] = value
            for name in ("f", "l", "t", "o"):
                if name not in fields:
                    raise CoverageError(f"{path}:{number}: point without '{name}'")
            yield fields, int(match.group(2))


def source_path(name):
    if os.path.isabs(name):
        name = os.path.relpath(name, ROOT)
    return os.path.normpath(name)


def collect(path):
    """Points of rtl/ keyed by file, line, column, type and kind, summed over instances and builds."""
    points = {}
    for fields, count in read_points(path):
        kind = fields["t"]
        if kind not in ("line", "branch", "user"):
            raise CoverageError(f"coverage type '{kind}' not expected")
        if kind in ARM_KINDS and fields["o"] not in ARM_KINDS[kind] | LINE_KINDS:
            raise CoverageError(f"{kind} point of kind '{fields['o']}' not expected")
        name = source_path(fields["f"])
        if not name.startswith("rtl" + os.sep):
            continue
        key = (name, int(fields["l"]), fields.get("n", ""), kind, fields["o"])
        entry = points.setdefault(key, {"count": 0, "lines": parse_lines(fields.get("S", ""))})
        entry["count"] += count
        entry["lines"] |= parse_lines(fields.get("S", ""))
    return points


def read_exclusions(path):
    """Entries of 'file | text of the line | reason'; each must name an existing line."""
    entries = []
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.strip()
            if not line or line.startswith("#"):
                continue
            parts = [part.strip() for part in line.split(" | ")]
            if len(parts) != 3 or not all(parts):
                raise CoverageError(f"{path}:{number}: expected 'file | text | reason'")
            entries.append((number, *parts))
    return entries


def block_end(source, first):
    """Last line of the begin-end block that line first (1-based) opens at its end."""
    depth = 1
    for index in range(first, len(source)):
        for token in re.findall(r"\b(?:begin|end)\b", source[index].split("//")[0]):
            depth += 1 if token == "begin" else -1
            if depth == 0:
                return index + 1
    raise CoverageError(f"no end closes the block at line {first}")


def match_exclusions(entries):
    """Excluded lines per file, and the inner lines of excluded blocks."""
    excluded = collections.defaultdict(set)
    inner = collections.defaultdict(set)
    used = []
    for number, name, text, reason in entries:
        full = os.path.join(ROOT, name)
        if not os.path.exists(full):
            raise CoverageError(f"exclusion at line {number}: {name} does not exist")
        with open(full, errors="replace") as handle:
            source = handle.read().splitlines()
        starts = [index + 1 for index, content in enumerate(source) if text in content]
        if not starts:
            raise CoverageError(f"exclusion at line {number}: no line of {name} contains '{text}'")
        lines = set()
        for start in starts:
            last = start
            if re.search(r"\bbegin\b(\s*:\s*\w+)?\s*$", source[start - 1].split("//")[0].rstrip()):
                last = block_end(source, start)
            lines.update(range(start, last + 1))
            inner[name].update(range(start + 1, last + 1))
        excluded[name] |= lines
        used.append((number, name, sorted(lines), reason))
    return excluded, inner, used


def measure(points, excluded, inner):
    """Per-file line and arm tallies after exclusions, and the excluded items that were hit."""
    lines = collections.defaultdict(dict)
    arms = {}
    hit_excluded = set()
    for (name, line, column, kind, label), entry in points.items():
        if kind == "user":
            continue
        for number in entry["lines"]:
            if number in excluded.get(name, ()):
                if entry["count"]:
                    hit_excluded.add((name, number))
                continue
            lines[name][number] = lines[name].get(number, 0) + entry["count"]
        if label in ARM_KINDS[kind]:
            # The implicit else of an if lives on the if line, so it goes only with a whole excluded block
            if entry["lines"]:
                dropped = entry["lines"] <= excluded.get(name, set())
            else:
                dropped = line in inner.get(name, ())
            if dropped:
                if entry["count"]:
                    hit_excluded.add((name, line))
                continue
            arms[(name, line, column, kind, label)] = entry["count"]
    return lines, arms, hit_excluded


def file_digest(name):
    with open(os.path.join(ROOT, name), "rb") as handle:
        return hashlib.sha256(handle.read()).hexdigest()


def unit_of(name):
    parts = name.split(os.sep)
    return parts[1] if len(parts) > 2 else "(rtl)"


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "coverage"))
    parser.add_argument("--exclusions", default=EXCLUSIONS)
    parser.add_argument("--min-line", type=float, default=90.0)
    parser.add_argument("--min-branch", type=float, default=90.0)
    options = parser.parse_args()
    build = os.path.abspath(options.build)
    problems = []

    # Data files of the runs
    summary_path = os.path.join(build, "runs.json")
    if not os.path.exists(summary_path):
        print(f"coverage: {summary_path} is missing, so no test ran")
        print("coverage: FAILED")
        return 1
    with open(summary_path) as handle:
        summary = json.load(handle)
    runs = summary["runs"]

    # Line numbers in the data are those of the sources the runs were built from
    changed = sorted(name for name, digest in summary.get("sources", {}).items()
                     if not os.path.exists(os.path.join(ROOT, name)) or file_digest(name) != digest)
    if changed or not summary.get("sources"):
        problems.append("rtl/ changed since the runs started: " + (", ".join(changed) or "no record"))
    data = []
    for run in runs:
        if run["status"] == "PASS" and os.path.exists(run["data"]):
            data.append(run["data"])
        elif run["status"] == "KNOWN":
            print(f"coverage: {run['name']} is a known failure, its data is not merged")
        else:
            problems.append(f"{run['name']}: no coverage data ({run['reason'] or 'file missing'})")
    if not data:
        problems.append("no coverage data at all")
        for problem in problems:
            print(f"coverage: {problem}")
        print("coverage: FAILED")
        return 1

    # Merge, annotate and measure; the merge passes lines it does not understand, so each input is read first
    try:
        for path in data:
            for _ in read_points(path):
                pass
    except CoverageError as error:
        print(f"coverage: {error}")
        print("coverage: FAILED")
        return 1
    merged = os.path.join(build, "merged.dat")
    result = subprocess.run(["verilator_coverage", "--write", merged] + data, cwd=ROOT,
                            capture_output=True, text=True)
    if result.returncode != 0 or not os.path.exists(merged):
        print(result.stdout + result.stderr)
        print("coverage: verilator_coverage could not merge the data")
        print("coverage: FAILED")
        return 1
    result = subprocess.run(["verilator_coverage", "--annotate", os.path.join(build, "annotated"), "--annotate-all",
                             merged], cwd=ROOT, capture_output=True, text=True)
    if result.returncode != 0:
        problems.append("verilator_coverage could not annotate the sources")

    try:
        points = collect(merged)
        excluded, inner, used = match_exclusions(read_exclusions(options.exclusions))
    except (CoverageError, OSError) as error:
        print(f"coverage: {error}")
        print("coverage: FAILED")
        return 1
    if not points:
        print("coverage: the merged data holds no point of rtl/")
        print("coverage: FAILED")
        return 1
    lines, arms, hit_excluded = measure(points, excluded, inner)
    for name, number in sorted(hit_excluded):
        problems.append(f"{name}:{number} is excluded but was reached")
    measured = {(key[0], number) for key, entry in points.items() if key[3] != "user" for number in entry["lines"]}
    for number, name, hits, _ in used:
        if not any((name, line) in measured for line in hits):
            problems.append(f"exclusion at line {number} names no measured line of {name}")

    # Tallies per file and unit
    files = sorted(set(lines) | {key[0] for key in arms})
    table = {}
    for name in files:
        hit_lines = sum(1 for count in lines[name].values() if count)
        file_arms = [count for key, count in arms.items() if key[0] == name]
        table[name] = (hit_lines, len(lines[name]), sum(1 for c in file_arms if c), len(file_arms))
    units = collections.OrderedDict()
    for name in files:
        tally = units.setdefault(unit_of(name), [0, 0, 0, 0])
        for index, value in enumerate(table[name]):
            tally[index] += value
    total = [sum(t[i] for t in units.values()) for i in range(4)]

    def row(label, tally):
        line_hit, line_all, arm_hit, arm_all = tally
        line_text = f"{percent(line_hit, line_all):6.1f}%" if line_all else "      -"
        arm_text = f"{percent(arm_hit, arm_all):6.1f}%" if arm_all else "      -"
        return f"{label:36} {line_hit:5}/{line_all:<5} {line_text}   {arm_hit:5}/{arm_all:<5} {arm_text}"

    header = f"{'':36} {'lines':>19}   {'branches':>19}"
    report = [header]
    report += [row(unit, tally) for unit, tally in units.items()]
    report.append(row("total", total))
    details = [header] + [row(name, table[name]) for name in files]

    # Sources without a single counter, such as purely structural modules
    unmeasured = []
    for folder, _, names in os.walk(os.path.join(ROOT, "rtl")):
        for base in sorted(names):
            name = os.path.relpath(os.path.join(folder, base), ROOT)
            if base.endswith((".sv", ".v")) and name not in files:
                unmeasured.append(name)
    details += [f"{name:36} no counters" for name in sorted(unmeasured)]

    # Missed lines and arms, with their source text
    sources = {}

    def text_of(name, number):
        if name not in sources:
            with open(os.path.join(ROOT, name), errors="replace") as handle:
                sources[name] = handle.read().splitlines()
        content = sources[name]
        return content[number - 1].strip() if 0 < number <= len(content) else ""

    missed = []
    for name in files:
        for number in sorted(n for n, c in lines[name].items() if not c):
            missed.append(f"{name}:{number}: line: {text_of(name, number)}")
        for key in sorted(k for k, c in arms.items() if k[0] == name and not c):
            missed.append(f"{name}:{key[1]}: {key[4]} arm: {text_of(name, key[1])}")
    covers = sorted((k, e["count"]) for k, e in points.items() if k[3] == "user")
    cover_lines = [f"{'hit' if count else 'MISSED':6} {k[0]}:{k[1]}: {k[4]} ({count})" for k, count in covers]

    excluded_lines = [f"{name}:{','.join(map(str, hits))}: {reason}" for _, name, hits, reason in used]
    with open(os.path.join(build, "report.txt"), "w") as handle:
        handle.write("\n".join(report + [""] + details + [""] + ["Excluded"] + excluded_lines
                               + [""] + ["Cover properties"] + cover_lines + [""] + ["Missed"] + missed) + "\n")

    print("\n".join(report))
    print(f"coverage: {len(data)} data files merged, {sum(len(h) for _, _, h, _ in used)} lines excluded,"
          f" {sum(1 for _, c in covers if c)}/{len(covers)} cover properties hit")
    if unmeasured:
        print(f"coverage: no counters in {', '.join(sorted(unmeasured))}")
    print(f"coverage: files, exclusions, covers and missed lines in {os.path.join(build, 'report.txt')}")
    print(f"coverage: annotated sources in {os.path.join(build, 'annotated')}")
    below = [unit for unit, t in units.items()
             if percent(t[0], t[1]) < options.min_line or percent(t[2], t[3]) < options.min_branch]
    if below:
        print(f"coverage: units below the target: {', '.join(below)}")

    line_total, arm_total = percent(total[0], total[1]), percent(total[2], total[3])
    if line_total < options.min_line:
        problems.append(f"line coverage {line_total:.1f}% is below {options.min_line:.0f}%")
    if arm_total < options.min_branch:
        problems.append(f"branch coverage {arm_total:.1f}% is below {options.min_branch:.0f}%")
    for problem in problems:
        print(f"coverage: {problem}")
    print("coverage: FAILED" if problems else "coverage: passed")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
