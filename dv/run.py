#!/usr/bin/env python3
"""Run the testbenches listed in dv/**/tests.yaml and print one summary line."""

import argparse
import fnmatch
import glob
import os
import re
import shlex
import subprocess
import sys
import time

import yaml

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))

# Failure messages of a log: simulator errors and fatals (assertions included),
# compile errors, the testbenches' ERROR and TEST FAILED lines, and mismatch
# lines other than a count of zero
FAILURE = re.compile(r"^%?(error|fatal)\b|\b(error|fatal):|TEST FAILED|mismatch", re.IGNORECASE)
NO_MISMATCH = re.compile(r"\bmismatches 0\b|\b0 mismatches\b")


def check_known(entry):
    """Compile the known_failure patterns of an entry, which a known_issue needs and nothing else may have."""
    failure = entry.get("known_failure")
    if bool(entry.get("known_issue")) != bool(failure):
        raise ValueError(f"{entry['manifest']}: {entry['name']} needs known_issue and known_failure together")
    if failure is None:
        if "known_failure_verilator" in entry:
            raise ValueError(f"{entry['manifest']}: {entry['name']} has known_failure_verilator without known_issue")
        return
    # Verilator stops at the first failed assertion and words its messages its own way, so an
    # entry may state that run's failure apart
    for field, key in (("known_failure", "known_patterns"), ("known_failure_verilator", "known_patterns_verilator")):
        failure = entry.get(field, entry["known_failure"])
        if not isinstance(failure, dict) or set(failure) - {"match", "allow"} or not failure.get("match"):
            raise ValueError(f"{entry['manifest']}: {entry['name']}: {field} takes a match list and an allow list")
        try:
            entry[key] = {kind: [re.compile(text) for text in failure.get(kind, [])] for kind in ("match", "allow")}
        except (re.error, TypeError) as error:
            raise ValueError(f"{entry['manifest']}: {entry['name']}: {field} pattern: {error}")


def known_mismatch(test, text, sim):
    """Why a failed run's log departs from the failure its entry states, or an empty string when it does not."""
    lines = text.splitlines()
    failures = [line for line in lines if FAILURE.search(NO_MISMATCH.sub("", line))]
    if not failures:
        return "no failure message in the log"
    patterns = test["known_patterns_verilator" if sim == "verilator" else "known_patterns"]
    for pattern in patterns["match"]:
        if not any(pattern.search(line) for line in lines):
            return f"no line matches '{pattern.pattern}'"
    for line in failures:
        if not any(pattern.search(line) for pattern in patterns["match"] + patterns["allow"]):
            return f"failure not in known_failure: {line.strip()[:160]}"
    return ""


def load_tests(pattern, manifests=None):
    tests = []
    if not manifests:
        manifests = sorted(glob.glob(os.path.join(ROOT, "dv", "**", "tests.yaml"), recursive=True))
    for manifest in manifests:
        with open(manifest) as handle:
            entries = yaml.safe_load(handle) or []
        for entry in entries:
            entry["manifest"] = os.path.relpath(manifest, ROOT)
            check_known(entry)
            tests.append(entry)
    if pattern:
        tests = [t for t in tests if any(fnmatch.fnmatch(t["name"], p) for p in pattern.split(","))]
    return tests


def run_seeds(test, sim):
    """Seeds of a test; a Verilator run takes verilator_seeds where the test gives them."""
    if sim == "verilator" and "verilator_seeds" in test:
        return test["verilator_seeds"]
    return test.get("seeds", [1])


def expand(text, values):
    for key, value in values.items():
        text = text.replace("{" + key + "}", str(value))
    return text


