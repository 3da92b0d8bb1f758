#!/usr/bin/env python3
"""Merge the coverage data of the top-level runs and check the RTL against its targets."""

import argparse
import glob
import os
import re
import subprocess
import sys

TARGET = 90.0
RECORD = re.compile(r"^C '(.*)' ([0-9]+)$")
SUMMARY = re.compile(r"^\s*(line|branch|user)\s*:\s*[0-9.]+% \(\s*([0-9]+)/\s*([0-9]+)\)")


def tool(command):
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0:
        sys.exit(f"coverage: {' '.join(command)} failed\n{result.stdout}{result.stderr}")
    return result.stdout


def read_exclusions(path):
    """Lines left out of the figures, each 'FILE LINE[-LINE] reason'."""
    excluded = {}
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.split("#", 1)[0].strip()
            if not line:
                continue
            fields = line.split(None, 2)
            match = re.fullmatch(r"([0-9]+)(?:-([0-9]+))?", fields[1]) if len(fields) > 1 else None
            if len(fields) < 3 or not match:
                sys.exit(f"{path}:{number}: expected 'file line[-line] reason'")
            if not os.path.isfile(fields[0]):
                sys.exit(f"{path}:{number}: no file {fields[0]}")
            first = int(match.group(1))
            excluded.setdefault(fields[0], set()).update(range(first, int(match.group(2) or first) + 1))
    return excluded


def assertion_lines(path):
    """Lines inside `ifndef SYNTHESIS, which hold assertion code only and are not built."""
    lines = set()
    stack = []
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            text = raw.strip()
            if text.startswith(("`ifdef", "`ifndef")):
                stack.append(text.split()[:2] == ["`ifndef", "SYNTHESIS"])
            elif text.startswith("`else") and stack:
                stack[-1] = False
            elif text.startswith("`endif") and stack:
                stack.pop()
            elif any(stack):
                lines.add(number)
    return lines


def split_records(merged, sources, exclusions):
    """Records of the merged data per RTL file, without the excluded lines."""
    files = {}
    covers = {}
    skipped = 0
    with open(merged, encoding="utf-8", errors="surrogateescape") as handle:
        header = handle.readline()
        for raw in handle:
            match = RECORD.match(raw.rstrip("\n"))
            if not match:
                continue
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if "\x02" in item)
            name = os.path.normpath(fields.get("f", ""))
            if not name.startswith(sources + os.sep):
                continue
            if name not in exclusions:
                exclusions[name] = assertion_lines(name)
            kind = fields.get("t", "")
            if kind == "user":
                key = (os.path.splitext(os.path.basename(name))[0] + "." + fields.get("o", "?"),
                       f"{name}:{fields.get('l')}")
                covers[key] = covers.get(key, 0) + int(match.group(2))
            elif int(fields.get("l", 0)) in exclusions[name]:
                skipped += 1
                continue
            files.setdefault(name, []).append(raw)
    return header, files, covers, skipped


def summary(tool_name, path):
    counts = {"line": (0, 0), "branch": (0, 0), "user": (0, 0)}
    for raw in tool([tool_name, "--report", "summary", path]).splitlines():
        match = SUMMARY.match(raw)
        if match:
            counts[match.group(1)] = (int(match.group(2)), int(match.group(3)))
    return counts


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def read_plan(path):
    """Cover points named in the unit table of the test plan's coverage section."""
    points = set()
    unit = None
    section = False
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().splitlines()
    for number, text in enumerate(lines):
        underline = lines[number + 1] if number + 1 < len(lines) else ""
        if re.fullmatch(r"-{3,}", underline):
            section = text.strip() == "Coverage"
            continue
        if not section:
            continue
        match = re.match(r"^``(blsu_\w+)``\s", text)
        if match:
            unit = match.group(1)
        elif not text.startswith(" "):
            unit = None
        if unit:
            points.update(f"{unit}.{name}" for name in re.findall(r"``(c_\w+)``", text))
    if not points:
        sys.exit(f"coverage: no cover point named in the Coverage section of {path}")
    return points


