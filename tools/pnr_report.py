#!/usr/bin/env python3
"""Figures of make pnr, read from the flow's reports, eqcheck and Poppy."""

import argparse
import json
import re
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path


class ReportError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text(errors="replace")


# CORNER FIGURES
# 6_corners.rpt is written by the layout's final hook in "== title" sections.
# Each corner has a max and a min section of worst slacks by path group and
# of worst paths. OpenSTA puts recovery and removal checks in the path group
# asynchronous, and every endpoint names its check, so both are read.
CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold", "recovery", "removal")
ASYNC_GROUP = "asynchronous"
DATA_CHECK = {"max": "setup", "min": "hold"}
ASYNC_CHECK = {"max": "recovery", "min": "removal"}

SLACK_ROW = re.compile(r"^(\S.*?)\s+(-?\d+(?:\.\d+)?)$")
SLACK_HEAD = re.compile(r"^Group\s+Slack$")
NO_PATHS = "No paths found."
RULE = re.compile(r"^-+$")
PATH_SLACK = re.compile(r"^(-?\d+(?:\.\d+)?)\s+slack \((MET|VIOLATED)\)$")
ENDPOINT_CHECK = re.compile(r"\((recovery|removal) check\b")
FIGURE = re.compile(r"^(cells|macros|area|signal nets|unrouted nets|asynchronous pins|timed asynchronous pins) "
                    r"(-?\d+(?:\.\d+)?)$")


def split_sections(text, path):
    sections = {}
    title = None
    for line in text.splitlines():
        if line.startswith("== "):
            title = line[3:].strip()
            if title in sections:
                raise ReportError(f"{path}: section '{title}' twice")
            sections[title] = []
        elif title is None:
            if line.strip():
                raise ReportError(f"{path}: line outside a section: {line!r}")
        else:
            sections[title].append(line)
    return sections


def need(sections, title, path):
    if title not in sections:
        raise ReportError(f"{path}: no section '{title}'")
    return sections[title]


def group_slacks(lines, title, path):
    slacks = {}
    for line in lines:
        text = line.strip()
        if not text or SLACK_HEAD.match(text) or RULE.match(text) or text == NO_PATHS:
            continue
        match = SLACK_ROW.match(text)
        if not match:
            raise ReportError(f"{path}: '{title}': cannot read {line!r}")
        group = match.group(1)
        if group in slacks:
            raise ReportError(f"{path}: '{title}': group {group} twice")
        slacks[group] = float(match.group(2))
    return slacks


def worst_paths(lines, title, path):
    paths = []
    start = end = group = None
    field = None
    for line in lines:
        text = line.strip()
        if text.startswith("Startpoint:"):
            start, end, group = text.split(":", 1)[1].strip(), None, None
            field = "start"
        elif text.startswith("Endpoint:"):
            end = text.split(":", 1)[1].strip()
            field = "end"
        elif text.startswith("(") and field is not None:
            # A long name pushes the kind of point onto a line of its own.
            if field == "start":
                start = f"{start} {text}"
            else:
                end = f"{end} {text}"
        elif text.startswith("Path Group:"):
            field = None
            group = text.split(":", 1)[1].strip()
        elif text.endswith("(MET)") or text.endswith("(VIOLATED)"):
            match = PATH_SLACK.match(text)
            if not match or None in (start, end, group):
                raise ReportError(f"{path}: '{title}': cannot read {line!r}")
            paths.append((group, start, end, float(match.group(1))))
            start = end = group = None
        elif text.startswith("[ERROR") or text.startswith("Error"):
            raise ReportError(f"{path}: '{title}': {text}")
    return paths


def check_of_path(delay, group, end, title, path):
    named = ENDPOINT_CHECK.search(end)
    if group == ASYNC_GROUP:
        if not named or named.group(1) != ASYNC_CHECK[delay]:
            raise ReportError(f"{path}: '{title}': path to {end} in group {group} is no "
                              f"{ASYNC_CHECK[delay]} check")
        return ASYNC_CHECK[delay]
    if named:
        raise ReportError(f"{path}: '{title}': {named.group(1)} check to {end} outside group {ASYNC_GROUP}")
    return DATA_CHECK[delay]


