#!/usr/bin/env python3
"""Builds and runs every test listed in dv/**/tests.list under Poppy and Verilator."""

import argparse
import fcntl
import hashlib
import heapq
import itertools
import os
import queue
import re
import signal
import subprocess
import sys
import tempfile
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
BUILD = ROOT / "build" / "tests"
PASS_LINE = "TEST PASSED"
SOURCES = ["rtl", "dv", "formal", "sw"]

# Verilator puts the whole test sequence of tb_top into one coroutine. At -O1 the compiler spends
# most of the build on that single file, so files above this size are compiled at -O0.
LARGE_CPP_KIB = 3000

# Wall-clock limits of a build and a run. They only catch a hang, so they leave room for a shared
# machine: under a load average of 30 to 50 on eight cores the tb_top coverage build passed
# 1,800 s and a harness run 900 s.
BUILD_LIMIT = 3600
RUN_LIMIT = 1800

# Expected seconds of a run before any run has been timed, used only to start long runs first
FIRST_GUESS = {"harness": 300, "tb_top": 40}

# Words that may end a manifest line: a known issue, a line that runs at release only, and a line
# whose Verilator run, or whose runs under the other simulators, wait for the release run
MARKS = ("xfail", "release", "verilator-at-release", "other-at-release")

# Poppy builds compile on one thread, because the runs already fill the cores and the extra
# threads cost about a third more processor time
POPPY_OPTIONS = ["--build-threads", "1"]


