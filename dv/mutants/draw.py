#!/usr/bin/env python3
"""Draw RTL lines with shuf and give each one a fault from the fixed operator list."""

import argparse
import math
import pathlib
import re
import subprocess
import sys
import tempfile

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/mutants.tsv"
COLUMNS = ["id", "file", "old", "new", "kind", "operator", "test", "waiver"]

# Packages hold sizes, types and shared functions, not a unit of their own
SKIP_FILES = {"blsu_pkg.sv"}

CONTROL_WORDS = re.compile(
    r"valid|ready|req|grant|gnt|enable|_en\b|sel|state|count|credit|busy|pending|stall|"
    r"kill|flush|free|take|taken|head|tail|wait|done|hold|fire|allow|pick|wake|"
    r"commit|replay|token|owner|favor|strict|mode|last|hit|miss|seal|retry|drain|live|"
    r"older|oldest|age|cap|quota|full|empty|limit|ptr|turn|stop|go\b")

# FIXED OPERATOR LIST
# Each entry maps one token of an expression to its fault.
SWAPS = [
    ("and_to_or", r"&&", "||"),
    ("or_to_and", r"\|\|", "&&"),
    ("eq_to_ne", r"==", "!="),
    ("ne_to_eq", r"!=", "=="),
    ("lt_to_le", r"(?<![<=!])<(?![<=])", "<="),
    ("le_to_lt", r"<=", "<"),
    ("gt_to_ge", r"(?<![>=\-])>(?![>=])", ">="),
    ("ge_to_gt", r">=", ">"),
    ("add_to_sub", r"(?<=[\w\)\]] )\+(?= )", "-"),
    ("sub_to_add", r"(?<=[\w\)\]] )-(?= )", "+"),
    ("bit_and_to_or", r"(?<=[\w\)\]] )&(?= )", "|"),
    ("bit_or_to_and", r"(?<=[\w\)\]] )\|(?= )", "&"),
    ("constant_swap_0", r"1'b0", "1'b1"),
    ("constant_swap_1", r"1'b1", "1'b0"),
    ("drop_not", r"!(?!=)", ""),
    ("drop_invert", r"~(?![&|^])", ""),
]
PRIMARY = r"[!~]?(?:\w+\((?:[^()]|\([^()]*\))*\)|\w+(?![\w(])(?:\.\w+|\[[^\[\]]*(?:\[[^\[\]]*\])?[^\[\]]*\])*|\((?:[^()]|\([^()]*\))*\))"


def split_line(text):
    """Split a candidate line into prefix, mutable expression and suffix, or None."""
    body = text.split("//", 1)[0].rstrip()
    if_match = re.match(r"^(\s*(?:end\s+)?(?:else\s+)?if\s*\()(.*)(\)\s*begin)$", body)
    if if_match:
        prefix, expression, suffix = if_match.groups()
        return (prefix, expression, suffix) if balanced(expression) else None
    match = re.match(r"^(\s*(?:assign\s+)?)(.*);$", body)
    if not match or re.match(r"\s*(return|for|case|localparam|parameter|typedef|logic|"
                             r"wire|input|output|int|genvar|`)\b", body):
        return None
    statement = match.group(2)
    depth = 0
    for position, char in enumerate(statement):
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif depth == 0 and char in "<=" and position > 0:
            operator = "<=" if statement.startswith("<=", position) else "="
            if operator == "=" and (statement[position + 1:position + 2] == "="
                                    or statement[position - 1] in "!<>="):
                continue
            left = statement[:position].rstrip()
            if not re.fullmatch(r"[\w\.\[\]:\-+' ()]+", left) or not re.match(r"\w", left):
                return None
            cut = len(match.group(1)) + position + len(operator)
            expression = body[cut:-1]
            lead = len(expression) - len(expression.lstrip())
            return (body[:cut + lead], expression.strip(), ";") if balanced(expression) else None
    return None


def balanced(text):
    depth = 0
    for char in text:
        depth += char in "([{"
        depth -= char in ")]}"
        if depth < 0:
            return False
    return depth == 0


