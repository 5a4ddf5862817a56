import argparse
import fnmatch
import os
import re
import subprocess
import sys
import xml.etree.ElementTree as ET
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))
from check_results import check  # noqa: E402


# COVERAGE FILES
def types_only(source):
    """True for a package that declares no function, task or process."""
    code = re.sub(r"//.*", "", source.read_text(errors="replace"))
    return (re.search(r"^\s*package\b", code, re.M) is not None
            and re.search(r"\b(function|task|always\w*|initial|assign)\b", code) is None)


def wiring_only(source):
    """True for a module of instances and continuous assignments, which has no line or branch point."""
    code = re.sub(r"//.*", "", source.read_text(errors="replace"))
    return (re.search(r"^\s*module\b", code, re.M) is not None
            and re.search(r"\b(function|task|always\w*|initial|if|case)\b|\?", code) is None)


def read_points(path):
    """Return (fields, count) of every point of a Verilator coverage file."""
    points = []
    for line in path.read_text(errors="replace").splitlines():
        if not line.startswith("C '"):
            continue
        key, count = line[3:].rsplit("' ", 1)
        fields = dict(part.split("\x02", 1) for part in key.split("\x01")[1:])
        points.append((fields, int(count)))
    return points


def write_points(path, points):
    with path.open("w") as out:
        out.write("# SystemC::Coverage-3\n")
        for fields, count in points:
            key = "".join(f"\x01{name}\x02{value}" for name, value in fields.items())
            out.write(f"C '{key}' {count}\n")


def repository_path(name):
    path = Path(os.path.normpath(name))
    return str(path.relative_to(ROOT)) if path.is_relative_to(ROOT) else str(path)


def lines_of(fields):
    """Source lines of a point, from its span list such as 132-135,137."""
    lines = []
    for part in filter(None, fields.get("S", "").split(",")):
        first, _, last = part.partition("-")
        lines += range(int(first), int(last or first) + 1)
    return lines


# EXCLUSIONS
ENTRY = re.compile(r'(\S+)\s*(?:"([^"]*)"\s*)?(?:"([^"]*)"\s*)?(.*)')


def read_exclusions(path):
    """Each entry is a file pattern, an optional first and last line text and a reason."""
    entries = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        pattern, first, last, reason = ENTRY.fullmatch(line).groups()
        entries.append({"where": f"{path.name}:{number}", "pattern": pattern, "first": first,
                        "last": last, "reason": reason, "range": None, "used": False})
    return entries


def place_exclusions(entries, problems):
    """Turn each line text into a line range of its file."""
    for entry in entries:
        if not entry["reason"]:
            problems.append(f"exclusion {entry['where']} gives no reason")
        if entry["first"] is None:
            continue
        source = ROOT / entry["pattern"]
        if not source.is_file():
            problems.append(f"exclusion {entry['where']}: no file {entry['pattern']}")
            continue
        lines = source.read_text().splitlines()
        found = [number for number, line in enumerate(lines, 1) if entry["first"] in line]
        if len(found) != 1:
            problems.append(f"exclusion {entry['where']}: text found on {len(found)} lines, "
                            "needs exactly one")
            continue
        last = found[0]
        if entry["last"] is not None:
            ends = [number for number in range(found[0], len(lines) + 1)
                    if entry["last"] in lines[number - 1]]
            if not ends:
                problems.append(f"exclusion {entry['where']}: no last line after {found[0]}")
                continue
            last = ends[0]
        entry["range"] = (found[0], last)


def excluded(fields, entries):
    for entry in entries:
        if entry["first"] is None:
            hit = fnmatch.fnmatch(fields["f"], entry["pattern"])
        else:
            hit = (fields["f"] == entry["pattern"] and entry["range"] is not None
                   and entry["range"][0] <= int(fields["l"]) <= entry["range"][1])
        if hit:
            entry["used"] = True
            return True
    return False


# SUMMARY
def tally(points):
    """Hit and total lines and branches per file, merged over instances."""
    line_hits = defaultdict(int)
    branch_hits = defaultdict(int)
    for fields, count in points:
        name = fields["f"]
        if fields.get("t") not in ("line", "branch"):
            continue
        for line in lines_of(fields):
            line_hits[name, line] = max(line_hits[name, line], count)
        if fields.get("t") == "branch":
            key = (name, fields["l"], fields.get("n"), fields.get("o"))
            branch_hits[key] = max(branch_hits[key], count)
    files = defaultdict(lambda: [0, 0, 0, 0])
    for (name, _), count in line_hits.items():
        files[name][0] += count > 0
        files[name][1] += 1
    for (name, *_), count in branch_hits.items():
        files[name][2] += count > 0
        files[name][3] += 1
    return files


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def cover_points(folders):
    """Sum the bins of every cocotb-coverage point over the runs."""
    found = [folder / "coverage.xml" for folder in folders if (folder / "coverage.xml").is_file()]
    points = {}
    for path in found:
        for item in ET.parse(path).getroot().iter():
            bins = [child for child in item if "hits" in child.attrib]
            if not bins:
                continue
            point = points.setdefault(item.get("abs_name"), {
                "at_least": int(item.get("at_least", 1)), "bins": defaultdict(int)})
            for child in bins:
                point["bins"][child.get("bin")] += int(child.get("hits"))
    return found, points


