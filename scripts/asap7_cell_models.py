#!/usr/bin/env python3
"""Write plain SystemVerilog models of the ASAP7 RVT standard cells from their Liberty functions.

Usage, from the platform's lib/NLDM folder of the OpenROAD flow:
  scripts/asap7_cell_models.py asap7sc7p5t_{AO,OA,SIMPLE}_RVT_TT_nldm_211120.lib.gz \
    asap7sc7p5t_INVBUF_RVT_TT_nldm_220122.lib.gz asap7sc7p5t_SEQ_RVT_TT_nldm_220123.lib \
    > dv/netlist/asap7_cell_models.sv
  verible-verilog-format --inplace dv/netlist/asap7_cell_models.sv
"""

import gzip
import re
import sys

TOKEN = re.compile(r'"(?:[^"\\]|\\.)*"|[{}();:,]|[^\s{}();:,"]+')
GROUP_HEAD = re.compile(r"^(\w+)$")


def read(path):
    opener = gzip.open if path.endswith(".gz") else open
    with opener(path, "rt") as handle:
        text = handle.read()
    text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
    return text.replace("\\\n", " ")


def parse(text):
    """Return the Liberty file as nested (kind, name, attributes, groups) tuples."""
    tokens = TOKEN.findall(text)
    root = ("root", "", {}, [])
    stack = [root]
    i = 0
    while i < len(tokens):
        token = tokens[i]
        if token == "}":
            stack.pop()
            i += 1
        elif i + 1 < len(tokens) and tokens[i + 1] == ":":
            value = tokens[i + 2].strip('"')
            stack[-1][2][token] = value
            i += 3
            if i < len(tokens) and tokens[i] == ";":
                i += 1
        elif i + 1 < len(tokens) and tokens[i + 1] == "(":
            close = tokens.index(")", i)
            args = [t.strip('"') for t in tokens[i + 2 : close] if t != ","]
            if close + 1 < len(tokens) and tokens[close + 1] == "{":
                group = (token, args, {}, [])
                stack[-1][3].append(group)
                stack.append(group)
                i = close + 2
            else:
                i = close + 1
                if i < len(tokens) and tokens[i] == ";":
                    i += 1
        else:
            i += 1
    return root


def expression(function, names):
    """Translate a Liberty Boolean function into a SystemVerilog expression."""
    text = function.replace("!", "~").replace("*", "&").replace("+", "|")
    for word in re.findall(r"[A-Za-z_]\w*", text):
        if word not in names:
            raise ValueError(f"unknown name {word} in {function}")
    text = re.sub(r"\b([01])\b", r"1'b\1", text)
    if re.search(r"[A-Za-z0-9_)']\s+[A-Za-z0-9_(~]", text):
        raise ValueError(f"implicit AND in {function}")
    return text


def model(cell):
    _, (name,), attributes, groups = cell
    pins = [g for g in groups if g[0] == "pin"]
    inputs = [p[1][0] for p in pins if p[2].get("direction") == "input"]
    outputs = [p[1][0] for p in pins if p[2].get("direction") == "output"]
    states = [g for g in groups if g[0] in ("ff", "latch")]
    body = []
    names = set(inputs)

    if attributes.get("clock_gating_integrated_cell") == "latch_posedge_precontrol":
        role = {key: p[1][0] for p in pins for key in p[2] if key.startswith("clock_gate_")}
        clock = role["clock_gate_clock_pin"]
        enable = role["clock_gate_enable_pin"]
        test = role.get("clock_gate_test_pin")
        gate = f"{enable} | {test}" if test else enable
        body += [
            "  logic IQ;",
            "  always_latch begin",
            f"    if (!{clock}) IQ = {gate};",
            "  end",
            f"  assign {role['clock_gate_out_pin']} = {clock} & IQ;",
        ]
        return header(name, inputs, outputs) + body + ["endmodule", ""]
    if any(g[0] == "statetable" for g in groups):
        return None

    for kind, (state, state_not), group, _ in states:
        names |= {state, state_not}
        body.append(f"  logic {state};")
        if any(state_not in p[2].get("function", "") for p in pins):
            body.append(f"  wire {state_not} = ~{state};")
        data = expression(group.get("next_state", group.get("data_in", "")), set(inputs))
        controls = []
        for key, value in (("clear", "1'b0"), ("preset", "1'b1")):
            if key in group:
                controls.append((expression(group[key], set(inputs)), value))
        # Clear and preset together give the state of clear_preset_var1, so that one goes first.
        if group.get("clear_preset_var1") == "H":
            controls.reverse()
        if kind == "ff":
            events = [edge(group["clocked_on"], inputs)]
            for condition, _ in controls:
                events.append(edge(condition, inputs))
            body.append(f"  always @({' or '.join(events)}) begin")
            branch = "if"
            for condition, value in controls:
                body.append(f"    {branch} ({condition}) {state} <= {value};")
                branch = "else if"
            tail = f"{state} <= {data};"
            body.append(f"    else {tail}" if controls else f"    {tail}")
            body.append("  end")
        else:
            enable = expression(group["enable"], set(inputs))
            body.append("  always_latch begin")
            branch = "if"
            for condition, value in controls:
                body.append(f"    {branch} ({condition}) {state} = {value};")
                branch = "else if"
            body.append(f"    {branch} ({enable}) {state} = {data};")
            body.append("  end")

    for pin in pins:
        if pin[2].get("direction") == "output":
            function = pin[2].get("function")
            if function is None:
                return None
            body.append(f"  assign {pin[1][0]} = {expression(function, names)};")
    return header(name, inputs, outputs) + body + ["endmodule", ""]


def edge(condition, inputs):
    """Return the event of a clock or asynchronous control given as a pin or an inverted pin."""
    match = re.fullmatch(r"([!~]?)\(?(\w+)\)?", condition.replace(" ", ""))
    if not match or match.group(2) not in inputs:
        raise ValueError(f"clock or control {condition} is not a single pin")
    return ("negedge " if match.group(1) else "posedge ") + match.group(2)


def header(name, inputs, outputs):
    ports = [f"    output logic {pin}" for pin in outputs]
    ports += [f"    input  logic {pin}" for pin in inputs]
    if not ports:
        return [f"module {name};"]
    return [f"module {name} ("] + [p + "," for p in ports[:-1]] + [ports[-1], ");"]


def main():
    lines = [
        "// Generated by scripts/asap7_cell_models.py from the ASAP7 RVT Liberty files. Do not edit.",
        "",
    ]
    skipped = []
    seen = set()
    for path in sys.argv[1:]:
        for group in parse(read(path))[3]:
            for cell in (g for g in group[3] if g[0] == "cell"):
                name = cell[1][0]
                if name in seen:
                    continue
                seen.add(name)
                text = model(cell)
                if text is None:
                    skipped.append(name)
                else:
                    lines += text
    if skipped:
        lines.append("// No model for " + ", ".join(sorted(skipped)))
    print("\n".join(lines))


if __name__ == "__main__":
    main()
