#!/usr/bin/env python3
"""Run every mutant of the table against its named test, from one schemata build."""

import argparse
import concurrent.futures
import os
import pathlib
import re
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv/scripts"))
import run_tests  # noqa: E402

COLUMNS = ["id", "file", "old", "new", "kind", "operator", "test", "waiver"]
MAX_WAIVED = 2

SELECTOR_PKG = """\
package blsu_mutant_pkg;

  function automatic int unsigned read_selector();
    int unsigned value;
    if (!$value$plusargs("mutant=%d", value)) value = 0;
    return value;
  endfunction

  int unsigned selector = read_selector();

endpackage
"""


def read_table(path):
    rows = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#") or line.startswith("id\t"):
            continue
        fields = line.split("\t")
        if len(fields) != len(COLUMNS):
            sys.exit(f"{path}:{number}: expected {len(COLUMNS)} tab-separated columns")
        row = dict(zip(COLUMNS, fields))
        row["waiver"] = "" if row["waiver"] == "-" else row["waiver"]
        rows.append(row)
    return rows


def split_test(text):
    """Test field to (kind, name, seed, plusargs), kind unit or tb."""
    fields = text.split()
    if len(fields) == 3 and fields[0] == "unit" and fields[2].isdigit():
        return "unit", fields[1], fields[2], []
    if len(fields) >= 2 and fields[1].isdigit():
        return "tb", fields[0], fields[1], fields[2:]
    return None


def locate(row):
    """Index of the row's line in its RTL file, or the reason it cannot be used."""
    path = ROOT / "rtl" / row["file"]
    if not path.exists():
        return None, f"file {row['file']} is gone"
    lines = path.read_text().splitlines()
    found = [index for index, line in enumerate(lines) if line.strip() == row["old"]]
    if len(found) != 1:
        return None, f"line gone from {row['file']}" if not found else \
            f"line found {len(found)} times in {row['file']}"
    return found[0], None


def mutate(rtl, row, index, text):
    path = rtl / row["file"]
    lines = path.read_text().splitlines()
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + text
    path.write_text("\n".join(lines) + "\n")


def split_statement(text):
    """Prefix, expression and suffix of a one-line assignment or if condition."""
    body = text.split("//", 1)[0].rstrip()
    match = re.match(r"^((?:end\s+)?(?:else\s+)?if\s*\()(.*)(\)\s*begin)$", body)
    if match:
        return match.groups()
    depth = 0
    for position, char in enumerate(body):
        depth += char in "([{"
        depth -= char in ")]}"
        if depth == 0 and char == "=" and body[position - 1] not in "!=<>" \
                and body[position + 1] != "=":
            return body[:position + 1], body[position + 1:-1], ";"
        if depth == 0 and body.startswith("<=", position):
            return body[:position + 2], body[position + 2:-1], ";"
    return None


def schemata_line(row):
    """The old and new line merged behind the run-time selector."""
    old, new = split_statement(row["old"]), split_statement(row["new"])
    if not old or not new or old[0] != new[0] or old[2] != new[2]:
        return None
    select = f"blsu_mutant_pkg::selector == 32'd{row['id']}"
    return f"{old[0]} (({select}) ? ({new[1].strip()}) : ({old[1].strip()})){old[2]}"


def copy_rtl(target):
    shutil.rmtree(target, ignore_errors=True)
    shutil.copytree(ROOT / "rtl", target / "rtl")


def lint_alone(build, row, index):
    """Verilator and slang on a plain copy with this one fault, errors only."""
    work = build / "alone" / row["id"]
    copy_rtl(work)
    mutate(work / "rtl", row, index, row["new"])

    # The unit of the line is the top, which elaborates far faster than blsu_top
    top = row["file"].removesuffix(".sv")
    checks = [
        ["verilator", "--lint-only", "-Wno-fatal", "--top-module", top, "-f", "rtl/blsu.f"],
        ["slang", "--top", top, "-f", "rtl/blsu.f"],
    ]
    for command in checks:
        result = subprocess.run(command, cwd=work, capture_output=True, text=True)
        if result.returncode != 0:
            errors = [line for line in (result.stdout + result.stderr).splitlines()
                      if "rror" in line]
            return f"{command[0]}: {errors[0] if errors else 'exit status ' + str(result.returncode)}"
    return None


