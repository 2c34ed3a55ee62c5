#!/usr/bin/env python3
"""Netlist copy for Icarus with every ASAP7 cell written inline from its own model.

Icarus needs about 11 kB for every cell instance with its own scope, which
puts the whole design far beyond the machine. Written inline, the gates of a
model become one assignment per output with the same unknown-value rules (an
and, or or not of an unknown or floating input), and a flop or latch keeps the
UDPs of its model with their inputs as expressions. The specify blocks are
left out, as Icarus does without -gspecify, and the delayed copies of the
timing checks become the pins they copy.
"""
import re
import sys

CELL_START = re.compile(r"^\s*([A-Za-z0-9_]+_ASAP7_75t_R)\s+(\\\S+|[A-Za-z_][A-Za-z0-9_$]*)\s*\(")
PIN = re.compile(r"\.([A-Za-z0-9_]+)\s*\(\s*((?:\\\S+\s)|[^()]*?)\s*\)")
GATE = re.compile(r"^\s*([A-Za-z_][A-Za-z0-9_]*)\s*\((.*)\)\s*;\s*$")
CONSTANT = re.compile(r"1'b[01xz]")
GATES = ("and", "or", "not", "buf")
OPERATORS = {"and": " & ", "or": " | "}
NOTIFIER = "\\gls_notifier "


def fail(message):
    print(f"gls: FAIL {message}")
    sys.exit(1)


def compile_cell(cell, directions, wires, gates):
    """Statements of one cell with {pin} and {local.wire} fields for an instance."""
    drivers = {}
    udps = []
    for primitive, terminals in gates:
        if primitive in GATES:
            drivers[terminals[0]] = (primitive, terminals[1:])
        else:
            udps.append((primitive, terminals))
    udp_outputs = {terminals[0] for _, terminals in udps}

    def leaf(name):
        if name.startswith("delayed_"):
            name = name[len("delayed_"):]
        if directions.get(name) == "input":
            return "{" + name + "}"
        if name == "notifier":
            return "{notifier}"
        if CONSTANT.fullmatch(name):
            return name
        if name in udp_outputs:
            return "{local." + name + "}"
        return None

    def expand(name, depth=0):
        term = leaf(name)
        if term is not None:
            return term
        if name not in drivers or depth > 16:
            fail(f"{cell}: cannot expand {name}")
        primitive, inputs = drivers[name]
        terms = [expand(item, depth + 1) for item in inputs]
        if primitive == "buf":
            # A buffer turns a floating input into an unknown, as the operators do
            return terms[0] if CONSTANT.fullmatch(terms[0]) else f"(1'b1 & {terms[0]})"
        if primitive == "not":
            return f"~{terms[0]}"
        return "(" + OPERATORS[primitive].join(terms) + ")"

    # A UDP output that only a buffer copies to a pin drives the pin itself
    direct = {}
    for port, direction in directions.items():
        if direction != "output" or port not in drivers:
            continue
        primitive, inputs = drivers[port]
        if primitive == "buf" and inputs[0] in udp_outputs:
            users = [t for _, terms in gates for t in terms[1:] if t == inputs[0]]
            if len(users) == 1 and inputs[0] not in direct:
                direct[inputs[0]] = port

    statements = []
    for wire in sorted(udp_outputs - set(direct)):
        if wire not in wires:
            fail(f"{cell}: UDP output {wire} not declared")
        statements.append("wire {local." + wire + "};")
    for primitive, terminals in udps:
        output = "{" + direct[terminals[0]] + "}" if terminals[0] in direct else "{local." + terminals[0] + "}"
        statements.append(f"{primitive} ({', '.join([output] + [expand(t) for t in terminals[1:]])});")
    for port, direction in directions.items():
        if direction == "output" and port not in direct.values():
            statements.append("assign {" + port + "} = " + expand(port) + ";")
    return statements


def read_cells(paths):
    """Pin directions and instance statements of every cell model."""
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
                gates.append((gate.group(1), [t.strip() for t in gate.group(2).split(",")]))
            cells[name] = (directions, compile_cell(name, directions, wires, gates))
    return cells


class Local:
    """Short internal net names of one instance."""

    def __init__(self, serial):
        self.serial = serial

    def __getattr__(self, wire):
        return f"gls_{self.serial}_{wire}"


def inline(instance, cell, pins, cells, serial):
    """The statements of one cell instance."""
    directions, statements = cells[cell]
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
    local = Local(serial)
    lines.extend("  " + statement.format(local=local, notifier=NOTIFIER, **nets) for statement in statements)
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
            pins = dict(PIN.findall(text[match.end() - 1:]))
            if notifier_due:
                # Never assigned, so unknown and constant, as in every cell model
                writer.write(f"  reg {NOTIFIER};\n")
                notifier_due = False
            writer.write("\n".join(inline(instance, cell, pins, cells, count)) + "\n")
            count += 1
    print(f"gls: {count} cells written inline")


if __name__ == "__main__":
    main()
