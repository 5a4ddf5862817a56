#!/usr/bin/env python3
import argparse
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

from draw import ROOT, TABLE, read_table

sys.path.insert(0, str(ROOT / "dv"))
from check_results import check  # noqa: E402

OUT = ROOT / "build" / "mutants"
MAX_WAIVED = 2
RUNNING = set()
CASE_FAILED = re.compile(r"cocotb\.regression\s+\S+ (\x1b\[[0-9;]*m)?failed\b")
WATCH_SECONDS = 2
STOP_SECONDS = 30
POLL_SECONDS = 0.1


def first_failure(log):
    return log.is_file() and CASE_FAILED.search(log.read_text(errors="replace")) is not None


def make(targets, timeout, log, watch=None):
    """Run make in the repository. Returns its exit status, or None after the time-out.
    With watch, the run ends with status 1 as soon as that simulator log shows a failed case."""
    environment = {key: value for key, value in os.environ.items()
                   if key not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
    with open(log, "w") as output:
        process = subprocess.Popen(
            ["make", "-C", str(ROOT), *targets], stdout=output, stderr=subprocess.STDOUT,
            stdin=subprocess.DEVNULL, env=environment, start_new_session=True,
        )
        RUNNING.add(process)
        deadline = time.monotonic() + timeout
        next_watch = time.monotonic() + WATCH_SECONDS
        try:
            while not exited(process):
                now = time.monotonic()
                if now >= deadline:
                    return None
                if watch is not None and now >= next_watch:
                    next_watch = now + WATCH_SECONDS
                    if first_failure(watch):
                        return 1
                time.sleep(POLL_SECONDS)
        finally:
            stop(process)
    return process.returncode


def exited(process):
    """Whether the make has ended, leaving it unreaped so that its pid stays taken"""
    try:
        return os.waitid(os.P_PID, process.pid, os.WEXITED | os.WNOHANG | os.WNOWAIT) is not None
    except ChildProcessError:
        return True


def processes():
    """(pid, parent, session) of every live process; a zombie has already ended"""
    table = []
    for entry in os.listdir("/proc"):
        if not entry.isdigit():
            continue
        try:
            stat = Path("/proc", entry, "stat").read_text()
        except OSError:
            continue
        fields = stat[stat.rindex(")") + 2:].split()
        if fields[0] != "Z":
            table.append((int(entry), int(fields[1]), int(fields[3])))
    return table


def started_by(process):
    """Live processes of the make's session and every live descendant of the make"""
    table = processes()
    found = {pid for pid, _, session in table if session == process.pid}
    found.add(process.pid)
    grown = True
    while grown:
        more = {pid for pid, parent, _ in table if parent in found} - found
        found |= more
        grown = bool(more)
    live = {pid for pid, _, _ in table}
    return sorted(found & live)


def stop(process):
    # timeout moves the simulator into a process group of its own, so a kill
    # of the make's group misses it. Every process of the make's session is
    # killed instead, before the make is reaped, so that its pid and session
    # id cannot be reused meanwhile.
    if process.returncode is not None:
        RUNNING.discard(process)
        return
    deadline = time.monotonic() + STOP_SECONDS
    while True:
        left = started_by(process)
        if not left:
            break
        if time.monotonic() >= deadline:
            raise RuntimeError(f"processes {left} of make {process.pid} did not end")
        for pid in left:
            try:
                os.kill(pid, signal.SIGKILL)
            except ProcessLookupError:
                pass
        time.sleep(POLL_SECONDS)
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


def run_test(test, source, out, timeout, stop_at_failure=False):
    # The simulator's own limit ends a hung run first, so that it shows as a time-out.
    # A mutant's run stops at its first failed case, which is already a kill.
    watch = out / test / "sim.log" if stop_at_failure else None
    status = make([f"test-{test}", f"TEST_SRC={source}", f"TEST_OUT={out}", f"SIM_TIMEOUT={timeout}"],
                  timeout + 60, out / f"{test}.make.log", watch)
    if watch is not None and status == 1 and first_failure(watch):
        return "failed"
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
        outcome = run_test(test, tree, folder, timeout, stop_at_failure=True)
        if outcome == "failed":
            return "killed"
        if outcome != "passed":
            return outcome
    return "waived" if row.get("waiver") else "survived"


def clean_outcome(folder):
    """passed or the reason why not, from a finished test folder of the unchanged RTL"""
    if not (folder / "results.xml").is_file() and not (folder / "sim.log").is_file():
        return "not run"
    if sim_timed_out(folder):
        return "timed out"
    passed, failed, skipped, problems = check(folder)
    return "passed" if not failed and not problems else "failed"


def summarize(rows, outcomes):
    counts = {}
    for row, outcome in zip(rows, outcomes):
        print(f"{row['id']} {row['file']}:{row['line']} {row['test']}: {outcome}", flush=True)
        counts[outcome] = counts.get(outcome, 0) + 1
    order = ["killed", "survived", "waived", "no build", "timed out", "line gone"]
    if "not run" in counts:
        order.append("not run")
    print("mutants: " + ", ".join(f"{counts.get(name, 0)} {name}" for name in order))
    return 0 if set(counts) <= {"killed", "waived"} else 1


def record(row, outcome):
    (OUT / row["id"]).mkdir(parents=True, exist_ok=True)
    (OUT / row["id"] / "outcome.txt").write_text(outcome + "\n")


def main() -> int:
    parser = argparse.ArgumentParser(description="Apply each mutant to a copy of the RTL and run its test.")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=300, help="seconds of wall clock for one test run")
    parser.add_argument("--compile-timeout", type=int, default=300, help="seconds for one compile")
    parser.add_argument("--rows-only", action="store_true",
                        help="run the given mutants and record their outcomes, without the clean runs")
    parser.add_argument("--collect", metavar="FOLDER", type=Path,
                        help="judge the recorded outcomes, with the clean runs taken from FOLDER/<test>")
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

    # One job of make ci per row
    if args.rows_only:
        for row in rows:
            outcome = run_mutant(row, args.timeout, args.compile_timeout)
            record(row, outcome)
            print(f"{row['id']} {row['file']}:{row['line']} {row['test']}: {outcome}", flush=True)
        return 0

    declared = subprocess.run(["make", "-s", "-C", str(ROOT), "test-list"],
                              capture_output=True, text=True, check=True).stdout.split()
    tests = sorted({test for row in rows for test in row["test"].split()})
    unknown = sorted(set(tests) - set(declared))
    if unknown:
        print(f"FAIL: tests not declared in dv/tests.mk: {' '.join(unknown)}")
        return 1

    # Each test must pass on the unchanged RTL, or its kills mean nothing. make ci
    # reuses its own test runs here, which have the same seed.
    if args.collect:
        clean = {test: clean_outcome(args.collect / test) for test in tests}
    else:
        baseline = OUT / "baseline"
        baseline.mkdir(parents=True, exist_ok=True)
        with ThreadPoolExecutor(args.jobs) as pool:
            clean = dict(zip(tests, pool.map(lambda test: run_test(test, ROOT, baseline, args.timeout), tests)))
    broken = [f"{test} ({clean[test]})" for test in tests if clean[test] != "passed"]
    if broken:
        print(f"FAIL: tests that do not pass on the unchanged RTL: {' '.join(broken)}")
        return 1

    if args.collect:
        outcomes = []
        for row in rows:
            path = OUT / row["id"] / "outcome.txt"
            outcomes.append(path.read_text().strip() if path.is_file() else "not run")
        return summarize(rows, outcomes)

    with ThreadPoolExecutor(args.jobs) as pool:
        outcomes = list(pool.map(lambda row: run_mutant(row, args.timeout, args.compile_timeout), rows))
    for row, outcome in zip(rows, outcomes):
        record(row, outcome)
    return summarize(rows, outcomes)


if __name__ == "__main__":
    signal.signal(signal.SIGTERM, lambda number, frame: sys.exit(128 + number))
    try:
        sys.exit(main())
    finally:
        for process in list(RUNNING):
            stop(process)