def faults(expression, condition):
    """Every fault the operator list gives for one expression, as (operator, new)."""
    found = []
    for name, pattern, replacement in SWAPS:
        for match in re.finditer(pattern, expression):
            new = expression[:match.start()] + replacement + expression[match.end():]
            found.append((name, new))
    for match in re.finditer(rf"\s*(\|\||&&|\||&)\s*({PRIMARY})", expression):
        new = expression[:match.start()] + expression[match.end():]
        if balanced(new) and new.strip():
            found.append(("drop_term", new))
    for match in re.finditer(r"(?<=\w'\()(\d+)(?=\))|(?<![\w'\[:])(\d+)(?![\w'\]:])", expression):
        value = int(match.group(0))
        new = expression[:match.start()] + str(value + 1) + expression[match.end():]
        found.append(("off_by_one", new))
    if condition:
        found.append(("invert_condition", f"!({expression})"))
    return found


def control(target, expression):
    """Flags, handshakes, counters and state are control, values and addresses are datapath."""
    if CONTROL_WORDS.search(target) or re.fullmatch(r"1'b[01]", expression):
        return True
    depth = 0
    for position, char in enumerate(expression):
        depth += char in "([{"
        depth -= char in ")]}"
        if depth == 0 and expression.startswith(("&&", "||"), position):
            return True
    return False


def candidates(path):
    lines = path.read_text().splitlines()
    counts = {}
    for line in lines:
        counts[line.strip()] = counts.get(line.strip(), 0) + 1
    skip = False
    for number, line in enumerate(lines, 1):
        if line.startswith("`ifndef SYNTHESIS"):
            skip = True
        elif line.startswith("`endif"):
            skip = False
        if skip or counts[line.strip()] != 1 or "BLSU_ASSERT" in line or "rst_ni" in line:
            continue
        parts = split_line(line)
        if not parts:
            continue
        prefix, expression, suffix = parts
        condition = suffix.startswith(")")
        options = faults(expression, condition)
        if not options:
            continue
        kind = "control" if condition or control(prefix, expression) else "datapath"
        yield number, line, prefix, suffix, kind, options


def shuf(items, seed):
    """shuf with the GNU coreutils recipe for a repeatable random source."""
    stream = subprocess.run(["openssl", "enc", "-aes-256-ctr", "-pass", f"pass:{seed}",
                             "-nosalt", "-pbkdf2"], input=bytes(1 << 16),
                            capture_output=True, check=True).stdout
    with tempfile.NamedTemporaryFile() as source:
        source.write(stream)
        source.flush()
        result = subprocess.run(["shuf", f"--random-source={source.name}"],
                                input="".join(f"{item}\n" for item in items), text=True,
                                capture_output=True, check=True)
    return result.stdout.splitlines()


def quotas(sizes, total):
    """Largest-remainder split of total over the units, in proportion to sizes."""
    whole = sum(sizes.values())
    exact = {unit: total * size / whole for unit, size in sizes.items()}
    share = {unit: math.floor(value) for unit, value in exact.items()}
    rest = sorted(sizes, key=lambda unit: (share[unit] - exact[unit], unit))
    for unit in rest[:total - sum(share.values())]:
        share[unit] += 1
    return share


INTRO = """\
# Deliberate test bugs. Each row is a one-line fault put into the RTL on purpose, only in a
# scratch copy, to measure whether the named test notices it. None of them is a design change.
# Columns: id, RTL file, line as written (old), faulty line (new), control or datapath,
# operator, test that must fail (unit NAME SEED, or NAME SEED PLUSARGS as in the test lists),
# and a waiver reason, or - when the mutant must be killed.
# A row leaves only when its mutant does not build or its line is gone, and stays as a
# line "# removed ID<tab>file<tab>old<tab>reason". Later draws only add rows."""


