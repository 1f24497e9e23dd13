#!/usr/bin/env python3
"""Run every test of dv/**/tests.yaml under Verilator with coverage, one build per testbench setup."""

import argparse
import hashlib
import json
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv"))

import run as runner  # noqa: E402

BUILD_WEIGHT = 4
RUN_PRIORITY = 10000


def source_digests():
    digests = {}
    for folder, _, names in os.walk(os.path.join(ROOT, "rtl")):
        for name in sorted(names):
            path = os.path.join(folder, name)
            with open(path, "rb") as handle:
                digests[os.path.relpath(path, ROOT)] = hashlib.sha256(handle.read()).hexdigest()
    return digests


def split_template(template):
    """Cut the Verilator template into its build and run commands."""
    build, separator, run = template.partition(" && ")
    if not separator or not run.strip().startswith("{out}/obj/sim"):
        raise SystemExit("SIM_RUN_VERILATOR is not of the form '<build> && {out}/obj/sim ...'")
    return build, run


def with_flags(build, flags):
    if "--coverage" in build:
        return build
    words = build.split(" ", 1)
    if not words[0].endswith("verilator"):
        raise SystemExit("SIM_RUN_VERILATOR does not start with verilator")
    return f"{words[0]} {flags} {words[1]}"


def build_name(key):
    filelist, defines, top = key
    stem = os.path.splitext(os.path.basename(filelist))[0]
    parts = [top, stem] + [re.sub(r"[^A-Za-z0-9]+", "-", d) for d in defines]
    return ".".join(parts)


class Build:
    def __init__(self, key, folder):
        self.key = key
        self.folder = folder
        self.runs = []
        self.ok = None
        self.reason = ""
        self.seconds = 0.0

    @property
    def priority(self):
        # Large builds first, then runs as their builds finish, then the small builds
        filelist, defines, top = self.key
        large = top == "tb_top" or "product" in filelist or any(d.endswith("=256") for d in defines)
        return (RUN_PRIORITY * 2 if large else 0) + len(self.runs)


class Run:
    def __init__(self, test, seed, folder, build):
        self.test = test
        self.seed = seed
        self.folder = folder
        self.build = build
        self.name = f"{test['name']}.s{seed}"
        self.status = "FAIL"
        self.reason = "not run"
        self.seconds = 0.0

    @property
    def data(self):
        return os.path.join(self.folder, "coverage.dat")


