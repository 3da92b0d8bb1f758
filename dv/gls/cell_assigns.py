#!/usr/bin/env python3
import argparse
import re
import sys

PRIMITIVE = re.compile(r"^\s*(and|or|not|buf)\s*\(([^)]*)\);", re.MULTILINE)
MODULE = re.compile(r"^module (\w+)\s*\((.*?)\);(.*?)^endmodule", re.MULTILINE | re.DOTALL)
INSTANCE = re.compile(r"^(\s*)(\w+_ASAP7_75t_R)\s+(\S+)\s+\(\n(.*?)\n\s*\);\n", re.MULTILINE | re.DOTALL)
PIN = re.compile(r"^\s*\.(\w+)\((.*)\),?$")
OPERATOR = {"and": " & ", "or": " | "}


def cell_functions(paths):
    """Each output of each combinational cell as one expression of its inputs."""
    functions = {}
    for path in paths:
        with open(path) as handle:
            text = handle.read()
        for name, _, body in MODULE.findall(text):
            outputs = re.findall(r"^\s*output\s+([\w\s,]+);", body, re.MULTILINE)
            outputs = [pin.strip() for group in outputs for pin in group.split(",")]
            drivers = {}
            for kind, terms in PRIMITIVE.findall(body):
                terms = [term.strip() for term in terms.split(",")]
                drivers[terms[0]] = (kind, terms[1:])

            def expand(signal, depth=0):
                if depth > 20:
                    sys.exit(f"cell-assigns: loop in the model of {name}")
                if signal not in drivers:
                    return signal
                kind, inputs = drivers[signal]
                parts = [expand(term, depth + 1) for term in inputs]
                if kind == "not":
                    return f"~{parts[0]}"
                if kind == "buf":
                    return parts[0]
                return "(" + OPERATOR[kind].join(parts) + ")"

            functions[name] = {pin: expand(pin) for pin in outputs}
    return functions


def substitute(expression, nets):
    # The trailing space ends an escaped identifier
    return re.sub(r"\b([A-Za-z_]\w*)\b", lambda match: f"({nets[match.group(1)]} )"
                  if match.group(1) in nets else match.group(0), expression)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("output")
    parser.add_argument("models", nargs="+")
    args = parser.parse_args()
    functions = cell_functions(args.models)
    with open(args.netlist) as handle:
        text = handle.read()

    replaced = 0
    kept = 0

    def replace(match):
        nonlocal replaced, kept
        indent, cell, _, body = match.groups()
        if cell not in functions:
            kept += 1
            return match.group(0)
        nets = {}
        for line in body.split("\n"):
            pin = PIN.match(line)
            if not pin:
                sys.exit(f"cell-assigns: cannot read the pin line {line!r}")
            nets[pin.group(1)] = pin.group(2).strip()
        lines = []
        for output, expression in functions[cell].items():
            if nets.get(output):
                lines.append(f"{indent}assign {nets[output]} = {substitute(expression, nets)};\n")
        replaced += 1
        return "".join(lines)

    text = INSTANCE.sub(replace, text)
    with open(args.output, "w") as handle:
        handle.write(text)
    print(f"cell-assigns: {replaced} combinational cells written as assignments, {kept} cells kept")


if __name__ == "__main__":
    main()