def write_schemata(build, rows, places):
    rtl = build / "schemata" / "rtl"
    copy_rtl(rtl.parent)
    for row in rows:
        mutate(rtl, row, places[row["id"]], schemata_line(row))
    (rtl / "blsu_mutant_pkg.sv").write_text(SELECTOR_PKG)

    listing = [f"+incdir+{rtl}", str(rtl / "blsu_mutant_pkg.sv")]
    for line in (ROOT / "rtl/blsu.f").read_text().splitlines():
        if line.startswith("rtl/"):
            listing.append(str(rtl / line[len("rtl/"):]))
    (rtl / "blsu.f").write_text("\n".join(listing) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default=str(ROOT / "dv/mutants/mutants.tsv"))
    parser.add_argument("--build", default=str(ROOT / "build/mutants"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=float, default=300.0, help="seconds per run")
    parser.add_argument("--make", default=os.environ.get("MAKE", "make"))
    args = parser.parse_args()
    build = pathlib.Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    rows = read_table(pathlib.Path(args.table))
    problems = []

    # TABLE CHECKS
    places = {}
    for row in rows:
        index, reason = locate(row)
        if reason:
            problems.append(f"row {row['id']}: {reason}, remove it with the reason \"line gone\"")
        elif not split_test(row["test"]):
            problems.append(f"row {row['id']}: test '{row['test']}' not understood")
        elif not schemata_line(row):
            problems.append(f"row {row['id']}: old and new text differ outside one expression")
        else:
            places[row["id"]] = index
    waived = [row["id"] for row in rows if row["waiver"]]
    if len(waived) > MAX_WAIVED:
        problems.append(f"rows {' '.join(waived)} are waived, at most {MAX_WAIVED} may be")
    if problems:
        print("\n".join(problems))
        return 1

    # EACH MUTANT ALONE
    not_built = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        lints = {row["id"]: pool.submit(lint_alone, build, row, places[row["id"]])
                 for row in rows}
        for row in rows:
            reason = lints[row["id"]].result()
            if reason:
                not_built[row["id"]] = reason
    built = [row for row in rows if row["id"] not in not_built]

    # SCHEMATA BUILD
    write_schemata(build, built, places)
    tests = {row["id"]: split_test(row["test"]) for row in built}
    sims = sorted({name if kind == "unit" else "tb" for kind, name, _, _ in tests.values()})
    command = [args.make, "--no-print-directory", "-C", str(ROOT), f"MUTANT_BUILD={build}",
               f"MUTANT_SIMS={' '.join(sims)}", "mutant-sims"]
    print(" ".join(command), flush=True)
    if subprocess.run(command).returncode != 0:
        print("mutants: the schemata copy does not build")
        return 1

    # RUNS
    # Selector 0 is the unmutated copy, run once per named test
    def runnable(run_id, test, selector):
        kind, name, seed, plusargs = test
        binary = str(build / "unit" / name / "sim") if kind == "unit" else None
        test_name = "unit_" + name if kind == "unit" else name
        return (run_id, test_name, seed, plusargs + [f"+mutant={selector}"], binary,
                "unit" if kind == "unit" else "tb")

    logs = build / "logs"
    logs.mkdir(exist_ok=True)
    plain = {row["test"]: runnable(f"plain.{number}", tests[row["id"]], 0)
             for number, row in enumerate(built)}
    runs = list(plain.values())
    runs += [runnable(f"mutant{row['id']}", tests[row["id"]], row["id"]) for row in built]
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(
            lambda run: run_tests.run_one(str(build / "tb" / "tb_sim"), str(logs),
                                          args.timeout, run), runs))
    outcome = {run_id: (ok, reason, seconds) for run_id, ok, reason, seconds, _ in results}

    failed = False
    for test, run in plain.items():
        ok, reason, seconds = outcome[run[0]]
        if not ok:
            failed = True
            print(f"UNMUTATED copy fails {test} ({seconds:.1f} s): {reason}")

    # REPORT
    counts = dict.fromkeys(["killed", "survived", "waived", "not built", "no result"], 0)
    for row in rows:
        label = f"{row['id']:>3} {row['kind']:8} {row['file']}: {row['test']}"
        if row["id"] in not_built:
            result, detail = "not built", not_built[row["id"]]
        else:
            ok, reason, seconds = outcome[f"mutant{row['id']}"]
            if reason.startswith("timed out"):
                result, detail = "no result", reason
            elif not ok:
                result, detail = "killed", f"{seconds:.1f} s, {reason}"
            elif row["waiver"]:
                result, detail = "waived", row["waiver"]
            else:
                result, detail = "survived", f"{seconds:.1f} s"
        counts[result] += 1
        print(f"{result.upper():9} {label} ({detail})", flush=True)
    print(f"{len(rows)} mutants: " + ", ".join(f"{count} {name}" for name, count in counts.items()))

    bad = counts["survived"] + counts["not built"] + counts["no result"]
    if counts["not built"]:
        print("a mutant that does not build leaves the table, with its reason")
    return 1 if failed or bad else 0


if __name__ == "__main__":
    sys.exit(main())
