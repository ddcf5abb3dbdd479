#!/usr/bin/env python3
"""Replace every standard cell instance of a netlist by the body of its model.

Usage: dv/netlist/expand_cells.py <netlist> <cell models> > simulation netlist
"""

import re
import sys

MODULE = re.compile(r"^module (\w+) \((.*?)\);\n(.*?)^endmodule", re.M | re.S)
PORT = re.compile(r"(input|output)\s+logic\s+(\w+)")
INSTANCE = re.compile(r"^(\s*)(\w+_ASAP7_75t_R)\s+(\\\S+ |\S+)\s*\((.*?)\n\s*\);\n", re.M | re.S)
CONNECTION = re.compile(r"\.(\w+)\((.*)\),?$")
WORD = re.compile(r"\b[A-Za-z_]\w*\b")
KEYWORDS = {"assign", "always", "always_latch", "begin", "end", "if", "else", "logic", "wire",
            "posedge", "negedge", "or", "b0", "b1"}


def read_models(path):
    with open(path) as handle:
        text = handle.read()
    models = {}
    for match in MODULE.finditer(text):
        ports = {name for _, name in PORT.findall(match.group(2))}
        outputs = {name for direction, name in PORT.findall(match.group(2)) if direction == "output"}
        models[match.group(1)] = (ports, outputs, match.group(3).rstrip())
    return models


def expand(models, match):
    indent, cell, instance, text = match.groups()
    if cell not in models:
        sys.exit(f"no model for {cell}")
    ports, outputs, body = models[cell]
    nets = {}
    for line in text.strip().splitlines():
        connection = CONNECTION.match(line.strip())
        if not connection:
            sys.exit(f"unparsed connection of {instance}: {line}")
        nets[connection.group(1)] = connection.group(2)
    base = instance.strip().lstrip("\\")
    lines = []
    for line in body.splitlines():
        assigned = re.match(r"\s*assign (\w+) =", line)
        if assigned and assigned.group(1) in outputs and not nets.get(assigned.group(1)):
            continue

        def name(word):
            token = word.group(0)
            if token in ports:
                net = nets.get(token, "")
                if not net:
                    sys.exit(f"{instance}: pin {token} unconnected")
                return net
            if token in KEYWORDS:
                return token
            return f"\\{base}.{token} "

        lines.append(indent + WORD.sub(name, line.strip()))
    return "\n".join(lines) + "\n"


def main():
    models = read_models(sys.argv[2])
    with open(sys.argv[1]) as handle:
        netlist = re.sub(r"^\s*\(\*.*?\*\)\n", "", handle.read(), flags=re.M)
    sys.stdout.write(INSTANCE.sub(lambda match: expand(models, match), netlist))


if __name__ == "__main__":
    main()
