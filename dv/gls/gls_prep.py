#!/usr/bin/env python3
"""Simulation copy of the synthesized tmk_top with a port shim and fakeram models."""
import hashlib
import os
import re
import sys

PLATFORM_VERILOG = os.path.join(os.environ.get("FLOW_HOME", "/opt/orfs/flow"), "platforms/asap7/verilog")
TEMPLATE_MACRO = "fakeram7_256x32"
PORT_PATTERN = re.compile(r"^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?(\\\S+|[A-Za-z_][A-Za-z0-9_$]*)\s*;")
BIT_PATTERN = re.compile(r"^\\([A-Za-z_][A-Za-z0-9_]*)\[(\d+)\]$")
TOP_PATTERN = re.compile(r"^module\s+tmk_top(?=\s*\()")
MACRO_PATTERN = re.compile(r"^\s*(fakeram7_(\d+)x(\d+))\s+\S+\s*\(")
OR_WRITE = "mem[addr_in] <= (wd_in) | (mem[addr_in]);"


def fail(message):
    print(f"gls: FAIL {message}")
    sys.exit(1)


def module_name(line):
    """Name of the module a 'module' line opens."""
    return line.split()[1].split("(")[0]


def copy_header(line, reader, writer):
    """Writes a module line and the rest of its port list."""
    writer.write(line)
    while not line.rstrip().endswith(");"):
        line = next(reader)
        writer.write(line)


def stub_body(header):
    """Port declarations of a part module, with every output driven unknown."""
    lines = []
    for line in header:
        match = PORT_PATTERN.match(line)
        if not match:
            continue
        lines.append(line)
        direction, high, low, name = match.groups()
        if direction == "output":
            width = 1 if high is None else abs(int(high) - int(low)) + 1
            lines.append(f"  assign {name}{' ' if name.startswith(chr(92)) else ''} = {{{width}{{1'bx}}}};\n")
    return lines


def module_twins(source):
    """Modules whose text equals that of an earlier module but for the name, each
    mapped to that earlier module (the horizontal lanes come out of synthesis alike)."""
    first = {}
    twins = {}
    name = None
    digest = None
    with open(source, encoding="utf-8") as reader:
        for line in reader:
            if line.startswith("module "):
                name = module_name(line)
                digest = hashlib.sha256(line[len("module ") + len(name):].encode())
            elif name is not None:
                digest.update(line.encode())
                if line.startswith("endmodule"):
                    key = digest.hexdigest()
                    if key in first:
                        twins[name] = first[key]
                    else:
                        first[key] = name
                    name = None
    return twins


def copy_netlist(source, target, stub):
    """Copies the netlist with tmk_top renamed and the modules that match stub left
    unknown, and returns the ports of tmk_top, the macros used and the modules stubbed."""
    ports = []
    macros = set()
    stubbed = []
    in_top = False
    top_count = 0
    stub_lines = None
    twins = module_twins(source)
    with open(source, encoding="utf-8") as reader, open(target, "w", encoding="utf-8") as writer:
        for line in reader:
            if line.startswith("module ") and module_name(line) in twins:
                while not line.startswith("endmodule"):
                    line = next(reader)
                continue
            words = line.split(None, 1)
            if words and words[0] in twins:
                line = line.replace(words[0], twins[words[0]], 1)
            if stub_lines is not None:
                if line.startswith("endmodule"):
                    writer.writelines(stub_body(stub_lines))
                    writer.write(line)
                    stub_lines = None
                else:
                    stub_lines.append(line)
                continue
            top = TOP_PATTERN.match(line)
            if top:
                line = "module tmk_top_netlist" + line[top.end():]
                in_top = True
                top_count += 1
            elif line.startswith("module ") and stub and re.search(stub, module_name(line)):
                stubbed.append(module_name(line))
                # The port list of the header, then the declarations alone
                copy_header(line, reader, writer)
                stub_lines = []
                continue
            elif line.startswith("module "):
                # Each part is verilated on its own under --hierarchical
                copy_header(line, reader, writer)
                line = "/*verilator hier_block*/\n"
            elif in_top:
                match = PORT_PATTERN.match(line)
                if match:
                    ports.append(match.groups())
                elif line.startswith("endmodule"):
                    in_top = False
            match = MACRO_PATTERN.match(line)
            if match:
                macros.add((match.group(1), int(match.group(2)), int(match.group(3))))
            writer.write(line)
    if top_count != 1:
        fail(f"{source}: {top_count} modules named tmk_top, expected one")
    return ports, macros, stubbed, twins


def group_ports(ports):
    """Joins the bit ports that synthesis split back into vectors, in declaration order."""
    vectors = {}
    order = []
    for direction, high, low, name in ports:
        if direction == "inout":
            fail(f"inout port {name} in tmk_top")
        match = BIT_PATTERN.match(name)
        if match:
            base, bit = match.group(1), int(match.group(2))
            bits = {bit}
        elif high is not None:
            base = name
            bits = set(range(min(int(high), int(low)), max(int(high), int(low)) + 1))
        else:
            base, bits = name, None
        if base not in vectors:
            vectors[base] = [direction, bits, name]
            order.append(base)
        elif vectors[base][1] is None or bits is None or vectors[base][0] != direction:
            fail(f"port {base} declared twice")
        else:
            vectors[base][1] |= bits
    result = []
    for base in order:
        direction, bits, name = vectors[base]
        if bits is not None and bits != set(range(len(bits))):
            fail(f"port {base} has gaps in its bits")
        result.append((base, direction, None if bits is None else len(bits), name))
    return result