def corner_timing(sections, path):
    slacks = {}
    paths = {}
    for corner in CORNERS:
        for delay in ("max", "min"):
            slack_title = f"{delay} {corner} worst slack"
            path_title = f"{delay} {corner} paths"
            rows = group_slacks(need(sections, slack_title, path), slack_title, path)
            found = worst_paths(need(sections, path_title, path), path_title, path)
            for check in (DATA_CHECK[delay], ASYNC_CHECK[delay]):
                paths[(check, corner)] = []
            for group, start, end, slack in found:
                check = check_of_path(delay, group, end, path_title, path)
                paths[(check, corner)].append((start, end, slack))
            data_rows = [slack for group, slack in rows.items() if group != ASYNC_GROUP]
            slacks[(DATA_CHECK[delay], corner)] = min(data_rows) if data_rows else None
            slacks[(ASYNC_CHECK[delay], corner)] = rows.get(ASYNC_GROUP)

            # The worst path of a check must carry its worst slack.
            for check in (DATA_CHECK[delay], ASYNC_CHECK[delay]):
                worst = slacks[(check, corner)]
                listed = [slack for _, _, slack in paths[(check, corner)]]
                if (worst is None) != (not listed):
                    raise ReportError(f"{path}: {check} at {corner}: slack rows and paths disagree")
                if listed and abs(min(listed) - worst) > 0.11:
                    raise ReportError(f"{path}: {check} at {corner}: worst slack {worst} but worst path "
                                      f"{min(listed)}")
    return slacks, paths


def figures(lines, title, path):
    values = {}
    for line in lines:
        text = line.strip()
        if not text:
            continue
        match = FIGURE.match(text)
        if not match:
            raise ReportError(f"{path}: '{title}': cannot read {line!r}")
        values[match.group(1)] = float(match.group(2))
    return values


def corner_figures(path, raw_reset):
    sections = split_sections(read_text(path), path)
    slacks, paths = corner_timing(sections, path)
    result = {"slack": slacks, "paths": paths, "no_check": {}}
    cells = figures(need(sections, "cells", path), "cells", path)
    nets = figures(need(sections, "nets", path), "nets", path)
    pins = figures(need(sections, "asynchronous pins", path), "asynchronous pins", path)
    for key, source in (("cells", cells), ("macros", cells), ("area", cells),
                        ("signal nets", nets), ("unrouted nets", nets),
                        ("asynchronous pins", pins), ("timed asynchronous pins", pins)):
        if key not in source:
            raise ReportError(f"{path}: no figure '{key}'")
        result[key] = source[key]

    # A data check is always expected. Recovery and removal may be absent only
    # where no asynchronous pin exists, or where the only ones take the raw
    # reset, which the constraints leave untimed.
    for corner in CORNERS:
        for check in ("setup", "hold"):
            if slacks[(check, corner)] is None:
                raise ReportError(f"{path}: no {check} check at {corner}")
    async_checks = [slacks[(check, corner)] for check in ("recovery", "removal") for corner in CORNERS]
    if result["asynchronous pins"] == 0:
        reason = "no asynchronous pins"
    elif result["timed asynchronous pins"] == 0 and raw_reset:
        reason = (f"none of {result['asynchronous pins']:.0f} asynchronous pins is timed, "
                  "rst_n is the raw reset (false path)")
    elif result["timed asynchronous pins"] == 0:
        raise ReportError(f"{path}: none of {result['asynchronous pins']:.0f} asynchronous pins is timed")
    else:
        reason = None
    if reason is None:
        for check in ("recovery", "removal"):
            for corner in CORNERS:
                if slacks[(check, corner)] is None:
                    raise ReportError(f"{path}: no {check} check at {corner}, "
                                      f"but {result['timed asynchronous pins']:.0f} asynchronous pins are timed")
    else:
        if any(slack is not None for slack in async_checks):
            raise ReportError(f"{path}: recovery or removal slack with {reason}")
        result["no_check"] = {"recovery": reason, "removal": reason}
    return result


# ROUTER DRC
# The router's report lists one violation per "violation type:" line; the
# stage's metrics give the count at the end of routing. Both must agree.
DRC_LINE = re.compile(r"^(violation type:|\s*srcs:|\s*bbox|\s*congestion|\s*comment:|\s*layer)")


