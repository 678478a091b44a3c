#!/usr/bin/env python3
import argparse
import importlib
import multiprocessing
import os
import re
import subprocess
import sys
import time
import traceback
from concurrent.futures import ProcessPoolExecutor, ThreadPoolExecutor
from contextlib import redirect_stderr, redirect_stdout
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
MODEL = ROOT / "dv/model"


# CHECK WORKERS
# The checks run in worker processes that stay up for the whole list, because a new process compiles
# the galois field arithmetic and builds the model tables again. The workers fork from this process
# once it has imported the checks of the list and run their galois set-up (check_warmup), which
# takes about 13 s of processor time for the HD checks and 10 s for the SD ones, and which every
# worker spent on its own before. A worker gets the search path of a check run as a script, because
# with dv/ on the path the dv/coverage folder stands in for the coverage package that numba imports.
def worker_path() -> list:
    here = Path(__file__).resolve().parent
    return [str(MODEL)] + [path for path in sys.path if path and Path(path).resolve() != here]


def start_worker():
    os.chdir(ROOT)
    sys.path[:] = worker_path()


def start_checkers(kinds, jobs: int) -> ProcessPoolExecutor:
    sys.path[:] = worker_path()
    importlib.import_module("check_warmup").warm(sorted(kinds))
    checkers = ProcessPoolExecutor(max_workers=jobs, mp_context=multiprocessing.get_context("fork"),
                                   initializer=start_worker)
    # The first task forks every worker now, before the threads that run the simulations start.
    checkers.submit(os.getpid).result()
    return checkers


def run_check(kind, target, log_path):
    with open(log_path, "a") as log, redirect_stdout(log), redirect_stderr(log):
        try:
            return importlib.import_module(kind).main(target) or 0
        except SystemExit as stop:
            return 0 if stop.code is None else stop.code if isinstance(stop.code, int) else 1
        except Exception:
            traceback.print_exc()
            return 1


def load_tests(path):
    tests = []
    for line in Path(path).read_text().splitlines():
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        name, group, checks, *plusargs = line.split()
        tests.append((name, group, checks, plusargs))
    return tests


def load_known(path):
    known = {}
    if path and Path(path).exists():
        for line in Path(path).read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                known[name] = reason.strip()
    return known


def load_durations(path):
    durations = {}
    if path and Path(path).exists():
        for line in Path(path).read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                name, seconds = line.split()[:2]
                durations[name] = float(seconds)
    return durations


def run_test(test, sim, build, cases, checkers):
    name, _, checks, plusargs = test
    plusargs = [arg.replace("{cases}", str(cases)) for arg in plusargs]
    out = build / name
    out.mkdir(parents=True, exist_ok=True)
    # a coverage build writes the database again, and no earlier one may stand in for it
    (out / "coverage.dat").unlink(missing_ok=True)
    start = time.time()
    # a test that names +engines=N is stopped by the testbench on a build with another count
    cmd = [str(sim), "+verilator+rand+reset+2", f"+dump={out}"] + plusargs
    seed = next((arg.split("=", 1)[1] for arg in plusargs if arg.startswith("+seed=")), "1")
    cmd.insert(2, f"+verilator+seed+{seed}")
    with open(out / "sim.log", "w") as log:
        sim_result = subprocess.run(cmd, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT)
    text = (out / "sim.log").read_text(errors="replace")
    if sim_result.returncode != 0 or not re.search(r"^TEST PASSED", text, re.M):
        lines = [line for line in text.splitlines() if line.strip()]
        errors = [line for line in lines if "%Fatal" in line or "%Error" in line]
        reason = (errors or lines[-1:] or ["no output"])[0]
        return name, False, f"simulation: {reason}", time.time() - start
    # the bound invariant checker reports at the end; a run that did not compare anything fails
    if "+synd_check" in plusargs:
        report = re.search(r"^synd_check: \d+ blocks, \d+ commits, (\d+) pair compares", text, re.M)
        if not report or int(report.group(1)) == 0:
            return (name, False, "synd_check: the invariant checker compared nothing",
                    time.time() - start)
    if checks != "none":
        for check in checks.split(","):
            kind, arg = re.fullmatch(r"(\w+)\((.*)\)", check).groups()
            # a check's arguments are separated by semicolons: check_dec({dir};--unpredicted=lof_frames)
            target = arg.format(dir=out).split(";")
            if checkers.submit(run_check, kind, target, str(out / f"{kind}.log")).result() != 0:
                lines = (out / f"{kind}.log").read_text(errors="replace").splitlines()
                return name, False, f"{kind}: {lines[-1] if lines else 'no output'}", time.time() - start
    # the decode drop rate goes into the summary (DR-11)
    log = out / "check_dec.log"
    notes = [line for line in log.read_text(errors="replace").splitlines()
             if line.startswith("decode drop rate")] if log.exists() else []
    return name, True, notes[-1] if notes else "", time.time() - start


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("tests")
    parser.add_argument("--sim", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--only", nargs="*")
    parser.add_argument("--cases", default=str(ROOT / "build/cases"))
    parser.add_argument("--known", default=str(ROOT / "dv/tests/known_failures.txt"))
    parser.add_argument("--durations", default=str(ROOT / "dv/tests/durations.txt"))
    args = parser.parse_args()

    tests = [test for test in load_tests(args.tests) if not args.only or test[0] in args.only]
    missing = sorted(set(args.only or []) - {test[0] for test in tests})
    if missing:
        print(f"tests not in {args.tests}: {' '.join(missing)}")
        sys.exit(1)
    if not tests:
        print("no test selected")
        sys.exit(1)
    known = load_known(args.known)
    build = Path(args.build).resolve()
    sim = Path(args.sim).resolve()
    # The longest runs start first and the short ones fill in beside them, so the list ends with
    # every worker busy. A test without a recorded time may be long and starts with the first.
    durations = load_durations(args.durations)
    order = sorted(tests, key=lambda test: -durations.get(test[0], float("inf")))
    kinds = {re.match(r"\w+", check).group() for test in tests if test[2] != "none"
             for check in test[2].split(",")}
    with start_checkers(kinds, args.jobs) as checkers, \
            ThreadPoolExecutor(max_workers=args.jobs) as pool:
        done = {result[0]: result for result in
                pool.map(lambda test: run_test(test, sim, build, Path(args.cases).resolve(), checkers), order)}
    results = [done[test[0]] for test in tests]

    passed = failed = known_failed = 0
    for name, ok, detail, seconds in results:
        if ok:
            passed += 1
            verdict = "PASS" if name not in known else "PASS (listed as known issue, now passing)"
            verdict += f" {detail}" if detail else ""
        elif name in known:
            known_failed += 1
            verdict = f"KNOWN ISSUE ({known[name]}) {detail}"
        else:
            failed += 1
            verdict = f"FAIL {detail}"
        print(f"{name:24s} {seconds:7.1f} s  {verdict}")
    if known_failed:
        print(f"{known_failed} listed known-issue tests failed and do not fail the run")
    print(f"{passed} passed, {failed} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