def write_shim(target, ports):
    """tmk_top with the vector ports of the RTL around the netlist with split ports."""
    lines = ["// Generated by dv/gls/gls_prep.py: tmk_top ports around the synthesized netlist",
             "module tmk_top (", "    " + ",\n    ".join(base for base, _, _, _ in ports), ");"]
    for base, direction, width, _ in ports:
        lines.append(f"  {direction} {'' if width is None else f'[{width - 1}:0] '}{base};")
    lines.append("  tmk_top_netlist u_netlist (")
    connections = []
    for base, _, width, name in ports:
        if width is None or not name.startswith("\\"):
            connections.append(f"      .{base}({base})")
        else:
            connections.extend(f"      .\\{base}[{bit}] ({base}[{bit}])" for bit in range(width))
    lines.append(",\n".join(connections))
    lines.append("  );")
    lines.append("endmodule")
    with open(target, "w", encoding="utf-8") as writer:
        writer.write("\n".join(lines) + "\n")


def macro_model(name, depth, width):
    """The platform model of one macro, or the template model resized where the platform has none."""
    path = os.path.join(PLATFORM_VERILOG, f"{name}.v")
    if os.path.exists(path):
        with open(path, encoding="utf-8") as reader:
            text = reader.read()
    else:
        template = os.path.join(PLATFORM_VERILOG, f"{TEMPLATE_MACRO}.v")
        if not os.path.exists(template):
            fail(f"{template} missing")
        with open(template, encoding="utf-8") as reader:
            text = reader.read()
        address_width = max(1, (depth - 1).bit_length())
        for pattern, value in ((r"parameter BITS = \d+;", f"parameter BITS = {width};"),
                               (r"parameter WORD_DEPTH = \d+;", f"parameter WORD_DEPTH = {depth};"),
                               (r"parameter ADDR_WIDTH = \d+;", f"parameter ADDR_WIDTH = {address_width};")):
            text, count = re.subn(pattern, value, text)
            if count != 1:
                fail(f"{template}: '{pattern}' found {count} times")
        text = text.replace(TEMPLATE_MACRO, name)
    # The platform models OR the write data into the old word, so a word that
    # starts unknown stays unknown. The copy writes the word as an SRAM does.
    if text.count(OR_WRITE) != 1:
        fail(f"{name}: write statement of the platform model not found")
    text = text.replace(OR_WRITE, "mem[addr_in] <= wd_in;")
    # Icarus and Yosys refuse the edge-sensitive path without a data source in
    # the timing placeholders, and the checks are all zero, so the copy has none
    text, count = re.subn(r"^\s*specify\b.*?^\s*endspecify\b[^\n]*\n", "", text, flags=re.MULTILINE | re.DOTALL)
    if count != 1:
        fail(f"{name}: specify block of the platform model not found")
    if not re.search(rf"^module {name}\b", text, re.MULTILINE):
        fail(f"{name}: module not found in its model")
    return text


def write_macros(path, macros):
    """Models of the macros that a netlist uses."""
    with open(path, "w", encoding="utf-8") as writer:
        writer.write("// Generated by dv/gls/gls_prep.py from the ASAP7 platform models\n")
        for name, depth, width in sorted(macros):
            writer.write(macro_model(name, depth, width) + "\n")


def main():
    if len(sys.argv) not in (3, 4):
        fail("usage: gls_prep.py <netlist> <output directory> [<regex of modules left unknown>]")
    netlist, out = sys.argv[1], sys.argv[2]
    stub = sys.argv[3] if len(sys.argv) == 4 else ""
    if not os.path.exists(netlist):
        fail(f"{netlist}: netlist missing, run make synth first or set GLS_NETLIST")
    os.makedirs(out, exist_ok=True)
    ports, macros, stubbed, twins = copy_netlist(netlist, os.path.join(out, "netlist.v"), stub)
    if stub and not stubbed:
        fail(f"no module matches '{stub}'")
    with open(os.path.join(out, "stubbed.txt"), "w", encoding="utf-8") as writer:
        writer.writelines(name + "\n" for name in stubbed)
    ports = group_ports(ports)
    if not ports:
        fail(f"{netlist}: no ports found for tmk_top")
    write_shim(os.path.join(out, "tmk_top.v"), ports)
    write_macros(os.path.join(out, "fakeram.v"), macros)
    print(f"gls: {netlist} prepared, {len(ports)} ports, macros {' '.join(sorted(m[0] for m in macros)) or 'none'}, "
          f"{len(twins)} modules shared with a twin, {len(stubbed)} modules with unknown outputs")


if __name__ == "__main__":
    main()
