import json
import sys
from pathlib import Path


def main() -> int:
    name, status, record_path, log_path = sys.argv[1], int(sys.argv[2]), Path(sys.argv[3]), Path(sys.argv[4])
    log = log_path.read_text(errors="replace") if log_path.is_file() else ""

    # The run record is written by a second gatesyn process and only counts
    # when its exit code is the one the shell saw.
    problem = None
    try:
        record = json.loads(record_path.read_text())
        end = record["end"]
        if record["exit_code"] != status:
            problem = f"record says exit {record['exit_code']}, gatesyn returned {status}"
        elif end != "pass" or status != 0:
            reasons = "; ".join(f"{r.get('code')} {r.get('detail')}" for r in record.get("reasons", []))
            problem = f"{end}: {reasons or 'no reason given'}"
    except (OSError, ValueError, KeyError, TypeError) as error:
        problem = f"no readable run record ({error}), gatesyn returned {status}"

    if problem:
        lines = [line for line in log.splitlines() if not line.startswith(("generated-by:", "Note:"))]
        print("\n".join(lines[-40:]))
        print(f"FAIL: elab {name}: {problem}, see {log_path}")
        return 1
    print(f"elab {name}: pass")
    return 0


if __name__ == "__main__":
    sys.exit(main())
