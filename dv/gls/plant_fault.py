#!/usr/bin/env python3
import argparse
import re
import sys


def module_span(text, name):
    match = re.search(rf"^module \\{re.escape(name)}\S*\s*\(.*?^endmodule", text, re.MULTILINE | re.DOTALL)
    if not match:
        sys.exit(f"plant-fault: no module {name} in the netlist")
    return match.span()


def port_net(module, port, bit):
    if re.search(rf"^\s*assign {port}\[{bit}\] = ", module, re.MULTILINE):
        return f"{port}[{bit}]"
    width = re.search(rf"^\s*output \[(\d+):0\] {port};", module, re.MULTILINE)
    concat = re.search(rf"^\s*assign {port} = \{{(.*?)\}};", module, re.MULTILINE | re.DOTALL)
    if not width or not concat:
        sys.exit(f"plant-fault: no gate drives {port}[{bit}]")
    nets = [net.strip() for net in concat.group(1).split(",")]
    if len(nets) != int(width.group(1)) + 1:
        sys.exit(f"plant-fault: {len(nets)} nets drive the {int(width.group(1)) + 1} bits of {port}")
    return nets[len(nets) - 1 - bit]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("output")
    parser.add_argument("--module", required=True)
    parser.add_argument("--port", required=True)
    parser.add_argument("--bit", type=int, required=True)
    args = parser.parse_args()
    with open(args.netlist) as handle:
        text = handle.read()

    start, end = module_span(text, args.module)
    module = text[start:end]
    net = port_net(module, args.port, args.bit)
    driver = re.compile(rf"^(\s*assign {re.escape(net)} = )(.*);$", re.MULTILINE)
    found = driver.findall(module)
    if len(found) != 1:
        sys.exit(f"plant-fault: {net} has {len(found)} gate drivers in {args.module}")

    # The gate that drives the bit is inverted
    module = driver.sub(lambda match: f"{match.group(1)}~({match.group(2)});", module)
    with open(args.output, "w") as handle:
        handle.write(text[:start] + module + text[end:])
    print(f"plant-fault: {args.module} {args.port}[{args.bit}] driver {net} inverted "
          f"(was {found[0][1].strip()})")


if __name__ == "__main__":
    main()