def drc_count(report_path, metrics_path):
    count = 0
    for line in read_text(report_path).splitlines():
        if not line.strip():
            continue
        if not DRC_LINE.match(line):
            raise ReportError(f"{report_path}: cannot read {line!r}")
        if line.startswith("violation type:"):
            count += 1
    try:
        metrics = json.loads(read_text(metrics_path))
    except json.JSONDecodeError as error:
        raise ReportError(f"{metrics_path}: {error}") from error
    key = "detailedroute__route__drc_errors"
    if key not in metrics:
        raise ReportError(f"{metrics_path}: no {key}")
    if int(metrics[key]) != count:
        raise ReportError(f"{report_path}: {count} violations, but {metrics_path} says {metrics[key]}")
    return count


# EQUIVALENCE
# golden_x is dont_care where the reference holds an x, which the proof then
# lets take any value, so only free counts as a full proof.
GOLDEN_X = re.compile(r"^golden_x:\s*(\S+)\s*$", re.MULTILINE)


def equivalence(folder):
    match = GOLDEN_X.search(read_text(folder / "job.yaml"))
    if not match:
        raise ReportError(f"{folder / 'job.yaml'}: no golden_x")
    golden_x = match.group(1)
    log = read_text(folder / "eq.log")
    match = re.search(r"^eqcheck exit (\d+)$", log, re.MULTILINE)
    if not match:
        raise ReportError(f"{folder / 'eq.log'}: no exit status")
    status = int(match.group(1))
    verdict = "none"
    report = folder / "report.json"
    if report.is_file():
        try:
            verdict = json.loads(report.read_text()).get("verdict", "none")
        except json.JSONDecodeError as error:
            raise ReportError(f"{report}: {error}") from error
    elif status == 0:
        raise ReportError(f"missing report {report}")
    return status, verdict, golden_x


# WALL TIME
WALL_LINE = re.compile(r"^wall (\d+) s$")


def wall_time(path):
    text = read_text(path).strip()
    match = WALL_LINE.match(text)
    if not match:
        raise ReportError(f"{path}: cannot read {text!r}")
    return int(match.group(1))


# SIMULATIONS
def netlist_test(folder):
    log = read_text(folder / "sim.log")
    match = re.search(r"^simulator exit (\d+)$", log, re.MULTILINE)
    if not match:
        raise ReportError(f"{folder / 'sim.log'}: no exit status")
    results = folder / "results.xml"
    if not results.is_file():
        raise ReportError(f"missing report {results}")
    try:
        cases = ElementTree.parse(results).getroot().iter("testcase")
    except ElementTree.ParseError as error:
        raise ReportError(f"{results}: {error}") from error
    passed = failed = 0
    for case in cases:
        if case.find("failure") is not None or case.find("error") is not None:
            failed += 1
        else:
            passed += 1
    return int(match.group(1)), passed, failed


def reset_check(folder):
    log = read_text(folder / "sim.log")
    match = re.search(r"^simulator exit (\d+)$", log, re.MULTILINE)
    if not match:
        raise ReportError(f"{folder / 'sim.log'}: no exit status")
    known = "every control output known" in log
    return int(match.group(1)), known


def point_name(text):
    return text.split(" (", 1)[0]


