#!/usr/bin/env python3
import argparse
import os
import shutil
import signal
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

from draw import ROOT, TABLE, read_table

OUT = ROOT / "build" / "mutants"
MAX_WAIVED = 2
RUNNING = set()


def make(targets, timeout, log):
    """Run make in the repository. Returns its exit status, or None after the time-out."""
    environment = {key: value for key, value in os.environ.items()
                   if key not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
    with open(log, "w") as output:
        process = subprocess.Popen(
            ["make", "-C", str(ROOT), *targets], stdout=output, stderr=subprocess.STDOUT,
            stdin=subprocess.DEVNULL, env=environment, start_new_session=True,
        )
        RUNNING.add(process)
        try:
            return process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            return None
        finally:
            stop(process)


def stop(process):
    if process.poll() is None:
        os.killpg(process.pid, signal.SIGKILL)
        process.wait()
    RUNNING.discard(process)


def sim_timed_out(folder):
    log = folder / "sim.log"
    return log.is_file() and log.read_text(errors="replace").rstrip().endswith("simulator exit 124")


def apply(row, tree):
    path = tree / row["file"]
    lines = path.read_text().splitlines(keepends=True)

    # The recorded line number, or else the one line that still holds the old text
    index = int(row["line"]) - 1
    if not (0 <= index < len(lines) and lines[index].strip() == row["old"]):
        matches = [i for i, line in enumerate(lines) if line.strip() == row["old"]]
        if len(matches) != 1:
            return False
        index = matches[0]

    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return True


def run_test(test, source, out, timeout):
    # The simulator's own limit ends a hung run first, so that it shows as a time-out.
    status = make([f"test-{test}", f"TEST_SRC={source}", f"TEST_OUT={out}", f"SIM_TIMEOUT={timeout}"],
                  timeout + 60, out / f"{test}.make.log")
    if status is None or sim_timed_out(out / test):
        return "timed out"
    return "passed" if status == 0 else "failed"


def run_mutant(row, timeout, compile_timeout):
    folder = OUT / row["id"]
    tree = folder / "tree"
    shutil.rmtree(folder, ignore_errors=True)
    for part in ("rtl", "dv"):
        shutil.copytree(ROOT / part, tree / part, ignore=shutil.ignore_patterns("__pycache__", "*.pyc"))
    if not apply(row, tree):
        return "line gone"

    # A mutant can make elaboration run forever, for example in a constant function.
    tests = row["test"].split()
    for test in tests:
        status = make([f"test-compile-{test}", f"TEST_SRC={tree}", f"TEST_OUT={folder}"],
                      compile_timeout, folder / f"{test}.compile.make.log")
        if status != 0:
            return "no build"

    # Any one of the row's test sets failing is a kill
    for test in tests:
        outcome = run_test(test, tree, folder, timeout)
        if outcome == "failed":
            return "killed"
        if outcome != "passed":
            return outcome
    return "waived" if row.get("waiver") else "survived"


def main() -> int:
    parser = argparse.ArgumentParser(description="Apply each mutant to a copy of the RTL and run its test.")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=300, help="seconds of wall clock for one test run")
    parser.add_argument("--compile-timeout", type=int, default=300, help="seconds for one compile")
    parser.add_argument("ids", nargs="*", help="mutant ids (default: every row)")
    args = parser.parse_args()

    table = read_table()
    if sum(1 for row in table if row.get("waiver")) > MAX_WAIVED:
        print(f"FAIL: more than {MAX_WAIVED} mutants waived in {TABLE.relative_to(ROOT)}")
        return 1
    rows = [row for row in table if not args.ids or row["id"] in args.ids]
    if not rows:
        print(f"FAIL: no mutants to run in {TABLE.relative_to(ROOT)}")
        return 1
    declared = subprocess.run(["make", "-s", "-C", str(ROOT), "test-list"],
                              capture_output=True, text=True, check=True).stdout.split()
    tests = sorted({test for row in rows for test in row["test"].split()})
    unknown = sorted(set(tests) - set(declared))
    if unknown:
        print(f"FAIL: tests not declared in dv/tests.mk: {' '.join(unknown)}")
        return 1

    # Each test must pass on the unchanged RTL, or its kills mean nothing
    baseline = OUT / "baseline"
    baseline.mkdir(parents=True, exist_ok=True)
    with ThreadPoolExecutor(args.jobs) as pool:
        clean = dict(zip(tests, pool.map(lambda test: run_test(test, ROOT, baseline, args.timeout), tests)))
    broken = [test for test in tests if clean[test] != "passed"]
    if broken:
        print(f"FAIL: tests that do not pass on the unchanged RTL: {' '.join(broken)}")
        return 1

    counts = {}
    with ThreadPoolExecutor(args.jobs) as pool:
        outcomes = pool.map(lambda row: run_mutant(row, args.timeout, args.compile_timeout), rows)
        for row, outcome in zip(rows, outcomes):
            print(f"{row['id']} {row['file']}:{row['line']} {row['test']}: {outcome}", flush=True)
            (OUT / row["id"] / "outcome.txt").write_text(outcome + "\n")
            counts[outcome] = counts.get(outcome, 0) + 1

    order = ["killed", "survived", "waived", "no build", "timed out", "line gone"]
    print("mutants: " + ", ".join(f"{counts.get(name, 0)} {name}" for name in order))
    return 0 if set(counts) <= {"killed", "waived"} else 1


if __name__ == "__main__":
    signal.signal(signal.SIGTERM, lambda number, frame: sys.exit(128 + number))
    try:
        sys.exit(main())
    finally:
        for process in list(RUNNING):
            stop(process)
