#!/usr/bin/env python3
"""Draw RTL lines for the mutant table and pick one fault for each."""

import argparse
import csv
import os
import re
import subprocess
import sys

from run import previous_line

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
FIELDS = ["id", "unit", "kind", "file", "line", "old", "new", "test", "seed", "context", "waiver", "proof"]

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"<=(?=\s*[^=])", None),
    (r">=", ">"),
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r"(?<![<>=!-])>(?![>=])", ">="),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"(?<![+])\+(?![+:])", "-"),
    (r"(?<![-])-(?![-:>])", "+"),
    (r"~", ""),
    (r"!(?!=)", ""),
    (r"(?<![&])&(?![&])", "|"),
    (r"(?<![|])\|(?![|])", "&"),
    (r"\^", "&"),
]

CONTROL_WORDS = re.compile(
    r"state|valid|ready|idle|busy|done|first|last|start|abort|flush|count|full|empty|slot|claim|push|pop"
    r"|grant|pending|fetch|ptr|enable|_en\b|rst_ni|hold|stall|advance|wait"
)
SKIP = re.compile(r"^\s*(//|`|import|module|endmodule|input|output|parameter|localparam|typedef|logic\b|assign\s+\w+\s*=\s*'0;)")


def mutate(text):
    """Return the first operator change that applies to the line, or None."""
    for pattern, replacement in OPERATORS:
        if replacement is None:
            continue
        for match in re.finditer(pattern, text):
            before = text[:match.start()]
            # Widths and part-selects are left alone
            if before.count("[") > before.count("]"):
                continue
            return before + replacement + text[match.end():]
    return None


def candidates(unit):
    rows = []
    folder = os.path.join(ROOT, "rtl", unit)
    for name in sorted(os.listdir(folder)):
        if not name.endswith(".sv"):
            continue
        path = os.path.join(folder, name)
        in_assert = False
        with open(path) as handle:
            lines = handle.readlines()
        for number, text in enumerate(lines, start=1):
            stripped = text.strip()
            if "MRJ_ASSERT" in stripped or "MRJ_COVER" in stripped or "assert" in stripped:
                in_assert = True
            if in_assert:
                in_assert = not stripped.endswith(")") and not stripped.endswith(";")
                continue
            if not stripped or SKIP.match(text) or "$" in stripped:
                continue
            new = mutate(text.rstrip("\n"))
            if new is None:
                continue
            kind = "control" if (unit == "ctrl" or CONTROL_WORDS.search(stripped)) else "datapath"
            rows.append((os.path.relpath(path, ROOT), number, text.rstrip("\n"), new, kind,
                         previous_line(lines, number)))
    return rows


def shuffled(items, seed):
    """Order the items with shuf, seeded from a fixed byte stream."""
    source = os.path.join(ROOT, "build", "mutants", f"random.{seed}")
    os.makedirs(os.path.dirname(source), exist_ok=True)
    with open(source, "wb") as handle:
        value = seed
        for _ in range(1 << 16):
            value = (value * 6364136223846793005 + 1442695040888963407) & (2**64 - 1)
            handle.write((value >> 56).to_bytes(1, "little"))
    lines = "\n".join(str(i) for i in range(len(items))) + "\n"
    order = subprocess.run(["shuf", f"--random-source={source}"], input=lines, text=True,
                           capture_output=True, check=True).stdout.split()
    return [items[int(i)] for i in order]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", required=True, help="comma-separated units whose share is drawn now")
    parser.add_argument("--per-unit", default="", help="unit=control:datapath,... shares of the unit")
    parser.add_argument("--seed", type=int, default=20261220)
    parser.add_argument("--test", default="", help="unit=pattern|pattern,... tests that should catch each mutant")
    parser.add_argument("--refill", action="store_true",
                        help="draw the shares again for units already drawn, from lines not in the table")
    options = parser.parse_args()

    existing = []
    if os.path.exists(TABLE):
        with open(TABLE) as handle:
            existing = list(csv.DictReader(handle, delimiter="\t"))
    drawn_units = {row["unit"] for row in existing}
    shares = dict(item.split("=") for item in options.per_unit.split(",") if item)
    tests = dict(item.split("=") for item in options.test.split(",") if item)
    next_id = 1 + max([int(row["id"][1:]) for row in existing] or [0])

    new_rows = []
    for unit in options.units.split(","):
        if unit in drawn_units and not options.refill:
            print(f"{unit}: already drawn, left as it is")
            continue
        control, datapath = (int(n) for n in shares.get(unit, "2:2").split(":"))
        taken = {(row["file"], row["old"]) for row in existing}
        pool = [row for row in candidates(unit) if (row[0], row[2].strip()) not in taken]
        wanted = {"control": control, "datapath": datapath}
        for kind in ("control", "datapath"):
            picked = shuffled([row for row in pool if row[4] == kind], options.seed + next_id)[:wanted[kind]]
            for path, number, old, new, _, above in picked:
                new_rows.append({
                    "id": f"M{next_id:02d}", "unit": unit, "kind": kind, "file": path, "line": number,
                    "old": old.strip(), "new": new.strip(), "test": tests.get(unit, f"{unit}*"),
                    "seed": options.seed, "context": above,
                })
                next_id += 1

    rows = existing + new_rows
    with open(TABLE, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t")
        writer.writeheader()
        writer.writerows(rows)
    print(f"{len(new_rows)} rows added, {len(rows)} in the table")
    return 0


if __name__ == "__main__":
    sys.exit(main())
