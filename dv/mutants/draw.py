#!/usr/bin/env python3
import argparse
import random
import re
import subprocess
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[1]
TABLE = HERE / "mutants.tsv"
SHARES = HERE / "shares.tsv"
TESTS_MK = ROOT / "dv" / "tests.mk"
RANDOM_SOURCE = HERE / "random_source.bin"
COLUMNS = ["id", "file", "line", "old", "new", "unit", "kind", "test", "waiver"]
TABLE_HEADER = (
    "# Deliberate one-line faults in copies of the RTL, to show that the tests catch them.\n"
    "# They are test bugs on purpose and never part of the design.\n"
    + "\t".join(COLUMNS) + "\n"
)

DECLARATION = re.compile(
    r"^\s*(logic|wire|reg|bit|byte|int|integer|genvar|localparam|parameter|typedef|input|output|"
    r"inout|import|export|module|endmodule|package|endpackage|function|endfunction|task|endtask|"
    r"interface|endinterface|generate|endgenerate|always_ff|always_comb|always_latch|always|"
    r"initial|for|struct|enum|union|`\w+)\b|^\s*[\w:]+_[te]\b"
)
ELABORATION_CHECK = re.compile(r"^\s*\$(error|fatal|warning|info)\b")
STRUCTURE = re.compile(r"^(begin|end|else|endcase|default\s*:|[(){}\[\];,\s])*$")
NONBLOCKING = re.compile(r"^[\w.\[\]:]+\s*<=")
RESET_IF = re.compile(r"\bif\s*\(\s*[!~]\s*rst\w*_n\s*\)")
CONTROL = re.compile(
    r"\b(if|case)\b|rst|valid|ready|_en\b|_en_|enable|state|busy|done|start|stall|full|empty|ptr|"
    r"count|req|ack|grant|sel"
)
COMPARE = re.compile(r"(?<![<>=!-])(<=|>=|<|>)(?![<>=])")
LITERAL = re.compile(r"\b(\d+)'([bdhoBDHO])([0-9a-fA-F_]+)\b")
PLAIN_LITERAL = re.compile(r"'([01])\b")


def condition_span(code, start):
    """Return the span inside the parentheses that open after position start."""
    open_at = code.find("(", start)
    if open_at < 0:
        return None
    depth = 0
    for index in range(open_at, len(code)):
        depth += {"(": 1, ")": -1}.get(code[index], 0)
        if depth == 0:
            return open_at + 1, index
    return None


def in_reset_branch(lines, index):
    code = split_comment(lines[index])[0].strip()
    if RESET_IF.search(code):
        return True
    if re.match(r"(else|end)\b", code):
        return False
    for back in range(index - 1, -1, -1):
        text = split_comment(lines[back])[0].strip()
        if not text or text == "begin" or NONBLOCKING.match(text):
            continue
        return bool(RESET_IF.search(text)) and text.endswith(("begin", ")"))
    return False


def in_always_ff(lines, index):
    for back in range(index, -1, -1):
        match = re.search(r"\b(always_ff|always_comb|always|assign|module|endmodule)\b", lines[back])
        if match:
            return match.group(1) == "always_ff"
    return False


# FAULT OPERATORS
def invert_condition(code, lines, index):
    match = re.search(r"\bif\s*\(", code)
    span = match and condition_span(code, match.start())
    if not span:
        return None
    first, last = span
    return f"{code[:first]}!({code[first:last]}){code[last:]}"


def swap_equality(code, lines, index):
    match = re.search(r"(?<![=!<>])(==|!=)(?![=?])", code)
    if not match:
        return None
    swapped = "!=" if match.group(1) == "==" else "=="
    return code[:match.start()] + swapped + code[match.end():]


def swap_and_or(code, lines, index):
    match = re.search(r"&&|\|\||(?<![&|~^])&(?![&=])|(?<![&|~^])\|(?![|=\-])", code)
    if not match:
        return None
    swapped = {"&&": "||", "||": "&&", "&": "|", "|": "&"}[match.group(0)]
    return code[:match.start()] + swapped + code[match.end():]