def main():
    global ROOT
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("--min", type=float, default=90.0)
    parser.add_argument("--points-min", type=float, default=100.0)
    parser.add_argument("--exclusions", type=Path, required=True)
    parser.add_argument("--source-root", type=Path, default=ROOT,
                        help="tree whose rtl/ the coverage files were measured on")
    parser.add_argument("folders", nargs="*", type=Path)
    args = parser.parse_args()
    ROOT = args.source_root.resolve()
    args.out = args.out.resolve()
    problems = []

    # RUNS
    if not args.folders:
        print("FAIL: coverage: no test declared")
        return 1
    (args.out / "runs").mkdir(parents=True, exist_ok=True)
    for stale in (args.out / "runs").glob("*.dat"):
        stale.unlink()
    runs = []
    for folder in args.folders:
        passed, failed, *_, found = check(folder)
        problems += [f"{folder.name}: {problem}" for problem in found]
        data = folder / "coverage.dat"
        if not data.is_file():
            problems.append(f"{folder.name}: no coverage file {data}")
            continue
        points = [({**fields, "f": repository_path(fields["f"])}, count)
                  for fields, count in read_points(data)]
        if not points:
            problems.append(f"{folder.name}: empty coverage file {data}")
            continue
        write_points(args.out / "runs" / f"{folder.name}.dat", points)
        runs.append(args.out / "runs" / f"{folder.name}.dat")
        print(f"{folder.name}: {passed} passed, {failed} failed, {len(points)} points")
    if not runs:
        problems.append("no run left coverage")
        for problem in problems:
            print(f"FAIL: coverage: {problem}")
        return 1

    # MERGE
    merged = args.out / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged), *map(str, runs)],
                   cwd=ROOT, check=True, stdout=subprocess.DEVNULL)
    exclusions = read_exclusions(args.exclusions)
    place_exclusions(exclusions, problems)
    kept, dropped, measured = [], 0, set()
    for fields, count in read_points(merged):
        if not fields["f"].startswith("rtl/"):
            continue
        measured.add(fields["f"])
        if excluded(fields, exclusions):
            dropped += 1
            continue
        kept.append((fields, count))
    for entry in exclusions:
        if not entry["used"] and (entry["first"] is None or entry["range"] is not None):
            problems.append(f"exclusion {entry['where']} matches no coverage point")
    rtl = args.out / "rtl.dat"
    write_points(rtl, kept)
    subprocess.run(["verilator_coverage", "--annotate", str(args.out / "annotated"),
                    "--annotate-min", "1", str(rtl)],
                   cwd=ROOT, check=True, stdout=subprocess.DEVNULL)
    subprocess.run(["verilator_coverage", "--write-info", str(args.out / "rtl.info"), str(rtl)],
                   cwd=ROOT, check=True, stdout=subprocess.DEVNULL)

    # LINES AND BRANCHES
    files = tally(kept)
    rows_types_only = []
    whole = [entry["pattern"] for entry in exclusions if entry["first"] is None]
    for source in sorted((ROOT / "rtl").glob("*.sv")):
        name = str(source.relative_to(ROOT))
        if name in measured or any(fnmatch.fnmatch(name, pattern) for pattern in whole):
            continue
        # A package of types and constants alone holds nothing to execute.
        if types_only(source):
            rows_types_only.append(f"{name} declares types only and has no coverage point")
            continue
        if wiring_only(source):
            rows_types_only.append(f"{name} holds only instances and wiring and has no coverage point")
            continue
        problems.append(f"{name} has no coverage point in any run")
    rows = [f"{'file':<32} {'lines':>15} {'branches':>15}"]
    totals = [0, 0, 0, 0]
    for name in sorted(files):
        counts = files[name]
        totals = [a + b for a, b in zip(totals, counts)]
        rows.append(f"{name:<32} {counts[0]:>5}/{counts[1]:<5}{percent(*counts[:2]):5.1f}% "
                    f"{counts[2]:>5}/{counts[3]:<5}{percent(*counts[2:]):5.1f}%")
    line_percent = percent(*totals[:2])
    branch_percent = percent(*totals[2:])
    rows.append(f"{'total':<32} {totals[0]:>5}/{totals[1]:<5}{line_percent:5.1f}% "
                f"{totals[2]:>5}/{totals[3]:<5}{branch_percent:5.1f}%")
    rows.append(f"{dropped} points excluded by {len(exclusions)} entries")
    rows += rows_types_only
    if line_percent < args.min:
        problems.append(f"line coverage {line_percent:.1f}% is below {args.min:g}%")
    if branch_percent < args.min:
        problems.append(f"branch coverage {branch_percent:.1f}% is below {args.min:g}%")

    # COVER POINTS
    found, points = cover_points(args.folders)
    if not found:
        problems.append("no run recorded cover points (coverage.xml)")
    rows.append("")
    rows.append(f"{'cover point':<40} {'bins':>11}  missing")
    for name in sorted(points):
        point = points[name]
        missing = [label for label, hits in point["bins"].items() if hits < point["at_least"]]
        size = len(point["bins"])
        value = percent(size - len(missing), size)
        rows.append(f"{name:<40} {size - len(missing):>4}/{size:<4}{value:5.1f}%  "
                    f"{' '.join(missing[:8])}{' ...' if len(missing) > 8 else ''}")
        if value < args.points_min:
            problems.append(f"cover point {name} at {value:.1f}%, below {args.points_min:g}%")

    (args.out / "summary.txt").write_text("\n".join(rows) + "\n")
    print("\n".join(rows))
    for problem in problems:
        print(f"FAIL: coverage: {problem}")
    print(f"coverage: lines {line_percent:.1f}%, branches {branch_percent:.1f}%, "
          f"{'pass' if not problems else 'fail'}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
