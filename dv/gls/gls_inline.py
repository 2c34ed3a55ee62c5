#!/usr/bin/env python3
"""Netlist copy for Icarus with every ASAP7 cell written inline from its own model.

Icarus needs about 11 kB for every cell instance, so the whole design does not
fit the machine. A combinational cell becomes one assignment per output, built
from the gates of its model with the same unknown-value rules, and a flop or
latch becomes the gates and UDPs of its model with short internal net names.
The specify blocks are left out, as Icarus does without -gspecify, and the
delayed copies of the timing checks become the pins they copy.
"""
import re
import sys

CELL_START = re.compile(r"^\s*([A-Za-z0-9_]+_ASAP7_75t_R)\s+(\\\S+|[A-Za-z_][A-Za-z0-9_$]*)\s*\(")
PIN = re.compile(r"\.([A-Za-z0-9_]+)\s*\(\s*((?:\\\S+\s)|[^()]*?)\s*\)")
GATE = re.compile(r"^\s*([A-Za-z_][A-Za-z0-9_]*)\s*\((.*)\)\s*;\s*$")
NOTIFIER = "\\gls_notifier "


def fail(message):
    print(f"gls: FAIL {message}")
    sys.exit(1)


def read_cells(paths):
    """Ports and function primitives of every cell model."""
    cells = {}
    for path in paths:
        with open(path, encoding="utf-8") as reader:
            text = reader.read()
        for match in re.finditer(r"^module\s+(\S+)\s*\(([^)]*)\)\s*;(.*?)^endmodule", text, re.MULTILINE | re.DOTALL):
            name, body = match.group(1), match.group(3)
            directions = {}
            for direction, names in re.findall(r"^\s*(input|output)\s+([^;]*);", body, re.MULTILINE):
                for port in names.split(","):
                    directions[port.strip()] = direction
            if "// Function" not in body:
                continue
            function = body.split("// Function", 1)[1].split("// Timing", 1)[0]
            wires = []
            gates = []
            for line in function.splitlines():
                line = line.strip()
                if not line:
                    continue
                if line.startswith("wire "):
                    wires.extend(w.strip() for w in line[len("wire "):].rstrip(";").split(","))
                    continue
                gate = GATE.match(line)
                if not gate:
                    fail(f"{path}: {name}: unparsed function line '{line}'")
                terminals = [t.strip() for t in gate.group(2).split(",")]
                gates.append((gate.group(1), terminals))
            cells[name] = (directions, wires, gates, expressions(name, directions, wires, gates))
    return cells


OPERATORS = {"and": " & ", "or": " | "}


def expressions(cell, directions, wires, gates):
    """Output expressions of a combinational cell over its input pins, or None for a cell with a UDP."""
    drivers = {}
    for primitive, terminals in gates:
        if primitive not in ("and", "or", "not", "buf"):
            return None
        drivers[terminals[0]] = (primitive, terminals[1:])

    def expand(name, depth=0):
        if name in directions and directions[name] == "input":
            return "{" + name + "}"
        if re.fullmatch(r"1'b[01]", name):
            return name
        if name not in drivers or depth > 16:
            fail(f"{cell}: cannot expand {name}")
        primitive, inputs = drivers[name]
        terms = [expand(term, depth + 1) for term in inputs]
        if primitive == "buf":
            # A buffer turns Z into X, as the operators do
            return terms[0] if terms[0].startswith("1'b") else f"(1'b1 & {terms[0]})"
        if primitive == "not":
            return f"~{terms[0]}"
        return "(" + OPERATORS[primitive].join(terms) + ")"

    return {port: expand(port) for port, direction in directions.items() if direction == "output"}


def inline(instance, cell, pins, cells, serial):
    """One cell instance as assignments, or as the primitives of its model with short internal net names."""
    directions, wires, gates, outputs = cells[cell]
    local = {wire: f"gls_{serial}_{index}" for index, wire in enumerate(wires)}
    lines = []
    nets = {}
    for port, direction in directions.items():
        net = pins.get(port, "").strip()
        if not net:
            if direction == "input":
                fail(f"{instance} ({cell}): input {port} unconnected")
            net = f"gls_{serial}_{port}"
            lines.append(f"  wire {net};")
        elif net.startswith("\\"):
            net += " "
        nets[port] = net
    for port in pins:
        if port not in directions:
            fail(f"{instance} ({cell}): no pin {port}")

    if outputs is not None:
        for port, expression in outputs.items():
            lines.append(f"  assign {nets[port]} = {expression.format(**nets)};")
        return lines

    lines.extend(f"  wire {local[wire]};" for wire in wires)

    def terminal(name):
        if name.startswith("delayed_"):
            name = name[len("delayed_"):]
        if name in nets:
            return nets[name]
        if name in local:
            return local[name]
        if name == "notifier":
            return NOTIFIER
        if re.fullmatch(r"1'b[01xz]", name):
            return name
        fail(f"{cell}: unknown terminal {name}")
        return name

    for primitive, terminals in gates:
        lines.append(f"  {primitive} ({', '.join(terminal(t) for t in terminals)});")
    return lines


def main():
    if len(sys.argv) < 4:
        fail("usage: gls_inline.py <netlist in> <netlist out> <cell models...>")
    source, target, models = sys.argv[1], sys.argv[2], sys.argv[3:]
    cells = read_cells(models)
    if not cells:
        fail("no cell models read")
    count = 0
    notifier_due = False
    with open(source, encoding="utf-8") as reader, open(target, "w", encoding="utf-8") as writer:
        pending = None
        for line in reader:
            if pending is not None:
                pending.append(line)
                if not line.rstrip().endswith(");"):
                    continue
                text = "".join(pending)
                pending = None
            else:
                match = CELL_START.match(line)
                if not match:
                    writer.write(line)
                    if line.startswith("module "):
                        notifier_due = True
                    continue
                if not line.rstrip().endswith(");"):
                    pending = [line]
                    continue
                text = line
            match = CELL_START.match(text)
            cell, instance = match.group(1), match.group(2)
            if cell not in cells:
                fail(f"{instance}: cell {cell} has no model")
            pins = {port: net for port, net in PIN.findall(text[match.end() - 1:])}
            if notifier_due:
                # Never assigned, so unknown and constant, as in every cell model
                writer.write(f"  reg {NOTIFIER};\n")
                notifier_due = False
            writer.write("\n".join(inline(instance, cell, pins, cells, count)) + "\n")
            count += 1
    print(f"gls: {count} cells written as their model primitives")


if __name__ == "__main__":
    main()
