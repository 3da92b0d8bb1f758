#!/usr/bin/env python3
import argparse
import re
import sys

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")


def read(path):
    try:
        with open(path) as handle:
            return handle.read()
    except OSError as error:
        sys.exit(f"pnr-check: cannot read {path}: {error}")


def figure(text, pattern, name):
    found = re.findall(pattern, text, re.MULTILINE)
    if not found:
        sys.exit(f"pnr-check: no {name} in the reports")
    return found[-1]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--report", required=True, help="output of syn/pnr_report.tcl")
    parser.add_argument("--route-log", required=True, help="detailed routing log")
    args = parser.parse_args()

    report = read(args.report)
    route_log = read(args.route_log)
    failures = []
    rows = []

    # ROUTING
    nets = int(figure(report, r"^pnr nets (\d+)$", "net count"))
    unrouted = int(figure(report, r"^pnr unrouted (\d+)$", "unrouted net count"))
    routed_check = figure(report, r"^pnr routed_check (pass|fail)$", "routed design check")
    rows.append(("signal nets", str(nets)))
    rows.append(("unrouted nets", str(unrouted)))
    if nets == 0:
        failures.append("the routed block has no signal nets")
    if unrouted != 0 or routed_check != "pass":
        failures.append(f"{unrouted} unrouted nets, routed design check {routed_check}")

    # The router prints its count after every pass, so the last one is the result
    violations = int(figure(route_log, r"Number of violations = (\d+)", "router violation count"))
    rows.append(("router DRC violations", str(violations)))
    if violations != 0:
        failures.append(f"{violations} router DRC violations")

    # TIMING
    for corner in CORNERS:
        for check in CHECKS:
            text = figure(report, rf"^pnr {check} {corner} (\S+)$", f"{check} slack at {corner}")
            try:
                slack = float(text)
            except ValueError:
                sys.exit(f"pnr-check: {check} slack at {corner} is not a number: {text}")
            rows.append((f"worst {check} slack {corner} (ps)", f"{slack:.1f}"))
            if slack < 0:
                failures.append(f"negative {check} slack at {corner}: {slack:.1f} ps")

    for name, value in rows:
        print(f"{name:<28} {value}")
    for failure in failures:
        print(f"pnr-check: FAIL {failure}")
    if failures:
        return 1
    print("pnr-check: clean")
    return 0


if __name__ == "__main__":
    sys.exit(main())
