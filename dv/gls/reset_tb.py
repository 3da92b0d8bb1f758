#!/usr/bin/env python3
import argparse
import re
import sys

TOP = "blsu_top"
CLOCK = "clk_i"
RESET = "rst_ni"

# Outputs that must be known once reset is applied, beside every *valid_o, *ready_o and *busy_o
CONTROL_OUTPUTS = (
    "credit_o",
    "load_wb_valid_o",
    "complete_valid_o",
    "replay_valid_o",
    "atomic_busy_o",
    "tlb_req_valid_o",
    "cache_rd_valid_o",
    "cache_wr_valid_o",
    "miss_valid_o",
    "inval_ready_o",
    "csr_rvalid_o",
    "status_o",
    "slot_o",
)
CONTROL_PATTERN = re.compile(r"(valid|ready|busy)_o$")

RESET_CYCLES = 4
CHECK_CYCLES = 16


def top_ports(netlist):
    module = re.search(rf"^module {TOP}\b.*?^endmodule", netlist, re.MULTILINE | re.DOTALL)
    if not module:
        sys.exit(f"reset-tb: no module {TOP} in the netlist")
    ports = []
    for direction, high, low, name in re.findall(
        r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?\\?(\w+)\s*;", module.group(0), re.MULTILINE
    ):
        width = abs(int(high) - int(low)) + 1 if high else 1
        ports.append((direction, width, name))
    return ports


def testbench(ports):
    inputs = [(width, name) for direction, width, name in ports if direction == "input"]
    outputs = [(width, name) for direction, width, name in ports if direction == "output"]
    names = {name for _, name in inputs + outputs}
    missing = [name for name in (CLOCK, RESET) + CONTROL_OUTPUTS if name not in names]
    if missing:
        sys.exit(f"reset-tb: the netlist has no port {', '.join(missing)}")
    checked = [
        (width, name)
        for width, name in outputs
        if name in CONTROL_OUTPUTS or CONTROL_PATTERN.search(name)
    ]

    lines = ["`timescale 1ns / 10ps", "module tb_gls_reset;", ""]
    for width, name in inputs:
        lines.append(f"  reg [{width - 1}:0] {name};")
    for width, name in outputs:
        lines.append(f"  wire [{width - 1}:0] {name};")
    lines.append("  integer failures;")
    lines.append("")
    lines.append(f"  {TOP} u_dut (")
    connections = [f"      .{name}({name})" for _, name in inputs + outputs]
    lines.append(",\n".join(connections))
    lines.append("  );")
    lines.append("")

    # CLOCK, 400 MHz
    lines.append(f"  always #1.25 {CLOCK} = ~{CLOCK};")
    lines.append("")

    lines.append("  task automatic check(input [8*16-1:0] phase);")
    lines.append("    begin")
    for width, name in checked:
        lines.append(f"      if (^{name} === 1'bx) begin")
        lines.append(f'        $display("reset-tb: FAIL {name} = %b %0s", {name}, phase);')
        lines.append("        failures = failures + 1;")
        lines.append("      end")
    lines.append("    end")
    lines.append("  endtask")
    lines.append("")

    # Every register starts at X, the inputs other than clock and reset idle at zero.
    # +skip_reset leaves the reset released, which must leave outputs unknown.
    lines.append("  initial begin")
    lines.append("    failures = 0;")
    for _, name in inputs:
        if name not in (CLOCK, RESET):
            lines.append(f"    {name} = '0;")
    lines.append(f"    {CLOCK} = 1'b0;")
    lines.append(f"    {RESET} = 1'bx;")
    lines.append("    #0.5;")
    lines.append('    if (!$test$plusargs("skip_reset")) begin')
    lines.append(f"      {RESET} = 1'b0;")
    lines.append("    end else begin")
    lines.append(f"      {RESET} = 1'b1;")
    lines.append("    end")
    lines.append(f"    repeat ({RESET_CYCLES}) @(posedge {CLOCK});")
    lines.append(f"    @(negedge {CLOCK});")
    lines.append('    check("in reset");')
    lines.append(f"    {RESET} = 1'b1;")
    lines.append(f"    repeat ({CHECK_CYCLES}) begin")
    lines.append(f"      @(negedge {CLOCK});")
    lines.append('      check("after reset");')
    lines.append("    end")
    lines.append(
        f'    $display("reset-tb: {len(checked)} control outputs checked, %0d unknown", failures);'
    )
    lines.append('    if (failures == 0) $display("reset-tb: PASS");')
    lines.append("    $finish;")
    lines.append("  end")
    lines.append("")
    lines.append("endmodule")
    return "\n".join(lines) + "\n", checked


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("output")
    args = parser.parse_args()
    with open(args.netlist) as handle:
        ports = top_ports(handle.read())
    text, checked = testbench(ports)
    with open(args.output, "w") as handle:
        handle.write(text)
    print(f"reset-tb: {len(ports)} ports, {len(checked)} control outputs checked")


if __name__ == "__main__":
    main()
