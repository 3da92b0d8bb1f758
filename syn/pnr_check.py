#!/usr/bin/env python3
import argparse
import os
import re
import sys

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold", "recovery", "removal")
CELL_LIMIT = 40000
BASE = ("asap7", "blsu", "base")


class Missing(Exception):
    pass


def read(path):
    try:
        with open(path) as handle:
            return handle.read()
    except OSError:
        raise Missing(f"no {path}")


def figure(text, pattern, name):
    found = re.findall(pattern, text, re.MULTILINE)
    if not found:
        raise Missing(f"no {name}")
    return found[-1]


# The hierarchy total when synthesis kept submodules, otherwise the one module's count
def synth_cells(stat):
    total = stat.split("=== design hierarchy ===")[-1]
    return int(figure(total, r"^\s+(\d+)\s+\S+\s+cells$", "cell count after synthesis"))


def check_run(work, run):
    folder = os.path.join(work, run)
    stat = read(os.path.join(folder, "reports", *BASE, "synth_stat.txt"))
    report = read(os.path.join(folder, "logs", *BASE, "pnr_report.log"))
    route_log = read(os.path.join(folder, "logs", *BASE, "5_2_route.log"))
    figures = {}
    failures = []

    # SIZE
    figures["cells"] = synth_cells(stat)
    if figures["cells"] >= CELL_LIMIT:
        failures.append(f"{figures['cells']} cells after synthesis, the limit is {CELL_LIMIT}")

    # ROUTING
    figures["nets"] = int(figure(report, r"^pnr nets (\d+)$", "net count"))
    figures["unrouted"] = int(figure(report, r"^pnr unrouted (\d+)$", "unrouted net count"))
    routed_check = figure(report, r"^pnr routed_check (pass|fail)$", "routed design check")
    if figures["nets"] == 0:
        failures.append("no signal nets")
    if figures["unrouted"] != 0 or routed_check != "pass":
        failures.append(f"{figures['unrouted']} unrouted nets, routed design check {routed_check}")

    # The router prints its count after every pass, so the last one is the result
    figures["drc"] = int(figure(route_log, r"Number of violations = (\d+)", "router violation count"))
    if figures["drc"] != 0:
        failures.append(f"{figures['drc']} router DRC violations")

    # TIMING
    for corner in CORNERS:
        for check in CHECKS:
            text = figure(report, rf"^pnr {check} {corner} (\S+)$", f"{check} slack at {corner}")
            try:
                slack = float(text)
            except ValueError:
                raise Missing(f"{check} slack at {corner} is not a number: {text}")
            figures[f"{check} {corner}"] = slack
            if slack < 0:
                failures.append(f"negative {check} slack at {corner}: {slack:.1f} ps")
    return figures, failures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--work", required=True, help="folder of the layout runs")
    parser.add_argument("runs", nargs="+")
    args = parser.parse_args()

    columns = ["cells", "nets", "unrouted", "drc"] + [f"{c} {k}" for k in CORNERS for c in CHECKS]
    print(f"{'run':<12}" + "".join(f"{name:>12}" for name in columns) + "  result")
    failed = []
    for run in args.runs:
        try:
            figures, failures = check_run(args.work, run)
        except Missing as error:
            print(f"{run:<12}  missing figure: {error}")
            failed.append(f"{run}: {error}")
            continue
        cells = "".join(
            f"{figures[name]:>12.1f}" if isinstance(figures[name], float) else f"{figures[name]:>12}"
            for name in columns
        )
        print(f"{run:<12}{cells}  {'clean' if not failures else 'FAIL'}")
        failed += [f"{run}: {failure}" for failure in failures]

    for failure in failed:
        print(f"pnr-check: FAIL {failure}")
    if failed:
        return 1
    print(f"pnr-check: {len(args.runs)} runs clean")
    return 0


if __name__ == "__main__":
    sys.exit(main())
