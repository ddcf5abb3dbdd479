#!/usr/bin/env python3
"""Write a testbench that drives every cell type of a netlist through all input values.

Usage: dv/netlist/cell_check.py <netlist> <cell models> > testbench.sv
"""

import random
import re
import sys

CELL = re.compile(r"^\s*(\w+_ASAP7_75t_R)\s", re.M)
MODULE = re.compile(r"^module (\w+) \((.*?)\);(.*?)^endmodule", re.M | re.S)
PORT = re.compile(r"(input|output)\s+logic\s+(\w+)")
STEPS = 256


def main():
    with open(sys.argv[1]) as handle:
        used = set(CELL.findall(handle.read()))
    with open(sys.argv[2]) as handle:
        models = {m.group(1): m for m in MODULE.finditer(handle.read())}
    missing = sorted(used - set(models))
    if missing:
        sys.exit("no model for " + ", ".join(missing))

    random.seed(1)
    lines = ["`timescale 1ns / 1ps", "", "module awl_cell_check;"]
    body = []
    for index, name in enumerate(sorted(used)):
        ports = PORT.findall(models[name].group(2))
        inputs = [p for d, p in ports if d == "input"]
        outputs = [p for d, p in ports if d == "output"]
        sequential = "always" in models[name].group(3)
        lines.append(f"  logic [{len(inputs)}:0] in{index};")
        lines.append(f"  wire [{len(outputs)}:0] out{index};")
        connections = [f".{p}(in{index}[{i}])" for i, p in enumerate(inputs)]
        connections += [f".{p}(out{index}[{i}])" for i, p in enumerate(outputs)]
        lines.append(f"  {name} u_cell{index} ({', '.join(connections)});")
        lines.append(f"  assign out{index}[{len(outputs)}] = 1'b0;")

        # Combinational cells see every input value. Sequential ones see a fixed random sequence in
        # which the clock and the other inputs change in turn, to avoid a race at the clock edge.
        if sequential:
            clock = 1 << inputs.index("CLK")
            values, value = [], 0
            for step in range(STEPS):
                value = value ^ clock if step % 2 else random.getrandbits(len(inputs)) & ~clock | value & clock
                values.append(value)
        else:
            values = range(2 ** len(inputs))
        for value in values:
            body.append(f"    in{index} = {len(inputs) + 1}'d{value};")
            body.append("    #1;")
            body.append(f'    $display("{name} %b %b", in{index}, out{index});')

    lines += ["", "  initial begin"] + body + ["    $finish;", "  end", "", "endmodule"]
    print("\n".join(lines))


if __name__ == "__main__":
    main()