def constant_by_one(code, lines, index):
    match = LITERAL.search(code)
    if match:
        width, base, digits = int(match.group(1)), match.group(2).lower(), match.group(3).replace("_", "")
        radix = {"b": 2, "o": 8, "d": 10, "h": 16}[base]
        value = int(digits, radix)
        value = value + 1 if value + 1 < (1 << width) else value - 1
        text = {"b": f"{value:b}", "o": f"{value:o}", "d": f"{value:d}", "h": f"{value:x}"}[base]
        text = text.zfill(len(digits)) if base != "d" else text
        return f"{code[:match.start()]}{width}'{match.group(2)}{text}{code[match.end():]}"
    match = PLAIN_LITERAL.search(code)
    if match:
        return f"{code[:match.start()]}'{1 - int(match.group(1))}{code[match.end():]}"
    return None


def swap_less_equal(code, lines, index):
    if re.search(r"\bfor\b|->|=>", code):
        return None
    for match in COMPARE.finditer(code):
        # A <= whose left side runs back to the line start or to the closing
        # parenthesis of a condition is the nonblocking assignment.
        left = re.search(r"[\w.\[\]:+\-' ]*$", code[:match.start()])
        if match.group(1) == "<=" and (left.start() == 0 or code[left.start() - 1] == ")"):
            continue
        swapped = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}[match.group(1)]
        return code[:match.start()] + swapped + code[match.end():]
    return None


def drop_reset_value(code, lines, index):
    match = re.search(r"[\w.\[\]:]+\s*<=\s*[^;]+;", code)
    if not match or not in_reset_branch(lines, index):
        return None
    return code[:match.start()] + ";" + code[match.end():]


def stick_enable(code, lines, index):
    match = re.search(r"\bif\s*\(", code)
    span = match and condition_span(code, match.start())
    if span and not RESET_IF.search(code) and in_always_ff(lines, index):
        return code[:span[0]] + "1'b1" + code[span[1]:]
    match = re.match(r"^(\s*assign\s+\w*(_en|enable)\w*\s*=\s*)([^;]+);", code)
    if match:
        return f"{match.group(1)}1'b1;{code[match.end():]}"
    return None


OPERATORS = [
    ("invert condition", invert_condition),
    ("swap == and !=", swap_equality),
    ("swap & and |", swap_and_or),
    ("constant by one", constant_by_one),
    ("swap < and <=", swap_less_equal),
    ("drop reset value", drop_reset_value),
    ("stick enable", stick_enable),
]


def split_comment(text):
    at = text.find("//")
    return (text, "") if at < 0 else (text[:at], text[at:])


def faults(lines, index):
    code, comment = split_comment(lines[index].strip())
    found = []
    for name, operator in OPERATORS:
        new = operator(code, lines, index)
        if new is not None and new != code:
            found.append((name, new + comment))
    return found


def candidates(path):
    lines = path.read_text().splitlines()
    in_comment = in_type = False
    for index, raw in enumerate(lines):
        code = split_comment(raw)[0].strip()

        # Block comments and the members of struct and enum types
        if in_comment or code.startswith("/*"):
            in_comment = "*/" not in code
            continue
        if in_type or re.search(r"\b(struct|enum|union)\b", code):
            in_type = "}" not in code
            continue

        if not code or "\t" in raw or DECLARATION.search(code) or STRUCTURE.match(code):
            continue

        # A parameter check only stops elaboration, so a fault there shows nothing
        if index + 1 < len(lines) and ELABORATION_CHECK.match(lines[index + 1]):
            continue
        if faults(lines, index):
            yield index + 1, raw.strip()


def read_table():
    if not TABLE.is_file():
        return []
    rows = []
    for line in TABLE.read_text().splitlines():
        if line and not line.startswith("#") and not line.startswith("id\t"):
            rows.append(dict(zip(COLUMNS, line.split("\t"))))
    return rows