def read_table():
    rows, header = [], INTRO.splitlines()
    if TABLE.exists():
        header = []
        for line in TABLE.read_text().splitlines():
            if line.startswith("#") or not line.strip():
                header.append(line)
            elif not line.startswith("id\t"):
                rows.append(dict(zip(COLUMNS, line.split("\t"))))
    return header, rows


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", required=True, help="text that seeds the random source")
    parser.add_argument("--control", type=int, default=15)
    parser.add_argument("--datapath", type=int, default=15)
    parser.add_argument("--units", action="append", help="draw only in these files")
    parser.add_argument("--list", action="store_true", help="print the candidates only")
    args = parser.parse_args()

    header, rows = read_table()
    taken = {(row["file"], row["old"]) for row in rows}
    for line in header:
        if line.startswith("# removed "):
            _, file, old, _ = line.split("\t", 3)
            taken.add((file, old))
    pool = {"control": {}, "datapath": {}}
    for path in sorted((ROOT / "rtl").glob("*.sv")):
        if path.name in SKIP_FILES or (args.units and path.name not in args.units):
            continue
        for number, line, prefix, suffix, kind, options in candidates(path):
            if (path.name, line.strip()) not in taken:
                pool[kind].setdefault(path.name, []).append((number, line, prefix, suffix, options))

    if args.list:
        for kind, units in pool.items():
            for unit, entries in units.items():
                for number, line, *_ in entries:
                    print(f"{kind:8} {unit}:{number}: {line.strip()}")
        for kind, units in pool.items():
            print(kind, sum(len(entries) for entries in units.values()),
                  {unit: len(entries) for unit, entries in units.items()})
        return 0

    next_id = max((int(row["id"]) for row in rows), default=0) + 1
    for line in header:
        match = re.match(r"# removed (\d+)", line)
        if match:
            next_id = max(next_id, int(match.group(1)) + 1)
    # One permutation per kind, taken in order until each unit has its share
    drawn = []
    for kind, wanted in (("control", args.control), ("datapath", args.datapath)):
        entries = {f"{unit}:{entry[0]}": (unit, entry)
                   for unit, unit_entries in pool[kind].items() for entry in unit_entries}
        if wanted and not pool[kind]:
            sys.exit(f"no {kind} candidate left in the units asked for")
        share = quotas({unit: len(found) for unit, found in pool[kind].items()}, wanted)
        for key in shuf(sorted(entries), f"{args.seed}:{kind}"):
            unit, (number, line, prefix, suffix, options) = entries[key]
            if share[unit] == 0:
                continue
            share[unit] -= 1
            pick = int(shuf(range(len(options)), f"{args.seed}:{key}")[0])
            operator, expression = options[pick]
            comment = line[len(line.split("//", 1)[0].rstrip()):]
            new = prefix + expression + suffix + comment
            drawn.append({"file": unit, "old": line.strip(), "new": new.strip(), "kind": kind,
                          "operator": operator, "test": "-", "waiver": "-"})

    for row in drawn:
        row["id"] = str(next_id)
        next_id += 1
    command = [f"# draw: dv/mutants/draw.py --seed {args.seed} --control {args.control} "
               f"--datapath {args.datapath}" + "".join(f" --units {unit}" for unit in args.units or [])]
    command.append(f"#   lines: shuf --random-source=<(openssl enc -aes-256-ctr -pass "
                   f"pass:{args.seed}:KIND -nosalt -pbkdf2 </dev/zero) on UNIT:LINE of every "
                   "candidate of the kind, taken in order up to each unit's share")
    command.append(f"#   fault: shuf --random-source=<(... pass:{args.seed}:UNIT:LINE ...) on the "
                   "numbered faults of the line, first one taken")
    with open(TABLE, "w", encoding="utf-8") as handle:
        for line in header:
            handle.write(line + "\n")
        for line in command:
            handle.write(line + "\n")
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows + drawn:
            handle.write("\t".join(row[column] for column in COLUMNS) + "\n")
    print(f"{len(drawn)} rows added to {TABLE.relative_to(ROOT)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