def shell(command, timeout=None, output=None):
    """Run a shell command in its own process group, so a time-out ends the simulation too."""
    process = subprocess.Popen(command, shell=True, cwd=ROOT, start_new_session=True, text=True, errors="replace",
                               stdout=output if output is not None else subprocess.PIPE, stderr=subprocess.STDOUT)
    try:
        text, _ = process.communicate(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.communicate()
        raise
    return process.returncode, text or ""


def do_build(build, command):
    start = time.time()
    os.makedirs(build.folder, exist_ok=True)
    filelist, defines, top = build.key
    text = runner.expand(command, {
        "out": build.folder, "filelist": filelist, "top": top,
        "defines": " ".join(f"+define+{d}" for d in defines),
    })
    with open(os.path.join(build.folder, "command.txt"), "w") as handle:
        handle.write(text + "\n")
    code, _ = shell(text)
    build.seconds = time.time() - start
    binary = os.path.join(build.folder, "obj", "sim")
    build.ok = code == 0 and os.path.exists(binary)
    if not build.ok:
        build.reason = f"build failed, see {os.path.join(build.folder, 'build.log')}"


def do_run(item, command):
    start = time.time()
    shutil.rmtree(item.folder, ignore_errors=True)
    os.makedirs(item.folder)
    test = item.test
    values = {"out": item.folder, "seed": item.seed, "root": ROOT}
    timeout = int(test.get("timeout_s", 600))
    log_path = os.path.join(item.folder, "sim.log")
    with open(log_path, "w") as log:
        if not item.build.ok:
            item.reason = item.build.reason
            log.write(item.reason + "\n")
            return
        try:
            if test.get("prep"):
                prep = runner.expand(test["prep"], values)
                log.write(f"# prep: {prep}\n")
                log.flush()
                code, _ = shell(prep, timeout, log)
                if code != 0:
                    item.reason = "prep failed"
                    return
            plusargs = [runner.expand(a, values) for a in test.get("plusargs", [])]
            plusargs.append(f"+verilator+coverage+file+{item.data}")
            text = runner.expand(command, {
                "out": item.build.folder, "seed": item.seed, "plusargs": " ".join(plusargs),
            })
            log.write(f"# run: {text}\n")
            log.flush()
            code, output = shell(text, timeout)
        except subprocess.TimeoutExpired:
            item.reason = f"wall-clock time-out after {timeout} s"
            return
        finally:
            item.seconds = time.time() - start
        log.write(output)

    lines = output.splitlines()
    if code != 0:
        item.reason = f"exit code {code}"
    elif "TEST FAILED" in output:
        item.reason = "testbench reported a failure"
    elif not any(line.strip() == "TEST PASSED" for line in lines):
        item.reason = "no TEST PASSED line"
    elif not os.path.exists(item.data):
        item.reason = "no coverage.dat written"
    else:
        item.status, item.reason = "PASS", ""
    if item.status != "PASS" and test.get("known_issue"):
        item.status = "KNOWN"


class Scheduler:
    """Share the cores between builds and test runs; a build holds several cores."""

    def __init__(self, cores):
        self.cores = cores
        self.free = cores
        self.ready = []
        self.active = 0
        self.lock = threading.Condition()

    def add(self, weight, priority, action):
        with self.lock:
            self.ready.append((priority, weight, action))
            self.ready.sort(key=lambda entry: -entry[0])
            self.lock.notify_all()

    def _worker(self, weight, action):
        try:
            action()
        finally:
            with self.lock:
                self.free += weight
                self.active -= 1
                self.lock.notify_all()

    def run(self):
        with self.lock:
            while self.ready or self.active:
                chosen = None
                for index, (_, weight, _) in enumerate(self.ready):
                    if min(weight, self.cores) <= self.free:
                        chosen = index
                        break
                    # Keep the highest-priority build from starving behind small runs
                    if index == 0:
                        break
                if chosen is None:
                    self.lock.wait()
                    continue
                _, weight, action = self.ready.pop(chosen)
                weight = min(weight, self.cores)
                self.free -= weight
                self.active += 1
                threading.Thread(target=self._worker, args=(weight, action), daemon=True).start()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "coverage"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--only", default="", help="comma-separated name patterns")
    parser.add_argument("--manifest", action="append", default=[],
                        help="read these manifests instead of every dv/**/tests.yaml")
    parser.add_argument("--flags", default="--coverage-line --coverage-user",
                        help="Verilator options added when the template has no --coverage option")
    options = parser.parse_args()

    template = os.environ.get("SIM_RUN_VERILATOR")
    if not template:
        print("SIM_RUN_VERILATOR is not set; run through make coverage")
        print("0 passed, 1 failed")
        return 1
    build_command, run_command = split_template(template)
    build_command = with_flags(build_command, options.flags)

    tests = runner.load_tests(options.only, [os.path.join(ROOT, m) for m in options.manifest])
    if not tests:
        print("no tests matched")
        print("0 passed, 1 failed")
        return 1

    build_root = os.path.abspath(options.build)
    builds = {}
    runs = []
    for test in tests:
        key = (test["filelist"], tuple(test.get("defines", [])), test["top"])
        if key not in builds:
            builds[key] = Build(key, os.path.join(build_root, "obj", build_name(key)))
        for seed in test.get("seeds", [1]):
            item = Run(test, seed, os.path.join(build_root, "tests", f"{test['name']}.s{seed}"), builds[key])
            builds[key].runs.append(item)
            runs.append(item)

    # Runs of a build are queued once it is done, ahead of builds still waiting
    scheduler = Scheduler(max(1, options.jobs))
    print_lock = threading.Lock()

    def report(line):
        with print_lock:
            print(line, flush=True)

    def make_build_action(build):
        def action():
            do_build(build, build_command)
            tag = "BUILT" if build.ok else "FAIL"
            report(f"{tag:5} {build_name(build.key):50} {build.seconds:7.1f} s"
                   + ("" if build.ok else f" ({build.reason})"))
            for item in build.runs:
                scheduler.add(1, RUN_PRIORITY, make_run_action(item))
        return action

    def make_run_action(item):
        def action():
            do_run(item, run_command)
            detail = "" if item.status == "PASS" else \
                f" ({item.reason}; log {os.path.relpath(os.path.join(item.folder, 'sim.log'), ROOT)})"
            report(f"{item.status:5} {item.name:50} {item.seconds:7.1f} s{detail}")
        return action

    start = time.time()
    digests = source_digests()
    for build in builds.values():
        scheduler.add(BUILD_WEIGHT, build.priority, make_build_action(build))
    scheduler.run()

    summary = {
        "seconds": round(time.time() - start, 1),
        "sources": digests,
        "builds": [{"name": build_name(b.key), "ok": b.ok, "seconds": round(b.seconds, 1)} for b in builds.values()],
        "runs": [{"name": r.name, "status": r.status, "reason": r.reason, "seconds": round(r.seconds, 1),
                  "data": r.data} for r in runs],
    }
    with open(os.path.join(build_root, "runs.json"), "w") as handle:
        json.dump(summary, handle, indent=1)

    passed = sum(1 for r in runs if r.status == "PASS")
    known = [r.name for r in runs if r.status == "KNOWN"]
    failed = sum(1 for r in runs if r.status == "FAIL")
    if known:
        print(f"known issues, failing as listed in doc/known_issues.rst: {', '.join(known)}")
    print(f"coverage runs: {len(builds)} builds, {len(runs)} runs in {summary['seconds']:.0f} s")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