def read_shares():
    lines = SHARES.read_text().splitlines()
    names = lines[0].split("\t")
    return {line.split("\t")[0]: dict(zip(names, line.split("\t"))) for line in lines[1:] if line}


def test_sources():
    """Map each test set declared in dv/tests.mk to the file names in its list."""
    text = TESTS_MK.read_text()
    lists = dict(re.findall(r"^(\w+)_F\s*=\s*(\S+)", text, re.M))
    return {test: {Path(line.strip()).name for line in (ROOT / lists[test]).read_text().splitlines()}
            for test in re.findall(r"^TESTS\s*\+=\s*(\w+)", text, re.M)}


def draw(unit, share, rows, next_id):
    """Draw the unit's control and data lines separately and return their rows.
    A unit with rows in the table gets only the rows its share still lacks,
    because a row leaves the table when its line is gone or does not build."""
    tests = share["tests"].split()
    sources = test_sources()
    if not tests or not set(tests) <= set(sources):
        raise SystemExit(f"FAIL: {unit}: test sets {share['tests']} are not all declared in dv/tests.mk")

    taken = {(row["file"], row["old"]) for row in rows}
    counts = {"control": int(share["control"])}
    counts["data"] = int(share["share"]) - counts["control"]
    for kind in counts:
        present = sum(1 for row in rows if row["unit"] == unit and row["kind"] == kind)
        counts[kind] = max(counts[kind] - present, 0)
    new_rows = []
    for kind in ("control", "data"):
        pool = []
        for relative in share["files"].split():
            for number, text in candidates(ROOT / relative):
                found = "control" if CONTROL.search(split_comment(text)[0]) else "data"
                if (relative, text) not in taken and found == kind:
                    pool.append(f"{relative}\t{number}")
        if counts[kind] == 0:
            continue
        if len(pool) < counts[kind]:
            raise SystemExit(f"FAIL: {unit}: only {len(pool)} {kind} lines for {counts[kind]} mutants")

        drawn = subprocess.run(
            ["shuf", "-n", str(counts[kind]), f"--random-source={RANDOM_SOURCE}"],
            input="\n".join(pool) + "\n", capture_output=True, text=True, check=True,
        ).stdout.splitlines()

        # One fault per line, chosen by a generator seeded from the place
        for entry in drawn:
            relative, number = entry.split("\t")
            lines = (ROOT / relative).read_text().splitlines()
            _, new = random.Random(f"{relative}:{number}").choice(faults(lines, int(number) - 1))
            runs = [test for test in tests if Path(relative).name in sources[test]]
            if not runs:
                raise SystemExit(f"FAIL: {unit}: no test set of the unit compiles {relative}")
            new_rows.append([f"M{next_id:03d}", relative, number, lines[int(number) - 1].strip(), new,
                             unit, kind, " ".join(runs), ""])
            next_id += 1
    return new_rows


def main() -> int:
    parser = argparse.ArgumentParser(
        description="Draw each unit's share of mutant lines from shares.tsv, or top it up.")
    parser.add_argument("--dry-run", action="store_true", help="print the rows, leave the table alone")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    shares = read_shares()
    unknown = [unit for unit in args.units if unit not in shares]
    if unknown:
        print(f"FAIL: units not in {SHARES.name}: {' '.join(unknown)}", file=sys.stderr)
        return 1

    rows = read_table()
    new_rows = []
    for unit in args.units:
        next_id = max((int(row["id"][1:]) for row in rows), default=0) + 1
        added = draw(unit, shares[unit], rows, next_id)
        rows += [dict(zip(COLUMNS, row)) for row in added]
        new_rows += added

    text = "".join("\t".join(row) + "\n" for row in new_rows)
    print(text, end="")
    if not args.dry_run:
        if not TABLE.is_file():
            TABLE.write_text(TABLE_HEADER)
        with TABLE.open("a") as table:
            table.write(text)
    return 0


if __name__ == "__main__":
    sys.exit(main())