def parse_manifests(pattern):
    tests = []
    for manifest in sorted(ROOT.glob("dv/**/tests.list")):
        for number, line in enumerate(manifest.read_text().splitlines(), 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            words = line.split()
            marks = set()
            while words and words[-1] in MARKS:
                marks.add(words.pop())
            if len(words) < 4:
                sys.exit(f"{manifest}:{number}: expected NAME TOP FILELIST SEED")
            name, top, filelist, seed = words[:4]
            test = {
                "name": name,
                "top": top,
                "filelist": filelist,
                "seed": int(seed),
                "plusargs": words[4:],
                "xfail": "xfail" in marks,
                "marks": marks,
                "manifest": str(manifest.relative_to(ROOT)),
            }
            if re.search(pattern, name):
                tests.append(test)
    return tests


def run(command, log, timeout, cwd=ROOT):
    start = time.time()
    with open(log, "w") as handle:
        handle.write(" ".join(command) + "\n")
        handle.flush()
        # A build runs make and the compiler below it, so a time-out stops the whole group
        process = subprocess.Popen(command, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT,
                                   start_new_session=True, env=dict(os.environ, PWD=str(cwd)))
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            handle.write(f"\nTIMEOUT after {timeout} s\n")
            code = -1
    return code, time.time() - start


def build_key(test, instrumented):
    return (test["top"], test["filelist"], instrumented)


def write_atomic(path, text):
    """Several runners can share one tree (the mutant script starts its base runs side by side),
    so shared files are replaced whole and never seen half written."""
    path.parent.mkdir(parents=True, exist_ok=True)
    if path.exists() and path.read_text() == text:
        return
    handle, temporary = tempfile.mkstemp(dir=path.parent, prefix=f".{path.name}.")
    with os.fdopen(handle, "w") as stream:
        stream.write(text)
    os.chmod(temporary, 0o644)
    os.replace(temporary, path)


# VERILATOR
def large_file_rule():
    rule = BUILD / "large_files.mk"
    write_atomic(
        rule,
        "# Written by tools/run_tests.py\n"
        f"LARGE := $(patsubst %.cpp,%.o,$(shell find . -maxdepth 1 -name '*.cpp' "
        f"-size +{LARGE_CPP_KIB}k))\n"
        "$(LARGE): CPPFLAGS += -O0\n"
        "$(LARGE): VK_PCH_I_FAST = -include $(VM_PREFIX)__pch.h\n"
        "$(LARGE): VK_PCH_I_SLOW = -include $(VM_PREFIX)__pch.h\n")
    return rule


def verilator_build(key, jobs, rule):
    top, filelist, coverage = key
    harness = top == "harness"
    tag = re.sub(r"[^A-Za-z0-9]", "_", filelist)
    mdir = BUILD / ("cov" if coverage else "verilator") / f"{top}_{tag}"
    mdir.mkdir(parents=True, exist_ok=True)
    command = ["verilator", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
               "-j", str(jobs), "-f", filelist, "-Mdir", str(mdir), "-o", "sim",
               "-CFLAGS", "-O1", "--x-assign", "unique", "--x-initial", "unique",
               "-MAKEFLAGS", "-f", "-MAKEFLAGS", str(rule)]
    if harness:
        command += ["--cc", "--exe", "--build", "--top-module", "alb_quad"]
    else:
        command += ["--binary", "--timing", "--top-module", top]
    # Toggle coverage is left out, because the report reads lines, branches and cover points
    if coverage:
        command += ["--coverage-line", "--coverage-user"]
    # Another runner in the same tree may be building this folder, so builds take turns
    with open(mdir / "build.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        code, seconds = run(command, mdir / "build.log", BUILD_LIMIT)
    return key, code, mdir, seconds


def run_verilator(test, mdir, coverage):
    log = mdir / f"{test['name']}.log"
    if test["top"] == "harness":
        command = [str(mdir / "sim"), f"+seed={test['seed']}"] + test["plusargs"]
    else:
        command = [str(mdir / "sim"), f"+verilator+seed+{test['seed']}",
                   "+verilator+rand+reset+2"] + test["plusargs"]
    data = mdir / f"{test['name']}.dat"
    if coverage:
        data.unlink(missing_ok=True)
        command.append(f"+verilator+coverage+file+{data}")
    code, seconds = run(command, log, RUN_LIMIT)
    result = verdict(test, code, log, seconds, "verilator")
    result["instrumented"] = coverage
    if coverage:
        result["data"] = data
    return result


# POPPY
def poppy_folder():
    """Work folder whose links lead back to the sources, so that the file lists resolve and the
    simulator's scratch folders stay under build/."""
    folder = BUILD / "poppy" / "work"
    folder.mkdir(parents=True, exist_ok=True)
    for name in SOURCES:
        link = folder / name
        # A runner beside this one may make the same link first, which is fine if it leads to
        # the same place. Any other file there stops the run.
        try:
            link.symlink_to(ROOT / name)
        except FileExistsError:
            if not link.is_symlink() or Path(os.readlink(link)) != ROOT / name:
                raise
    return folder


def run_poppy(test, folder):
    log = folder.parent / f"{test['name']}.log"
    command = ["poppy", "sim"] + POPPY_OPTIONS + ["-f", test["filelist"], "--top", test["top"],
                                                  "--seed", str(test["seed"])] + test["plusargs"]
    code, seconds = run(command, log, RUN_LIMIT, cwd=folder)
    return verdict(test, code, log, seconds, "poppy")


def verdict(test, code, log, seconds, simulator):
    text = Path(log).read_text(errors="replace")
    passed = code == 0 and PASS_LINE in text
    return {"test": test, "simulator": simulator, "passed": passed, "seconds": seconds,
            "log": str(Path(log).relative_to(ROOT))}


# RESULTS KEPT BETWEEN RUNS
def source_stamp():
    """Hash of every source file, this script and the Verilator version."""
    digest = hashlib.sha256()
    files = [path for name in SOURCES for path in (ROOT / name).rglob("*") if path.is_file()]
    for path in sorted(files + [Path(__file__).resolve()]):
        digest.update(str(path.relative_to(ROOT)).encode() + b"\0" + path.read_bytes() + b"\0")
    version = subprocess.run(["verilator", "--version"], capture_output=True, text=True).stdout
    digest.update(version.encode())
    return digest.hexdigest()


def test_key(test):
    return " ".join([test["name"], test["top"], test["filelist"], str(test["seed"])]
                    + test["plusargs"])


def write_verdicts(results, stamp):
    lines = [f"stamp {stamp}"]
    for result in results:
        lines.append("\t".join([result["simulator"], test_key(result["test"]),
                                "1" if result["passed"] else "0", f"{result['seconds']:.1f}",
                                result["log"]]))
    write_atomic(BUILD / "cov" / "verdicts.txt", "\n".join(lines) + "\n")


def read_verdicts(stamp):
    path = BUILD / "cov" / "verdicts.txt"
    if not path.exists():
        return {}, "no instrumented run found"
    lines = path.read_text().splitlines()
    if not lines or lines[0] != f"stamp {stamp}":
        return {}, "the instrumented run was made from other sources"
    verdicts = {}
    for line in lines[1:]:
        simulator, key, passed, seconds, log = line.split("\t")
        verdicts[(simulator, key)] = (passed == "1", float(seconds), log)
    return verdicts, ""


def read_times():
    times = {}
    path = BUILD / "times.txt"
    if path.exists():
        for line in path.read_text().splitlines():
            simulator, name, seconds = line.split()
            times[(simulator, name)] = float(seconds)
    return times


def write_times(results):
    BUILD.mkdir(parents=True, exist_ok=True)
    with open(BUILD / "times.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        times = read_times()
        for result in results:
            if result["seconds"] > 0:
                times[(result["simulator"], result["test"]["name"])] = result["seconds"]
        write_atomic(BUILD / "times.txt", "".join(
            f"{simulator} {name} {seconds:.1f}\n"
            for (simulator, name), seconds in sorted(times.items())))


def write_coverage_index(results, skipped, pattern):
    """Lists every coverage run and its data file for scripts/coverage_report.py."""
    lines = [f"# tests matching '{pattern}'"] if pattern != "." else []
    lines += [f"# {note}" for note in skipped]
    silent = []
    for result in sorted(results, key=lambda r: r["test"]["name"]):
        data = result.get("data")
        if result["passed"] and data is not None and not data.exists() \
                and result["test"]["top"] == "harness":
            status = "nodata"
            silent.append(result["test"]["name"])
        elif result["passed"]:
            status = "passed"
        else:
            status = "xfail" if result["test"]["xfail"] else "failed"
        where = data.relative_to(ROOT) if data is not None else "-"
        lines.append(f"{result['test']['name']} {status} {where}")
    if silent:
        print(f"note: the harness wrote no coverage data, {len(silent)} runs left out", flush=True)
    write_atomic(BUILD / "cov" / "runs.txt", "\n".join(lines) + "\n")


# SCHEDULING
class Pool:
    """Worker threads that always take the waiting task with the lowest priority value."""

    def __init__(self, workers):
        self.waiting = []
        self.order = itertools.count()
        self.ready = threading.Condition()
        for _ in range(workers):
            threading.Thread(target=self.work, daemon=True).start()

    def submit(self, priority, function, *args):
        with self.ready:
            heapq.heappush(self.waiting, (priority, next(self.order), function, args))
            self.ready.notify()

    def work(self):
        while True:
            with self.ready:
                while not self.waiting:
                    self.ready.wait()
                _, _, function, args = heapq.heappop(self.waiting)
            function(*args)


def print_result(result):
    test = result["test"]
    state = "PASS" if result["passed"] else "FAIL"
    if test["xfail"]:
        state = "XPASS" if result["passed"] else "XFAIL"
    note = "  (coverage run)" if result.get("reused") else ""
    print(f"{state:5} {result['simulator']:9} {test['name']:32} "
          f"{result['seconds']:6.1f} s  {result['log']}{note}", flush=True)


def wanted(test, simulator, stage):
    """Whether a run belongs to the CI set, the release set or both (all)."""
    if stage == "all":
        return True
    marks = test["marks"]
    later = ("release" in marks
             or ("verilator-at-release" in marks and simulator == "verilator")
             or ("other-at-release" in marks and simulator != "verilator"))
    return later if stage == "release" else not later


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--filter", default=".", help="regular expression on test names")
    parser.add_argument("--sims", default="poppy,verilator")
    parser.add_argument("--set", dest="stage", choices=["ci", "release", "all"], default="all",
                        help="ci: every run that no mark of its line leaves to the release; "
                             "release: the runs that ci leaves out")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--coverage", action="store_true")
    parser.add_argument("--plain-tops", default="",
                        help="with --coverage, testbench tops built without instrumentation; "
                             "their runs count as runs of the other simulators")
    parser.add_argument("--other-sims", action="store_true",
                        help="with --coverage, also make the runs that are not instrumented and "
                             "keep their results for --reuse-coverage")
    parser.add_argument("--reuse-coverage", action="store_true",
                        help="take results from the coverage run of the same sources")
    parser.add_argument("--list", action="store_true")
    args = parser.parse_args()

    tests = parse_manifests(args.filter)
    sims = args.sims.split(",")
    plain_tops = set(filter(None, args.plain_tops.split(",")))
    if args.coverage and "verilator" not in sims:
        sims.append("verilator")

    # Every run of the set: harness tests run on Verilator only
    runs = []
    for test in tests:
        for simulator in sims:
            if simulator == "poppy" and test["top"] == "harness":
                continue
            if wanted(test, simulator, args.stage):
                runs.append((simulator, test))
    if args.list:
        for simulator, test in runs:
            print(simulator, test["name"], test["top"], test["seed"],
                  "xfail" if test["xfail"] else "")
        return 0
    if not runs:
        print("no tests matched")
        print("0 passed, 1 failed")
        return 1

    def instrumented(simulator, test):
        return args.coverage and simulator == "verilator" and test["top"] not in plain_tops

    if args.coverage:
        runs = [(simulator, test) for simulator, test in runs
                if instrumented(simulator, test) or args.other_sims]

    stamp = source_stamp() if args.coverage or args.reuse_coverage else ""
    results = []
    skipped = []
    times = read_times()
    events = queue.Queue()
    pool = Pool(args.jobs)
    outstanding = 0

    # A run not yet timed in its own simulator is expected to take as long as in the other one
    def expected(simulator, test):
        other = "poppy" if simulator == "verilator" else "verilator"
        return times.get((simulator, test["name"]), times.get(
            (other, test["name"]), FIRST_GUESS.get(test["top"], 10)))

    def submit_run(simulator, test, function, *function_args):
        nonlocal outstanding
        outstanding += 1
        pool.submit((1, -expected(simulator, test)),
                    lambda: events.put(("run", function(test, *function_args))))

    # Results of the coverage run stand for a second run of the same sources
    if args.reuse_coverage and not args.coverage:
        verdicts, why = read_verdicts(stamp)
        left = []
        for simulator, test in runs:
            if (simulator, test_key(test)) not in verdicts:
                left.append((simulator, test))
                continue
            passed, seconds, log = verdicts[(simulator, test_key(test))]
            result = {"test": test, "simulator": simulator, "passed": passed,
                      "seconds": seconds, "log": log, "reused": True}
            results.append(result)
            print_result(result)
        print(f"{len(results)} of {len(runs)} results taken from the coverage run"
              f"{', ' + why if why else ''}", flush=True)
        runs = left

    by_key = {}
    for simulator, test in runs:
        if simulator == "verilator":
            by_key.setdefault(build_key(test, instrumented(simulator, test)), []).append(test)

    # Builds first, the ones with the longest runs before the others
    if by_key:
        rule = large_file_rule()
        build_jobs = max(2, args.jobs // 2)
        for key in sorted(by_key, key=lambda k: -sum(expected("verilator", t) for t in by_key[k])):
            outstanding += 1
            pool.submit((0, 0), lambda key=key: events.put(
                ("build", verilator_build(key, build_jobs, rule))))
    poppy_runs = [test for simulator, test in runs if simulator == "poppy"]
    if poppy_runs:
        folder = poppy_folder()
        for test in poppy_runs:
            submit_run("poppy", test, run_poppy, folder)

    while outstanding:
        kind, payload = events.get()
        outstanding -= 1
        if kind == "run":
            results.append(payload)
            print_result(payload)
            continue
        key, code, mdir, seconds = payload
        print(f"build {key[0]} {key[1]}{' (coverage)' if key[2] else ''}: "
              f"{'ok' if code == 0 else 'FAILED'} ({seconds:.0f} s)", flush=True)
        for test in by_key[key]:
            # The harness is optional for coverage: if it does not build, measure without it
            if code != 0 and key[2] and test["top"] == "harness":
                if not skipped:
                    skipped.append(f"harness did not build with coverage, see "
                                   f"{(mdir / 'build.log').relative_to(ROOT)}; its tests "
                                   f"are left out")
                    print(f"note: {skipped[0]}", flush=True)
                continue
            if code != 0:
                result = {"test": test, "simulator": "verilator", "passed": False, "seconds": 0,
                          "log": str((mdir / "build.log").relative_to(ROOT)),
                          "instrumented": key[2]}
                results.append(result)
                print_result(result)
                continue
            submit_run("verilator", test, run_verilator, mdir, key[2])

    write_times([r for r in results if not r.get("reused")])
    if args.coverage:
        measured = [r for r in results if r.get("instrumented")]
        write_coverage_index(measured, skipped, args.filter)
        write_verdicts(results, stamp)
        # The coverage verdict rests on the instrumented runs alone; make test reports the rest
        kept = [r for r in results if not r.get("instrumented")]
        if kept:
            print(f"{len(kept)} runs without instrumentation kept for make test, "
                  f"{sum(not r['passed'] for r in kept)} of them failed", flush=True)
        results = measured

    failed = [r for r in results if not r["passed"] and not r["test"]["xfail"]]
    known = [r for r in results if not r["passed"] and r["test"]["xfail"]]
    passed = [r for r in results if r["passed"]]
    for result in failed:
        print(f"failed: {result['test']['name']} ({result['simulator']}), see {result['log']}")
    for result in known:
        print(f"known issue: {result['test']['name']} ({result['simulator']})")
    print(f"{len(known)} known-issue runs failed as listed (not counted below)")
    print(f"{len(passed)} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
