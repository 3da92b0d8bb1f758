#!/usr/bin/env python3
import argparse
import os
import re
import subprocess
import sys


def module_text(text, name):
    match = re.search(rf"^module \\{re.escape(name)}\S*\s*\(.*?^endmodule", text, re.MULTILINE | re.DOTALL)
    if not match:
        sys.exit(f"reset-sat: no module {name} in the netlist")
    return re.sub(r"^module \S+\s*\(", "module sat_top (", match.group(0), count=1)


def inverted_output(module, flop):
    match = re.search(rf"^\s*DFF\w+\s+\\{re.escape(flop)}\$\S*\s+\((.*?)\);", module, re.MULTILINE | re.DOTALL)
    if not match:
        sys.exit(f"reset-sat: no flip-flop {flop} with a reset in the module")
    net = re.search(r"\.QN\(([^)]*)\)", match.group(1))
    if not net:
        sys.exit(f"reset-sat: {flop} has no QN pin")
    return net.group(1).strip()


def prove(yosys, models, path, sets, output):
    constraints = " ".join(f"-set {net} 1" for net in sets)
    script = (f"read_verilog -lib {models}; read_verilog {path}; hierarchy -top sat_top; "
              f"sat -ignore_unknown_cells {constraints} -prove {output} 0")
    result = subprocess.run([yosys, "-p", script], capture_output=True, text=True)
    text = result.stdout + result.stderr
    if "SUCCESS!" in text:
        return True
    if "FAIL!" in text:
        return False
    sys.exit(f"reset-sat: Yosys gave no answer\n{text[-2000:]}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("folder")
    parser.add_argument("--module", required=True)
    parser.add_argument("--output", required=True)
    parser.add_argument("--flop", action="append", required=True)
    parser.add_argument("--models", required=True)
    parser.add_argument("--yosys", default="yosys")
    args = parser.parse_args()
    with open(args.netlist) as handle:
        module = module_text(handle.read(), args.module)
    os.makedirs(args.folder, exist_ok=True)
    path = os.path.join(args.folder, "sat_top.v")
    with open(path, "w") as handle:
        handle.write(module + "\n")
    nets = [inverted_output(module, flop) for flop in args.flop]

    # Every other flop and input is free, and without the reset values the output must be able to rise
    held = prove(args.yosys, args.models, path, nets, args.output)
    free = prove(args.yosys, args.models, path, [], args.output)
    print(f"reset-sat: {args.module} {args.output} low with {', '.join(args.flop)} low: "
          f"{'proved' if held else 'not proved'}; without them: {'proved' if free else 'can rise'}")
    if not held or free:
        sys.exit(1)


if __name__ == "__main__":
    main()
