import argparse
import os
import sys
import xml.etree.ElementTree as ET
from collections import defaultdict
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from report import ROOT, check, lines_of, read_points  # noqa: E402

DEFAULT_SECONDS = 60


# POINTS OF ONE RUN
def source_name(name, root):
    path = Path(os.path.normpath(name))
    return str(path.relative_to(root)) if path.is_relative_to(root) else str(path)


def code_points(data, root):
    """Lines and branches under rtl/ that the run hit, keyed as the report merges them."""
    hit = set()
    for fields, count in read_points(data):
        name = source_name(fields["f"], root)
        if not name.startswith("rtl/") or count <= 0:
            continue
        kind = fields.get("t")
        if kind in ("line", "branch"):
            hit.update(("line", name, line) for line in lines_of(fields))
        if kind == "branch":
            hit.add(("branch", name, fields["l"], fields.get("n"), fields.get("o")))
        elif kind != "line":
            hit.add((kind, name, fields["l"], fields.get("n"), fields.get("o")))
    return hit


def bin_hits(folder):
    """Hits of every cover point bin in the run, and each bin's goal."""
    hits, goals = {}, {}
    path = folder / "coverage.xml"
    if not path.is_file():
        return hits, goals
    for item in ET.parse(path).getroot().iter():
        for child in item:
            if "hits" in child.attrib:
                key = ("bin", item.get("abs_name"), child.get("bin"))
                hits[key] = hits.get(key, 0) + int(child.get("hits"))
                goals[key] = int(item.get("at_least", 1))
    return hits, goals


# UNIQUE POINTS
def unique_points(names, runs, goals):
    """Points that each run reaches and the other runs of names together do not."""
    line_count = defaultdict(int)
    bin_total = defaultdict(int)
    for name in names:
        for key in runs[name]["code"]:
            line_count[key] += 1
        for key, hits in runs[name]["bins"].items():
            bin_total[key] += hits
    unique = {}
    for name in names:
        own = [key for key in runs[name]["code"] if line_count[key] == 1]
        own += [key for key, hits in runs[name]["bins"].items()
                if hits and bin_total[key] >= goals[key] > bin_total[key] - hits]
        unique[name] = sorted(own, key=str)
    return unique


def read_table(path):
    table = {}
    if path:
        for line in Path(path).read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                name, seconds = line.split()
                table[name] = int(seconds)
    return table


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--source-root", type=Path, default=ROOT,
                        help="tree whose rtl/ the coverage files were measured on")
    parser.add_argument("--seconds", help="expected seconds of the CI jobs")
    parser.add_argument("--model", action="append", default=[], metavar="SET=MODEL",
                        help="model of every coverage set, including sets without data")
    parser.add_argument("--keep", action="append", default=[], metavar="SET",
                        help="set that is not judged, such as one whose unit changed")
    parser.add_argument("--dropped", action="append", default=[], metavar="SET",
                        help="set that the coverage stage leaves out, checked against the rest")
    parser.add_argument("--show", type=int, default=6, help="unique points listed per set")
    parser.add_argument("folders", nargs="+", type=Path)
    args = parser.parse_args()
    root = args.source_root.resolve()
    table = read_table(args.seconds)
    models = dict(item.split("=", 1) for item in args.model)

    # RUNS
    # A run that failed, crashed or left no points is not judged, and its points
    # count for nothing.
    runs, goals, missing = {}, {}, []
    for folder in args.folders:
        data = folder / "coverage.dat"
        passed, failed, *_, found = check(folder) if folder.is_dir() else (0, 0, ["no folder"])
        if not data.is_file() or failed or found or not read_points(data):
            missing.append(folder.name)
            continue
        hits, bin_goals = bin_hits(folder)
        goals.update(bin_goals)
        runs[folder.name] = {"code": code_points(data, root), "bins": hits}
    everyone = set(models) | set(runs) | set(missing)

    def cost(name, left):
        seconds = table.get(f"coverage-run-{name}", DEFAULT_SECONDS)
        model = models.get(name)
        if model and not any(models.get(other) == model for other in left - {name}):
            seconds += table.get(f"coverage-build-{model}", DEFAULT_SECONDS)
        return seconds

    # FIRST COUNT
    unique = unique_points(sorted(runs), runs, goals)
    print(f"{'set':<28} {'points':>7} {'unique':>7} {'seconds':>8}")
    for name in sorted(runs):
        reached = len(runs[name]["code"]) + sum(1 for hits in runs[name]["bins"].values() if hits)
        print(f"{name:<28} {reached:>7} "
              f"{len(unique[name]):>7} {cost(name, everyone):>8}")
        for key in unique[name][:args.show]:
            print(f"    {' '.join(map(str, key))}")
    for name in sorted(missing):
        print(f"{name:<28} no passing run with a coverage file, kept")

    # GREEDY DROP
    left = set(everyone)
    judged = set(runs) - set(args.keep)
    dropped = []
    while True:
        unique = unique_points(sorted(set(runs) & left), runs, goals)
        free = [name for name in sorted(judged & left) if not unique[name]]
        if not free:
            break
        name = max(free, key=lambda name: (cost(name, left), name))
        dropped.append((name, cost(name, left)))
        left.discard(name)

    print()
    print(f"kept without judgement: {' '.join(sorted(set(args.keep) & everyone)) or 'none'}")
    print(f"drop order, most expensive first ({sum(s for _, s in dropped)} s):")
    for name, seconds in dropped:
        print(f"  {name:<28} {seconds:>6} s")
    if not dropped:
        print("  none")

    # NAMED DROP LIST
    # Every named set is checked against the sets that stay, all named sets left out.
    problems = []
    named = set(args.dropped)
    stay = sorted(set(runs) - named)
    reach = {key for name in stay for key in runs[name]["code"]}
    bins = defaultdict(int)
    for name in stay:
        for key, hits in runs[name]["bins"].items():
            bins[key] += hits
    if named:
        print()
        print("named drop list, checked against the sets that stay:")
    for name in args.dropped:
        if name not in runs:
            problems.append(f"{name} has no passing run with a coverage file, so it cannot be dropped")
            continue
        if name in args.keep:
            problems.append(f"{name} is not judged, so it cannot be dropped")
        alone = [key for key in runs[name]["code"] if key not in reach]
        alone += [key for key, hits in runs[name]["bins"].items()
                  if hits and bins[key] < goals[key] <= bins[key] + hits]
        if alone:
            problems.append(f"{name} alone reaches {len(alone)} points, "
                            f"such as {' '.join(map(str, sorted(alone, key=str)[0]))}")
        share = sorted(((len(runs[name]["code"] & runs[other]["code"]), other) for other in stay),
                       reverse=True)[:3]
        print(f"  {name:<28} {len(alone)} points of its own; most shared with "
              + ", ".join(f"{other} ({count})" for count, other in share))
    for problem in problems:
        print(f"FAIL: coverage-redundant: {problem}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
