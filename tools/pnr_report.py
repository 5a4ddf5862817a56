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
# 6_corners.rpt is written by the layout's final hook: "== title" sections.
SLACK_ROW = re.compile(r"^(\S+)\s+(-?\d+(?:\.\d+)?)$")
SLACK_HEAD = re.compile(r"^Group\s+Slack$")
RULE = re.compile(r"^-+$")
FIGURE = re.compile(r"^(cells|macros|area|signal nets|unrouted nets) (-?\d+(?:\.\d+)?)$")


def split_sections(text, path):
    sections = {}
    title = None
    for line in text.splitlines():
        if line.startswith("== "):
            title = line[3:].strip()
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


def worst_slack(lines, title, path):
    slacks = []
    for line in lines:
        text = line.strip()
        if not text or SLACK_HEAD.match(text) or RULE.match(text):
            continue
        match = SLACK_ROW.match(text)
        if not match:
            raise ReportError(f"{path}: '{title}': cannot read {line!r}")
        slacks.append(float(match.group(2)))
    if not slacks:
        raise ReportError(f"{path}: '{title}' gives no slack")
    return min(slacks)


def worst_paths(lines, title, path):
    paths = []
    start = end = None
    for line in lines:
        text = line.strip()
        if text.startswith("Startpoint:"):
            start, end = text.split(":", 1)[1].strip(), None
        elif text.startswith("Endpoint:"):
            end = text.split(":", 1)[1].strip()
        elif text.endswith("(MET)") or text.endswith("(VIOLATED)"):
            match = re.match(r"^(-?\d+(?:\.\d+)?)\s+slack \((MET|VIOLATED)\)$", text)
            if not match or start is None or end is None:
                raise ReportError(f"{path}: '{title}': cannot read {line!r}")
            paths.append((start, end, float(match.group(1))))
            start = end = None
        elif text.startswith("[ERROR") or text.startswith("Error"):
            raise ReportError(f"{path}: '{title}': {text}")
    if not paths:
        raise ReportError(f"{path}: '{title}' holds no path")
    return paths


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


def corner_figures(path):
    sections = split_sections(read_text(path), path)
    result = {
        "setup": worst_slack(need(sections, "setup WC worst slack", path), "setup", path),
        "hold": worst_slack(need(sections, "hold BC worst slack", path), "hold", path),
        "setup_paths": worst_paths(need(sections, "setup WC paths", path), "setup paths", path),
        "hold_paths": worst_paths(need(sections, "hold BC paths", path), "hold paths", path),
    }
    cells = figures(need(sections, "cells", path), "cells", path)
    nets = figures(need(sections, "nets", path), "nets", path)
    for key, source in (("cells", cells), ("macros", cells), ("area", cells),
                        ("signal nets", nets), ("unrouted nets", nets)):
        if key not in source:
            raise ReportError(f"{path}: no figure '{key}'")
        result[key] = source[key]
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


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", required=True, type=Path, help="the pnr build folder")
    parser.add_argument("--units", required=True, nargs="+")
    parser.add_argument("--test", default="test_top_layout")
    args = parser.parse_args()

    failures = []
    errors = []
    rows = []
    late_paths = []
    early_paths = []

    for unit in args.units:
        base = args.dir / unit / "flow"
        reports = base / "reports" / "asap7" / unit / "base"
        logs = base / "logs" / "asap7" / unit / "base"
        try:
            corner = corner_figures(reports / "6_corners.rpt")
            drc = drc_count(reports / "5_route_drc.rpt", logs / "5_2_route.json")
            eq_status, verdict, golden_x = equivalence(args.dir / unit / "eq")
            wall = wall_time(args.dir / unit / "wall.txt")
        except ReportError as error:
            errors.append(str(error))
            rows.append((unit, None))
            continue
        rows.append((unit, (corner, drc, eq_status, verdict, golden_x, wall)))
        if corner["setup"] < 0:
            failures.append(f"{unit}: setup slack {corner['setup']:.1f} ps at WC")
            late_paths += [(unit, *path) for path in corner["setup_paths"] if path[2] < 0]
        if corner["hold"] < 0:
            failures.append(f"{unit}: hold slack {corner['hold']:.1f} ps at BC")
            early_paths += [(unit, *path) for path in corner["hold_paths"] if path[2] < 0]
        if drc:
            failures.append(f"{unit}: {drc} router DRC violations")
        if corner["unrouted nets"]:
            failures.append(f"{unit}: {corner['unrouted nets']:.0f} unrouted nets")
        if eq_status != 0:
            failures.append(f"{unit}: equivalence exit {eq_status} ({verdict})")
        if golden_x != "free":
            failures.append(f"{unit}: equivalence with golden_x {golden_x}, an x of the RTL takes any value")

    # UNIT TABLE
    print(f"{'unit':16} {'cells':>7} {'macros':>6} {'area um2':>9} {'setup WC':>9} "
          f"{'hold BC':>8} {'DRC':>4} {'nets':>6} {'unrouted':>8} {'wall s':>6}  equivalence")
    total_cells = 0
    total_area = 0.0
    for unit, row in rows:
        if row is None:
            print(f"{unit:16} no figures")
            continue
        corner, drc, eq_status, verdict, golden_x, wall = row
        total_cells += int(corner["cells"])
        total_area += corner["area"]
        print(f"{unit:16} {corner['cells']:7.0f} {corner['macros']:6.0f} {corner['area']:9.1f} "
              f"{corner['setup']:9.1f} {corner['hold']:8.1f} {drc:4d} {corner['signal nets']:6.0f} "
              f"{corner['unrouted nets']:8.0f} {wall:6d}  {verdict.lower()} (exit {eq_status}, golden_x {golden_x})")
    print(f"{'units laid out':16} {total_cells:7d} {'':6} {total_area:9.1f}")

    for title, paths in (("failing setup paths at WC", late_paths), ("failing hold paths at BC", early_paths)):
        if paths:
            print(title + ":")
            for unit, start, end, slack in sorted(paths, key=lambda path: path[3]):
                print(f"  {slack:8.1f}  {unit}: {start} -> {end}")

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
