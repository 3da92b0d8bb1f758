#!/usr/bin/env python3
import argparse
import collections
import re
import sys

CELL = re.compile(r"^\s*(\w+_ASAP7_75t_R)\s+\S+\s*\(", re.MULTILINE)
FLOP = re.compile(r"^DFF")


def cell_counts(text):
    return collections.Counter(CELL.findall(text))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("flat")
    args = parser.parse_args()
    with open(args.netlist) as handle:
        before = cell_counts(handle.read())
    with open(args.flat) as handle:
        after = cell_counts(handle.read())

    flops = {name: count for name, count in before.items() if FLOP.match(name)}
    left = {name: count for name, count in after.items() if not FLOP.match(name)}
    problems = []
    if left:
        problems.append(f"combinational cells left in the flat netlist: {left}")
    if {name: count for name, count in after.items() if FLOP.match(name)} != flops:
        problems.append("the flat netlist does not keep every flip-flop of the netlist")
    if problems:
        sys.exit("flat-check: " + "; ".join(problems))
    print(f"flat-check: {sum(before.values())} cells, {sum(flops.values())} flip-flops kept, "
          f"{sum(before.values()) - sum(flops.values())} combinational cells replaced by their gates")


if __name__ == "__main__":
    main()