def slack_text(value, width):
    return f"{'none':>{width}}" if value is None else f"{value:{width}.1f}"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", required=True, type=Path, help="the pnr build folder")
    parser.add_argument("--units", required=True, nargs="+")
    parser.add_argument("--raw-reset", nargs="*", default=[],
                        help="units whose rst_n is the raw reset, a false path")
    parser.add_argument("--test", default="test_top_layout")
    args = parser.parse_args()

    failures = []
    errors = []
    rows = []
    failing_paths = []
    notes = []

    for unit in args.units:
        base = args.dir / unit / "flow"
        reports = base / "reports" / "asap7" / unit / "base"
        logs = base / "logs" / "asap7" / unit / "base"
        try:
            corner = corner_figures(reports / "6_corners.rpt", unit in args.raw_reset)
            drc = drc_count(reports / "5_route_drc.rpt", logs / "5_2_route.json")
            eq_status, verdict, golden_x = equivalence(args.dir / unit / "eq")
            wall = wall_time(args.dir / unit / "wall.txt")
        except ReportError as error:
            errors.append(str(error))
            rows.append((unit, None))
            continue
        rows.append((unit, (corner, drc, eq_status, verdict, golden_x, wall)))
        for check in CHECKS:
            for name in CORNERS:
                slack = corner["slack"][(check, name)]
                if slack is not None and slack < 0:
                    failures.append(f"{unit}: {check} slack {slack:.1f} ps at {name}")
                    failing_paths += [(unit, check, name, *path) for path in corner["paths"][(check, name)]
                                      if path[2] < 0]
        if corner["no_check"]:
            notes.append(f"{unit}: no recovery or removal check, {corner['no_check']['recovery']}")
        if drc:
            failures.append(f"{unit}: {drc} router DRC violations")
        if corner["unrouted nets"]:
            failures.append(f"{unit}: {corner['unrouted nets']:.0f} unrouted nets")
        if eq_status != 0:
            failures.append(f"{unit}: equivalence exit {eq_status} ({verdict})")
        if golden_x != "free":
            failures.append(f"{unit}: equivalence with golden_x {golden_x}, an x of the RTL takes any value")

    # UNIT TABLE
    slack_heads = [f"{check[:5]} {name}" for check in CHECKS for name in CORNERS]
    print(f"{'unit':16} {'cells':>7} {'macros':>6} {'area um2':>9} "
          + " ".join(f"{head:>9}" for head in slack_heads)
          + f" {'DRC':>4} {'nets':>6} {'unrouted':>8} {'wall s':>6}  equivalence")
    total_cells = 0
    total_area = 0.0
    for unit, row in rows:
        if row is None:
            print(f"{unit:16} no figures")
            continue
        corner, drc, eq_status, verdict, golden_x, wall = row
        total_cells += int(corner["cells"])
        total_area += corner["area"]
        slacks = " ".join(slack_text(corner["slack"][(check, name)], 9) for check in CHECKS for name in CORNERS)
        print(f"{unit:16} {corner['cells']:7.0f} {corner['macros']:6.0f} {corner['area']:9.1f} {slacks} "
              f"{drc:4d} {corner['signal nets']:6.0f} {corner['unrouted nets']:8.0f} {wall:6d}  "
              f"{verdict.lower()} (exit {eq_status}, golden_x {golden_x})")
    print(f"{'units laid out':16} {total_cells:7d} {'':6} {total_area:9.1f}")
    for note in notes:
        print(note)

    # WORST PATHS
    for check in CHECKS:
        for name in CORNERS:
            worst = [(unit, *path) for unit, row in rows if row is not None
                     for path in row[0]["paths"][(check, name)]]
            if worst:
                unit, start, end, slack = min(worst, key=lambda path: path[3])
                print(f"worst {check} at {name}: {slack:.1f}  {unit}: {point_name(start)} -> {point_name(end)}")
    if failing_paths:
        print("failing paths:")
        for unit, check, name, start, end, slack in sorted(failing_paths, key=lambda path: path[5]):
            print(f"  {slack:8.1f}  {check} {name}  {unit}: {point_name(start)} -> {point_name(end)}")

    # NETLIST RUNS
    top = args.dir / "top"
    try:
        status, passed, failed = netlist_test(top / args.test)
        print(f"netlist test {args.test}: {passed} passed, {failed} failed, simulator exit {status}")
        if failed or not passed or status:
            failures.append(f"netlist test {args.test}: {failed} failed, simulator exit {status}")
    except ReportError as error:
        errors.append(str(error))
    try:
        status, known = reset_check(top / "reset_x")
        print(f"reset from X: {'control outputs known' if known and not status else 'unknown outputs'}, "
              f"simulator exit {status}")
        if status or not known:
            failures.append("reset from X: control outputs not known")
    except ReportError as error:
        errors.append(str(error))

    for message in errors:
        print(f"FAIL: pnr report: {message}")
    for message in failures:
        print(f"FAIL: pnr: {message}")
    if errors or failures:
        return 1
    print("pnr: pass")
    return 0


if __name__ == "__main__":
    sys.exit(main())