def run_one(test, seed, sim, build_root, extra_args):
    name = f"{test['name']}.s{seed}"
    out = os.path.join(build_root, name)
    os.makedirs(out, exist_ok=True)
    values = {"out": out, "seed": seed, "root": ROOT}
    log_path = os.path.join(out, "sim.log")
    timeout = int(test.get("timeout_s", 600))
    start = time.time()
    with open(log_path, "w") as log:
        if test.get("prep"):
            prep = expand(test["prep"], values)
            log.write(f"# prep: {prep}\n")
            log.flush()
            try:
                result = subprocess.run(prep, shell=True, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT,
                                        timeout=timeout)
            except subprocess.TimeoutExpired:
                return name, False, f"prep time-out after {timeout} s", time.time() - start, log_path, None
            if result.returncode != 0:
                return name, False, "prep failed", time.time() - start, log_path, None
        defines = " ".join(f"+define+{d}" for d in test.get("defines", []))
        plusargs = " ".join(expand(a, values) for a in test.get("plusargs", []))
        if sim == "verilator":
            template = os.environ.get("SIM_RUN_VERILATOR")
        elif test.get("random_start"):
            template = os.environ.get("SIM_RUN_RANDOM")
        else:
            template = os.environ.get("SIM_RUN")
        if not template:
            return name, False, "no simulator command in the environment", 0.0, log_path, None
        command = expand(template, {
            "filelist": test["filelist"], "top": test["top"], "seed": seed,
            "defines": defines, "plusargs": plusargs, "out": out, "args": extra_args,
            "dut": test.get("dut", "dut"),
        })
        log.write(f"# run: {command}\n")
        log.flush()
        try:
            result = subprocess.run(command, shell=True, cwd=ROOT, stdout=subprocess.PIPE,
                                    stderr=subprocess.STDOUT, timeout=timeout, text=True, errors="replace")
        except subprocess.TimeoutExpired:
            return name, False, f"wall-clock time-out after {timeout} s", time.time() - start, log_path, None
        log.write(result.stdout)
    text = result.stdout
    passed_line = any(line.strip() == "TEST PASSED" for line in text.splitlines())
    failed_line = "TEST FAILED" in text
    if result.returncode != 0:
        reason = f"exit code {result.returncode}"
    elif failed_line:
        reason = "testbench reported a failure"
    elif not passed_line:
        reason = "no TEST PASSED line"
    else:
        reason = ""
    return name, reason == "", reason, time.time() - start, log_path, text


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--only", default="", help="comma-separated name patterns")
    parser.add_argument("--sim", default="default", choices=["default", "verilator"])
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "tests"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--args", default="")
    parser.add_argument("--first-seed", action="store_true", help="run only the first seed of each test")
    parser.add_argument("--manifest", action="append", default=[],
                        help="read these manifests instead of every dv/**/tests.yaml")
    options = parser.parse_args()

    try:
        tests = load_tests(options.only, [os.path.join(ROOT, m) for m in options.manifest])
    except ValueError as error:
        print(f"FAIL  {error}")
        print("0 passed, 1 failed")
        return 1
    if not tests:
        print("no tests matched")
        print("0 passed, 1 failed")
        return 1

    from concurrent.futures import ThreadPoolExecutor
    for test in tests:
        if not run_seeds(test, options.sim):
            print(f"SKIP  {test['name']:40} not run in {options.sim}: {test.get('verilator_reason', 'no reason given')}")
    work = [(t, s) for t in tests for s in run_seeds(t, options.sim)[:1 if options.first_seed else None]]
    results = []
    with ThreadPoolExecutor(max_workers=max(1, options.jobs)) as pool:
        futures = [(t, pool.submit(run_one, t, s, options.sim, options.build, options.args)) for t, s in work]
        for test, future in futures:
            name, ok, reason, seconds, log_path, text = future.result()
            # A known issue passes as KNOWN only when its log shows the stated failure and no other
            known = bool(test.get("known_issue")) and not ok
            if known:
                why = "the simulator did not run to its end" if text is None else known_mismatch(test, text, options.sim)
                if why:
                    known = False
                    reason = f"{reason}; not the known failure: {why}"
            tag = "PASS" if ok else ("KNOWN" if known else "FAIL")
            detail = "" if ok else f" ({reason}; log {os.path.relpath(log_path, ROOT)})"
            if ok and test.get("known_issue"):
                detail = " (listed as known)"
            print(f"{tag:5} {name:40} {seconds:7.1f} s{detail}", flush=True)
            results.append((ok, known, name, bool(test.get("known_issue"))))

    passed = sum(1 for ok, _, _, _ in results if ok)
    known_failed = [name for ok, known, name, _ in results if known]
    known_passed = [name for ok, _, name, listed in results if ok and listed]
    failed = sum(1 for ok, known, _, _ in results if not ok and not known)
    if known_failed:
        print(f"known issues, failing as listed in doc/known_issues.rst: {', '.join(known_failed)}")
    if known_passed:
        print(f"known issues that passed, to be taken off the list: {', '.join(known_passed)}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
