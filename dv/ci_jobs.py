#!/usr/bin/env python3
import argparse
import heapq
import os
import shlex
import subprocess
import sys
import time
from pathlib import Path

DEFAULT_SECONDS = 60


def read_table(path):
    table = {}
    for line in Path(path).read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            name, seconds = line.split()
            table[name] = int(seconds)
    return table


def read_times(folder):
    """Seconds, exit status and name of every job that recorded its time in folder."""
    times = []
    for path in sorted(Path(folder).glob("*.time")):
        seconds, status = path.read_text().split()[:2]
        times.append((float(seconds), int(status), path.name[:-len(".time")]))
    return times


# COMMANDS
def run(args):
    """Run one job with its output in NAME.log and its wall time in NAME.time.
    The exit status is recorded rather than returned, so that make goes on with every
    other job and the closing checks decide."""
    # make -n still runs a line that names $(MAKE), so a dry run only lists the job
    flags = os.environ.get("MAKEFLAGS", "").split()
    if flags and not flags[0].startswith("-") and "n" in flags[0]:
        print(shlex.join(args.command))
        return 0

    folder = Path(args.folder)
    folder.mkdir(parents=True, exist_ok=True)

    # A job reached before the job it needs has ended holds its slot until then
    for needed in args.after:
        while not (folder / f"{needed}.time").is_file():
            time.sleep(2)

    start = time.monotonic()
    with open(folder / f"{args.name}.log", "w") as log:
        status = subprocess.call(args.command, stdout=log, stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL)
    seconds = time.monotonic() - start
    (folder / f"{args.name}.time").write_text(f"{seconds:.1f} {status}\n")
    return 0


def order(args):
    """Start order of a list schedule on the cores this process may use.

    make starts its prerequisites in list order and puts off a job whose
    prerequisite is still running until the end of the list, so the order
    itself carries the dependencies. Every ready job is started longest first,
    and a job that needs another is placed where that one is expected to
    have ended."""
    table = read_table(args.table)
    seconds = {name: table.get(name, DEFAULT_SECONDS) for name in args.names}
    needs = {}
    for pair in args.needs:
        job, needed = pair.split("=", 1)
        if job in seconds and needed in seconds:
            needs.setdefault(job, set()).add(needed)
    slots = args.cores or max(1, len(os.sched_getaffinity(0)))

    waiting = set(seconds)
    ended = {}
    running = []
    now = 0.0
    started = []
    while waiting:
        ready = [name for name in waiting if all(ended.get(need, float("inf")) <= now for need in needs.get(name, ()))]
        ready.sort(key=lambda name: (-seconds[name], name))
        while ready and len(running) < slots:
            name = ready.pop(0)
            waiting.discard(name)
            started.append(name)
            heapq.heappush(running, (now + seconds[name], name))
        if not running:
            # A job that needs one outside the list starts at once
            name = min(waiting, key=lambda name: (-seconds[name], name))
            needs.pop(name, None)
            continue
        now, name = heapq.heappop(running)
        ended[name] = now
    print(f"ci_jobs: {len(started)} jobs, about {now / 60:.0f} minutes expected on {slots} cores", file=sys.stderr)
    print(" ".join(started))
    return 0


def slowest(args):
    times = read_times(args.folder)
    if not times:
        print(f"FAIL: no job times in {args.folder}")
        return 1
    print(f"slowest {min(args.count, len(times))} of {len(times)} jobs (wall seconds):")
    for seconds, status, name in sorted(times, reverse=True)[:args.count]:
        print(f"  {seconds:8.1f}  {name}")
    return 0


def check(args):
    """Print the logs of the named jobs in order and fail if any did not end with status 0."""
    failed = 0
    for name in args.names:
        log = Path(args.folder) / f"{name}.log"
        stamp = Path(args.folder) / f"{name}.time"
        if log.is_file():
            sys.stdout.write(log.read_text(errors="replace"))
        if not stamp.is_file():
            print(f"FAIL: {name}: did not run")
            failed = 1
        elif int(stamp.read_text().split()[1]) != 0:
            print(f"FAIL: {name}: exit status {stamp.read_text().split()[1]}")
            failed = 1
    return failed


def table(args):
    """Expected seconds from the times of a run, for the scheduling order of make ci."""
    print("# Expected wall seconds of each CI job, longest first.")
    print("# Written by dv/ci_jobs.py table from the job times of a make ci run.")
    for seconds, status, name in sorted(read_times(args.folder), reverse=True):
        print(f"{name} {max(1, round(seconds))}")
    return 0


def main():
    parser = argparse.ArgumentParser(description="Run, order and summarize the jobs of make ci.")
    commands = parser.add_subparsers(dest="command_name", required=True)

    sub = commands.add_parser("run")
    sub.add_argument("--after", action="append", default=[], help="a job whose time file must exist first")
    sub.add_argument("name")
    sub.add_argument("folder")
    sub.add_argument("command", nargs=argparse.REMAINDER)
    sub.set_defaults(action=run)

    sub = commands.add_parser("order")
    sub.add_argument("--needs", action="append", default=[], help="JOB=NEEDED, a job that starts after another")
    sub.add_argument("--cores", type=int, default=0, help="cores to plan for instead of those of this process")
    sub.add_argument("table")
    sub.add_argument("names", nargs="*")
    sub.set_defaults(action=order)

    sub = commands.add_parser("slowest")
    sub.add_argument("folder")
    sub.add_argument("--count", type=int, default=10)
    sub.set_defaults(action=slowest)

    sub = commands.add_parser("check")
    sub.add_argument("folder")
    sub.add_argument("names", nargs="*")
    sub.set_defaults(action=check)

    sub = commands.add_parser("table")
    sub.add_argument("folder")
    sub.set_defaults(action=table)

    args = parser.parse_args()
    if getattr(args, "command", None) and args.command[0] == "--":
        args.command = args.command[1:]
    return args.action(args)


if __name__ == "__main__":
    sys.exit(main())
