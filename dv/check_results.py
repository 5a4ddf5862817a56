import argparse
import sys
import xml.etree.ElementTree as ET
from pathlib import Path


def check(folder: Path) -> tuple[int, int, int, list[str]]:
    """Return passed, failed, skipped and problems of one folder's run."""
    results = folder / "results.xml"
    log = folder / "sim.log"
    problems = []

    # Simulator status
    last = log.read_text(errors="replace").splitlines()[-1:] if log.is_file() else []
    if not last or not last[0].startswith("simulator exit "):
        problems.append(f"no simulator status in {log}")
    elif last[0] == "simulator exit 124":
        problems.append(f"simulator timed out, see {log}")
    elif last[0] != "simulator exit 0":
        problems.append(f"simulator ended abnormally ({last[0]}), see {log}")

    # Test cases
    if not results.is_file():
        problems.append(f"no results file {results}")
        return 0, 1, 0, problems
    try:
        cases = ET.parse(results).getroot().findall(".//testcase")
    except ET.ParseError as error:
        problems.append(f"unreadable results file {results}: {error}")
        return 0, 1, 0, problems
    if not cases:
        problems.append(f"no test ran ({results})")
        return 0, 1, 0, problems
    failed = [c.get("name") for c in cases
              if c.find("failure") is not None or c.find("error") is not None]
    problems += [f"test {name} failed" for name in failed]
    # Expected failures of listed known issues are reported as skipped
    skipped = [c.get("name") for c in cases
               if c.find("skipped") is not None and c.get("name") not in failed]

    # A bad simulator exit with all cases passed still counts once
    failed_count = len(failed)
    if problems and not failed:
        failed_count = 1
    return len(cases) - len(failed) - len(skipped), failed_count, len(skipped), problems


def main() -> int:
    parser = argparse.ArgumentParser()
    parser.add_argument("--total", metavar="WORD",
                        help="also print a closing line 'WORD: N passed, N failed'")
    parser.add_argument("folders", nargs="*", type=Path)
    args = parser.parse_args()

    if not args.folders:
        print("FAIL: no test declared")
        if args.total:
            print(f"{args.total}: 0 passed, 1 failed")
        return 1

    passed_sum = failed_sum = skipped_sum = 0
    for folder in args.folders:
        passed, failed, skipped, problems = check(folder)
        for problem in problems:
            print(f"FAIL: {folder.name}: {problem}")
        tail = f", {skipped} skipped" if skipped else ""
        print(f"{folder.name}: {passed} passed, {failed} failed{tail}")
        passed_sum += passed
        failed_sum += failed
        skipped_sum += skipped

    if args.total:
        tail = f", {skipped_sum} skipped" if skipped_sum else ""
        print(f"{args.total}: {passed_sum} passed, {failed_sum} failed{tail}")
    return 1 if failed_sum else 0


if __name__ == "__main__":
    sys.exit(main())
