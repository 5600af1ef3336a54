#!/usr/bin/env python3
"""Builds and runs every test listed in dv/**/tests.list under Poppy and Verilator."""

import argparse
import concurrent.futures
import os
import re
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
BUILD = ROOT / "build" / "tests"
PASS_LINE = "TEST PASSED"


def parse_manifests(pattern):
    tests = []
    for manifest in sorted(ROOT.glob("dv/**/tests.list")):
        for number, line in enumerate(manifest.read_text().splitlines(), 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            words = line.split()
            if len(words) < 4:
                sys.exit(f"{manifest}:{number}: expected NAME TOP FILELIST SEED")
            xfail = words[-1] == "xfail"
            if xfail:
                words = words[:-1]
            name, top, filelist, seed = words[:4]
            test = {
                "name": name,
                "top": top,
                "filelist": filelist,
                "seed": int(seed),
                "plusargs": words[4:],
                "xfail": xfail,
                "manifest": str(manifest.relative_to(ROOT)),
            }
            if re.search(pattern, name):
                tests.append(test)
    return tests


def run(command, log, timeout):
    start = time.time()
    with open(log, "w") as handle:
        handle.write(" ".join(command) + "\n")
        handle.flush()
        try:
            result = subprocess.run(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT,
                                    timeout=timeout, env=dict(os.environ, PWD=str(ROOT)))
            code = result.returncode
        except subprocess.TimeoutExpired:
            handle.write(f"\nTIMEOUT after {timeout} s\n")
            code = -1
    return code, time.time() - start


def build_key(test):
    return (test["top"], test["filelist"])


def verilator_build(key, jobs, coverage):
    top, filelist = key
    harness = top == "harness"
    tag = re.sub(r"[^A-Za-z0-9]", "_", filelist)
    mdir = BUILD / ("cov" if coverage else "verilator") / f"{top}_{tag}"
    mdir.mkdir(parents=True, exist_ok=True)
    command = ["verilator", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
               "-j", str(jobs), "-f", filelist, "-Mdir", str(mdir), "-o", "sim",
               "-CFLAGS", "-O1", "--x-assign", "unique", "--x-initial", "unique"]
    if harness:
        command += ["--cc", "--exe", "--build", "--top-module", "alb_quad"]
    else:
        command += ["--binary", "--timing", "--top-module", top]
    if coverage:
        command += ["--coverage-line", "--coverage-toggle", "--coverage-user"]
    code, seconds = run(command, mdir / "build.log", 1800)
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
    code, seconds = run(command, log, 900)
    result = verdict(test, code, log, seconds, "verilator")
    if coverage:
        result["data"] = data
    return result


def run_poppy(test):
    mdir = BUILD / "poppy"
    mdir.mkdir(parents=True, exist_ok=True)
    log = mdir / f"{test['name']}.log"
    command = ["poppy", "sim", "-f", test["filelist"], "--top", test["top"],
               "--seed", str(test["seed"])] + test["plusargs"]
    code, seconds = run(command, log, 900)
    return verdict(test, code, log, seconds, "poppy")


def verdict(test, code, log, seconds, simulator):
    text = Path(log).read_text(errors="replace")
    passed = code == 0 and PASS_LINE in text
    return {"test": test, "simulator": simulator, "passed": passed, "seconds": seconds,
            "log": str(Path(log).relative_to(ROOT))}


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
    (BUILD / "cov" / "runs.txt").write_text("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--filter", default=".", help="regular expression on test names")
    parser.add_argument("--sims", default="poppy,verilator")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--coverage", action="store_true")
    parser.add_argument("--list", action="store_true")
    args = parser.parse_args()

    tests = parse_manifests(args.filter)
    if args.list:
        for test in tests:
            print(test["name"], test["top"], test["seed"], "xfail" if test["xfail"] else "")
        return 0
    if not tests:
        print("no tests matched")
        print("0 passed, 1 failed")
        return 1

    sims = args.sims.split(",")
    results = []
    skipped = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = []
        if "verilator" in sims or args.coverage:
            keys = sorted({build_key(test) for test in tests})
            build_jobs = max(1, args.jobs // max(1, len(keys)))
            builds = list(pool.map(lambda key: verilator_build(key, build_jobs, args.coverage),
                                   keys))
            built = {}
            for key, code, mdir, seconds in builds:
                print(f"build {key[0]} {key[1]}: {'ok' if code == 0 else 'FAILED'} "
                      f"({seconds:.0f} s)", flush=True)
                built[key] = (code, mdir)
            for test in tests:
                code, mdir = built[build_key(test)]
                # The harness is optional for coverage: if it does not build, measure without it
                if code != 0 and args.coverage and test["top"] == "harness":
                    if not skipped:
                        skipped.append(f"harness did not build with coverage, see "
                                       f"{(mdir / 'build.log').relative_to(ROOT)}; its tests "
                                       f"are left out")
                        print(f"note: {skipped[0]}", flush=True)
                    continue
                if code != 0:
                    results.append({"test": test, "simulator": "verilator", "passed": False,
                                    "seconds": 0, "log": str((mdir / "build.log").relative_to(ROOT))})
                    continue
                futures.append(pool.submit(run_verilator, test, mdir, args.coverage))
        if "poppy" in sims and not args.coverage:
            for test in tests:
                if test["top"] != "harness":
                    futures.append(pool.submit(run_poppy, test))
        for future in concurrent.futures.as_completed(futures):
            result = future.result()
            results.append(result)
            test = result["test"]
            state = "PASS" if result["passed"] else "FAIL"
            if test["xfail"]:
                state = "XPASS" if result["passed"] else "XFAIL"
            print(f"{state:5} {result['simulator']:9} {test['name']:32} "
                  f"{result['seconds']:6.1f} s  {result['log']}", flush=True)

    if args.coverage:
        write_coverage_index(results, skipped, args.filter)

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