def read_known(path):
    """The 'target coverage' line and the 'target cover.NAME' lines of the known issues."""
    shortfall = None
    points = {}
    with open(path, encoding="utf-8") as handle:
        for raw in handle:
            fields = raw.split("#", 1)[0].split(None, 2)
            if len(fields) == 3 and fields[0] == "target":
                if fields[1] == "coverage":
                    shortfall = fields[2].strip()
                elif fields[1].startswith("cover."):
                    points[fields[1][len("cover."):]] = fields[2].strip()
    return shortfall, points


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--data", required=True, help="folder of the runs' coverage data")
    parser.add_argument("--out", required=True, help="folder for the merged data and report")
    parser.add_argument("--sources", default="rtl", help="folder of the measured RTL")
    parser.add_argument("--exclude", required=True, help="exclusion list")
    parser.add_argument("--known", required=True, help="known issues list")
    parser.add_argument("--plan", required=True, help="test plan naming the cover points")
    parser.add_argument("--tool", default="verilator_coverage")
    args = parser.parse_args()

    runs = sorted(glob.glob(os.path.join(args.data, "*.dat")))
    if not runs:
        sys.exit(f"coverage: no data in {args.data}, run make test first")
    os.makedirs(args.out, exist_ok=True)
    merged = os.path.join(args.out, "merged.dat")
    tool([args.tool, "--write", merged] + runs)

    # RTL RECORDS
    exclusions = read_exclusions(args.exclude)
    header, files, covers, skipped = split_records(merged, args.sources, exclusions)
    if not files:
        sys.exit(f"coverage: no {args.sources}/ file in the merged data")
    every = []
    for name, records in files.items():
        every += records
        with open(os.path.join(args.out, os.path.basename(name) + ".dat"), "w", encoding="utf-8",
                  errors="surrogateescape") as handle:
            handle.write(header + "".join(records))
    rtl = os.path.join(args.out, "rtl.dat")
    with open(rtl, "w", encoding="utf-8", errors="surrogateescape") as handle:
        handle.write(header + "".join(every))

    # PER FILE
    print(f"Coverage of {len(runs)} runs, {args.sources}/ only, {skipped} points excluded")
    print(f"{'file':28} {'lines':>18} {'branches':>18}")
    for name in sorted(files):
        counts = summary(args.tool, os.path.join(args.out, os.path.basename(name) + ".dat"))
        line, branch = counts["line"], counts["branch"]
        print(f"{os.path.basename(name):28} {percent(*line):6.1f}% {line[0]:5}/{line[1]:<5}"
              f" {percent(*branch):6.1f}% {branch[0]:5}/{branch[1]:<5}")
    counts = summary(args.tool, rtl)
    line, branch = counts["line"], counts["branch"]
    line_total, branch_total = percent(*line), percent(*branch)
    print(f"{'total':28} {line_total:6.1f}% {line[0]:5}/{line[1]:<5}"
          f" {branch_total:6.1f}% {branch[0]:5}/{branch[1]:<5}")

    # COVER POINTS
    shortfall, known_points = read_known(args.known)
    failed = False
    print(f"\n{'cover point':44} {'hits':>10}")
    for (label, where), hits in sorted(covers.items()):
        note = ""
        if hits == 0 and label in known_points:
            note = f"  never hit, known: {known_points[label]}"
        elif hits == 0:
            note = "  NEVER HIT"
            failed = True
        print(f"{label:44} {hits:10}  {where}{note}")
    for label in sorted(read_plan(args.plan) - {label for label, _ in covers}):
        print(f"{label:44} {'absent':>10}  named in the test plan, not in the build")
        failed = True
    missed = {label for (label, _), hits in covers.items() if hits == 0}
    for label in sorted(set(known_points) - missed):
        print(f"cover point {label} is listed as known but is hit or absent: remove it from the list")
    if not covers:
        print("no cover point in the merged data")
        failed = True

    # TARGET
    figures = f"lines {line_total:.1f}%, branches {branch_total:.1f}%"
    if min(line_total, branch_total) >= TARGET:
        print(f"\n{figures}: target of {TARGET:.0f}% met")
    elif shortfall:
        print(f"\n{figures}: under {TARGET:.0f}%, known: {shortfall}")
    else:
        print(f"\n{figures}: under {TARGET:.0f}%, FAILED")
        failed = True
    if failed:
        print("coverage: FAILED")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
