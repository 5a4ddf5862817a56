import argparse
import csv
import io
import json
import re
import subprocess
import sys
from pathlib import Path


def options(folder):
    """Mode, depth and engine of a task from the config that sby wrote, and
    whether its registers without reset start at zero."""
    text = (folder / "config.sby").read_text()
    sections = {}
    name = None
    for line in text.splitlines():
        match = re.match(r"\[(\w+)\]", line.strip())
        if match:
            name = match.group(1)
            sections[name] = []
        elif name and line.strip() and not line.startswith("#"):
            sections[name].append(line.strip())
    settings = dict(line.split(None, 1) for line in sections.get("options", []) if " " in line)
    engine = sections.get("engines", ["?"])[0]
    zero_start = any(line.startswith("zinit") for line in sections.get("script", []))
    return settings.get("mode", "bmc"), int(settings.get("depth", "20")), engine, zero_start


def properties(folder):
    """Assertion and cover names of the model, in source order."""
    design = json.loads((folder / "model" / "design.json").read_text())
    found = []
    for module in design["modules"]:
        for sort in module["cell_sorts"]:
            if sort["type"] != "$check":
                continue
            for cell in sort["cells"]:
                flavor = cell["parameters"].get("FLAVOR")
                if flavor in ("assert", "cover"):
                    line = int(re.search(r":(\d+)\.", cell["attributes"].get("src", ":0.")).group(1))
                    found.append((line, cell["name"].replace("\\", ""), flavor))
    return [(name, flavor) for _, name, flavor in sorted(found)]


def statuses(folder):
    """Per-property status and depth that the engines recorded."""
    result = subprocess.run(["sby", "--statusfmt", "csv", str(folder)],
                            capture_output=True, text=True, check=False)
    table = {}
    for row in csv.DictReader(io.StringIO(result.stdout)):
        name = row["name"].split(".", 1)[-1].replace("\\", "")
        table[name] = (row["status"], row["depth"])
    return table


def btor_reached(folder):
    """Covers that the btor engine reached, by name, with their steps. The
    engine numbers its targets in the order of the model's bad lines."""
    model = folder / "model" / "design_btor.btor"
    log = folder / "logfile.txt"
    if not model.is_file() or not log.is_file():
        return {}
    names = [line.split()[3] for line in model.read_text().splitlines()
             if len(line.split()) > 3 and line.split()[1] == "bad"]
    reached = {}
    pattern = r"bad state property (\d+) reachable at bound k = (\d+)"
    for number, step in re.findall(pattern, log.read_text(errors="replace")):
        if int(number) < len(names):
            reached[names[int(number)].replace("\\", "")] = ("PASS", step)
    return reached


def elapsed(folder):
    log = folder / "logfile.txt"
    match = re.search(r"Elapsed clock time \[H:MM:SS \(secs\)\]: \S+ \((\d+)\)",
                      log.read_text(errors="replace") if log.is_file() else "")
    return int(match.group(1)) if match else None


def report(folder):
    """Print the task's lines and return True when it passes."""
    task = folder.name
    status_file = folder / "status"
    if not status_file.is_file() or not (folder / "model" / "design.json").is_file():
        print(f"{task}: FAIL, did not run to the end (see {folder}/logfile.txt)")
        return False
    status = status_file.read_text().split()[0]
    mode, depth, engine, zero_start = options(folder)
    seconds = elapsed(folder)
    table = statuses(folder)
    if mode == "cover":
        for name, entry in btor_reached(folder).items():
            if table.get(name, (None, None))[0] != "PASS":
                table[name] = entry
    passed = status == "PASS"
    for name, flavor in properties(folder):
        if (flavor == "cover") != (mode == "cover"):
            continue
        recorded, step = table.get(name, (None, None))
        if flavor == "cover":
            if recorded == "PASS" and str(step).isdigit():
                line = f"reached at step {step}, trace length {int(step) + 1} cycles"
            elif recorded == "PASS":
                line = "FAIL, reached with no trace length recorded"
                passed = False
            else:
                line = f"FAIL, not reached within {depth} steps" if status == "PASS" else "undecided"
                passed = False
        elif recorded == "FAIL":
            line = f"FAIL at step {step}"
        elif status != "PASS" and not (mode == "prove" and recorded == "PASS"):
            line = "undecided"
        elif mode == "prove" and engine.startswith("abc"):
            line = "proved (unbounded, abc pdr)"
        elif mode == "prove":
            line = f"proved (unbounded, k-induction at depth {depth})"
        else:
            line = f"bounded, no failure in {depth} cycles from reset"
            if zero_start:
                line += ", unreset registers and RAMs started at zero"
        print(f"{task} {name}: {line}")
    tail = f" in {seconds} s" if seconds is not None else ""
    print(f"{task}: {status}{tail}")
    return passed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folders", nargs="+", type=Path)
    args = parser.parse_args()
    results = [report(folder) for folder in args.folders]
    failed = results.count(False)
    print(f"formal: {len(results) - failed} tasks passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
