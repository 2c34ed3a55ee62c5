#!/usr/bin/env python3
"""Harness sources with some parts of the linked netlist in place of their RTL.

The linked netlist of make synth holds one module per part (the glue of
tmk_top, each unit and each distinct aggregation lane), named after the RTL
module and its first instance path, for example
\\tmk_vagg_lane$tmk_top.u_vagg.gen_lane[0].u_lane, which tmk_vagg instantiates
sixteen times. A part whose parent stays in RTL gets a shim with the header of
its RTL module, which picks the netlist module for its instances and the
renamed RTL for the others. A part left in RTL under a parent taken from the
netlist gets a module with the netlist name and ports around its RTL.
"""
import os
import re
import signal
import subprocess
import sys
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import gls_prep  # noqa: E402

GLUE = "tmk_top"
CELL_LINE = re.compile(r"^\s*[A-Za-z0-9_]+_ASAP7_75t_R\s")
INSTANCE = re.compile(r"^\s*(\\tmk_\S+)\s+(\\\S+\s|\S+)\s*\(")
RTL_PORT = re.compile(r"^\s*(input|output)\s+.*?([A-Za-z_][A-Za-z0-9_]*)\s*(?:\[[^\]]*\]\s*)*,?\s*(?://.*)?$")
RTL_PARAMETER = re.compile(r"^\s*parameter\s+(?:type\s+)?(?:.*\s)?([A-Za-z_][A-Za-z0-9_]*)\s*=")
NETLIST_PORT = re.compile(r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?([A-Za-z_][A-Za-z0-9_]*)\s*;")

# How the instances of an RTL module with several netlist modules are told
# apart by their parameters, and the parameters they get from their RTL parent.
# They copy the instantiations in tmk_top, tmk_vagg and tmk_hagg. The vertical
# lanes take their index at a port, so they share one netlist module.
INSTANCE_RULES = (
    (r"u_tcache_left", "Right == 1'b0", ".Right(1'b0), .FifoDepth(TmkDefaultCfg.LeftFifoDepth)"),
    (r"u_tcache_right", "Right == 1'b1", ".Right(1'b1), .FifoDepth(TmkDefaultCfg.RightFifoDepth)"),
    (r"u_vagg\.gen_lane\[\d+\]\.u_lane", "1", ".Stages(4)"),
    (r"u_hagg\.gen_lane\[\d+\]\.u_lane", "Groups != 1", ".Stages(5)"),
    (r"u_hagg\.u_weight_lane", "Groups == 1", ".Stages(5), .Groups(1)"),
)


def fail(message):
    print(f"gls-parts: FAIL {message}")
    sys.exit(1)


def split_name(part):
    """RTL module and instance path below tmk_top of a part name."""
    if part == GLUE:
        return GLUE, ""
    module, path = part.lstrip("\\").split("$", 1)
    if not path.startswith(GLUE + "."):
        fail(f"part {part}: path does not start at {GLUE}")
    return module, path[len(GLUE) + 1:]


def instance_rule(path):
    """Condition and parameters of an instance path, from INSTANCE_RULES."""
    for pattern, condition, parameters in INSTANCE_RULES:
        if re.fullmatch(pattern, path):
            return condition, parameters
    return None


class Netlist:
    """Part modules of the linked netlist: cells, ports, parent and instance paths."""

    def __init__(self, path):
        self.path = path
        self.order = []
        self.cells = {}
        self.ports = {}
        self.header = {}
        self.children = {}
        name = None
        with open(path, encoding="utf-8") as reader:
            for line in reader:
                if line.startswith("module "):
                    name = gls_prep.module_name(line).lstrip("\\")
                    self.order.append(name)
                    self.cells[name] = 0
                    self.ports[name] = []
                    self.children[name] = []
                    self.header[name] = [line]
                    in_header = not line.rstrip().endswith(");")
                    continue
                if name is None:
                    continue
                if in_header:
                    self.header[name].append(line)
                    in_header = not line.rstrip().endswith(");")
                    continue
                port = NETLIST_PORT.match(line) or gls_prep.PORT_PATTERN.match(line)
                if port and not line.lstrip().startswith("wire"):
                    self.ports[name].append(port.groups())
                    self.header[name].append(line)
                elif CELL_LINE.match(line):
                    self.cells[name] += 1
                else:
                    child = INSTANCE.match(line)
                    if child:
                        self.children[name].append((child.group(1).lstrip("\\"), child.group(2).strip().lstrip("\\")))
                if line.startswith("endmodule"):
                    name = None
        if GLUE not in self.cells:
            fail(f"{path}: no module {GLUE}")
        self.parent = {}
        for parent, children in self.children.items():
            for child, _ in children:
                if child not in self.cells:
                    fail(f"{parent} instantiates {child}, which the netlist does not hold")
                if self.parent.setdefault(child, parent) != parent:
                    fail(f"{child} is instantiated under {self.parent[child]} and {parent}")
        # Instance paths below tmk_top, and the first of them in the part's name
        self.paths = {GLUE: [""]}
        pending = [GLUE]
        while pending:
            parent = pending.pop()
            for child, instance in self.children[parent]:
                self.paths.setdefault(child, []).extend(
                    f"{path}.{instance}" if path else instance for path in self.paths[parent])
                pending.append(child)
        for name in self.order:
            if name not in self.paths:
                fail(f"{name} is instantiated nowhere")
            if split_name(name)[1] not in self.paths[name]:
                fail(f"{name} is not at the instance path of its name")

    def shared(self, name):
        """Whether synthesis mapped the part once for several instances."""
        return len(self.paths[name]) > 1


def plan_groups(netlist, budget):
    """Groups of parts with at most budget cells each, first fit by size. A
    shared part counts once, because it is verilated once for all its instances."""
    groups = []
    totals = []
    for name in sorted(netlist.order, key=lambda name: -netlist.cells[name]):
        size = netlist.cells[name]
        if size > budget:
            print(f"gls-parts: {name} has {size} cells, above the budget of {budget}")
        for index, total in enumerate(totals):
            if total + size <= budget:
                groups[index].append(name)
                totals[index] += size
                break
        else:
            groups.append([name])
            totals.append(size)
    return groups


def rule_of(netlist, name, modules):
    """The rule of every instance of a part, which matches no instance of the
    other netlist modules of its RTL module."""
    rules = {instance_rule(path) for path in netlist.paths[name]}
    if len(rules) != 1 or None in rules:
        fail(f"{name}: its instances are not covered by one rule of INSTANCE_RULES")
    rule = rules.pop()
    for other in modules:
        if other != name and any(instance_rule(path) == rule for path in netlist.paths[other]):
            fail(f"{name}: its rule '{rule[0]}' also matches {other}")
    return rule


def rtl_header(module):
    """Header of an RTL module up to its port list, its parameter and port names."""
    path = os.path.join("rtl", f"{module}.sv")
    if not os.path.exists(path):
        fail(f"{path} missing")
    with open(path, encoding="utf-8") as reader:
        lines = reader.readlines()
    start = next((i for i, line in enumerate(lines) if re.match(rf"^module\s+{module}\b", line)), None)
    if start is None:
        fail(f"{path}: module {module} not found")
    end = next((i for i in range(start, len(lines)) if lines[i].strip() == ");"), None)
    if end is None:
        fail(f"{path}: end of the port list of {module} not found")
    header = lines[start:end + 1]
    parameters = []
    ports = []
    in_ports = False
    for line in header:
        if re.match(r"^\)\s*\($", line.strip()) or line.rstrip().endswith(") ("):
            in_ports = True
        match = RTL_PARAMETER.match(line)
        if match and not in_ports:
            parameters.append(match.group(1))
        match = RTL_PORT.match(line)
        if match:
            ports.append((match.group(1), match.group(2)))
    if not ports:
        fail(f"{path}: no ports found for {module}")
    return path, lines, header, parameters, ports


def netlist_widths(ports):
    """Width of every port of a part module, with bit ports joined."""
    return {base: width for base, _, width, _ in gls_prep.group_ports(ports)}


def port_connections(rtl_ports, widths, part):
    """By-name connections of the RTL ports to the netlist module of a part."""
    names = [name for _, name in rtl_ports]
    for name in widths:
        if name not in names:
            fail(f"{part}: netlist port {name} is not a port of the RTL module")
    connections = []
    for direction, name in rtl_ports:
        if name not in widths:
            if direction == "output":
                fail(f"{part}: output {name} of the RTL module is missing in the netlist")
            continue
        connections.append(f".{name}({name})")
    return connections


def width_checks(widths, part, label):
    """Elaboration checks that each netlist port is as wide as the RTL port."""
    lines = []
    for name, width in widths.items():
        lines.append(f"  if ($bits({name}) != {width or 1}) begin : gen_width_{label}_{name}")
        lines.append(f"    $error(\"gls-parts: {part} port {name} is {width or 1} bits in the netlist\");")
        lines.append("  end")
    return lines


def escaped(name):
    return "\\" + name + " "


def prepare(netlist, group, out):
    """Writes the sources of one group into out and returns the source list."""
    os.makedirs(out, exist_ok=True)
    for name in group:
        if name not in netlist.cells:
            fail(f"{name} is not a part of {netlist.path}")
    selected = set(group)
    # Verilator would schedule every instance of a shared part on its own, so
    # a shared part is verilated once as a library, named after its RTL module
    libraries = {name: split_name(name)[0] + "_gls_netlist" for name in group if netlist.shared(name)}
    if len(set(libraries.values())) != len(libraries):
        fail(f"two shared parts of one RTL module in group {' '.join(group)}")

    # A selected part under an RTL parent needs a forward shim, under a netlist
    # parent it is used by name. Unselected children of a selected parent need
    # a reverse shim.
    forward = {}
    reverse = []
    for name in netlist.order:
        if name == GLUE:
            continue
        parent = netlist.parent[name]
        if name in selected and parent not in selected:
            forward.setdefault(split_name(name)[0], []).append(name)
        elif name not in selected and parent in selected:
            reverse.append(name)

    expected = []
    replaced = set()
    shim_lines = ["// Generated by dv/gls/gls_parts.py: netlist parts in RTL context and RTL parts in netlist context"]
    rtl_copies = []
    for module, names in sorted(forward.items()):
        path, lines, header, parameters, rtl_ports = rtl_header(module)
        replaced.add(path)
        rtl_copies.extend(re.sub(rf"^module\s+{module}\b", f"module {module}_gls_rtl", line) for line in lines)
        modules = [name for name in netlist.order if name != GLUE and split_name(name)[0] == module]
        shim_lines.extend(line.rstrip("\n") for line in header)
        for index, name in enumerate(names):
            widths = netlist_widths(netlist.ports[name])
            condition = rule_of(netlist, name, modules)[0] if len(modules) > 1 else "1"
            shim_lines.append(f"  {'end else ' if index else ''}if ({condition}) begin : gen_gls_netlist_{index}")
            shim_lines.append(f"    {libraries.get(name, escaped(name))} u_netlist (")
            shim_lines.append("        " + ",\n        ".join(port_connections(rtl_ports, widths, name)))
            shim_lines.append("    );")
            shim_lines.append(f"    initial $display(\"gls-parts: netlist %m {name}\");")
            shim_lines.extend("  " + line for line in width_checks(widths, name, f"n{index}"))
            expected.extend(("netlist", instance) for instance in netlist.paths[name])
        if len(modules) > len(names):
            passing = ", ".join(f".{name}({name})" for name in parameters)
            shim_lines.append("  end else begin : gen_gls_rtl")
            shim_lines.append(f"    {module}_gls_rtl {'#(' + passing + ') ' if passing else ''}u_rtl (.*);")
        shim_lines.append("  end")
        shim_lines.append("endmodule")
        shim_lines.append("")

    for name in reverse:
        module = split_name(name)[0]
        _, _, _, _, rtl_ports = rtl_header(module)
        widths = netlist_widths(netlist.ports[name])
        modules = [other for other in netlist.order if other != GLUE and split_name(other)[0] == module]
        rules = {instance_rule(path) for path in netlist.paths[name]}
        if len(modules) > 1 or rules != {None}:
            parameters = rule_of(netlist, name, modules)[1]
        else:
            parameters = ""
        target = f"{module}_gls_rtl" if module in forward else module
        shim_lines.append(f"module {escaped(name)}(")
        shim_lines.append("    " + ",\n    ".join(widths) + "\n);")
        shim_lines.append("  import tmk_pkg::*;")
        shim_lines.extend(line.rstrip("\n") for line in netlist.header[name] if NETLIST_PORT.match(line))
        shim_lines.append(f"  {target} {'#(' + parameters + ') ' if parameters else ''}u_rtl (")
        shim_lines.append("      " + ",\n      ".join(port_connections(rtl_ports, widths, name)))
        shim_lines.append("  );")
        shim_lines.append(f"  initial $display(\"gls-parts: rtl %m {name}\");")
        shim_lines.append("endmodule")
        shim_lines.append("")
        expected.extend(("rtl", instance) for instance in netlist.paths[name])

    # The netlist modules of the selected parts, each shared part in a file of
    # its own
    macros = set()
    files = {name: os.path.join(out, "parts_netlist.v") for name in selected}
    files.update({name: os.path.join(out, f"{library}.v") for name, library in libraries.items()})
    writers = {path: open(path, "w", encoding="utf-8")
               for path in set(files.values()) | {os.path.join(out, "parts_netlist.v")}}
    with open(netlist.path, encoding="utf-8") as reader:
        copying = False
        for line in reader:
            if line.startswith("module "):
                name = gls_prep.module_name(line).lstrip("\\")
                copying = name in selected
                if copying:
                    writer = writers[files[name]]
                if copying and name == GLUE:
                    line = "module tmk_top_netlist" + line[len("module tmk_top"):]
                elif copying and name in libraries:
                    line = f"module {libraries[name]} " + line[len("module ") + len(escaped(name)):].lstrip()
            if not copying:
                continue
            words = line.split(None, 1)
            if words and words[0].lstrip("\\") in libraries:
                line = line.replace(words[0], libraries[words[0].lstrip("\\")], 1)
            macro = gls_prep.MACRO_PATTERN.match(line)
            if macro:
                macros.add((macro.group(1), int(macro.group(2)), int(macro.group(3))))
            writer.write(line)
            if line.startswith("endmodule"):
                copying = False
    for writer in writers.values():
        writer.close()

    if GLUE in selected:
        replaced.add(os.path.join("rtl", "tmk_top.sv"))
        gls_prep.write_shim(os.path.join(out, "tmk_top.v"), gls_prep.group_ports(netlist.ports[GLUE]))
    gls_prep.write_macros(os.path.join(out, "fakeram.v"), macros)
    with open(os.path.join(out, "shims.sv"), "w", encoding="utf-8") as writer:
        writer.write("\n".join(shim_lines) + "\n")
    with open(os.path.join(out, "rtl_copies.sv"), "w", encoding="utf-8") as writer:
        writer.write("// Generated by dv/gls/gls_parts.py: RTL modules renamed behind their shims\n")
        writer.writelines(rtl_copies)

    with open(os.path.join("rtl", "tmk.f"), encoding="utf-8") as reader:
        rtl_files = [line.split("//")[0].strip() for line in reader]
    sources = [path for path in rtl_files if path and path not in replaced]
    sources += [os.path.join(out, name) for name in ("rtl_copies.sv", "shims.sv", "parts_netlist.v", "fakeram.v")]
    if GLUE in selected:
        sources.append(os.path.join(out, "tmk_top.v"))
    for library in libraries.values():
        directory = os.path.join(out, library)
        sources.append(os.path.join(directory, f"{library}.sv"))
        sources.append(os.path.abspath(os.path.join(directory, f"lib{library}.a")))
    with open(os.path.join(out, "libraries.txt"), "w", encoding="utf-8") as writer:
        writer.writelines(f"{library}\n" for library in libraries.values())
    with open(os.path.join(out, "sources.f"), "w", encoding="utf-8") as writer:
        writer.writelines(path + "\n" for path in sources)
    with open(os.path.join(out, "expected.txt"), "w", encoding="utf-8") as writer:
        writer.writelines(f"{kind} {path}\n" for kind, path in expected)
    cells = sum(netlist.cells[name] for name in selected)
    with open(os.path.join(out, "group.txt"), "w", encoding="utf-8") as writer:
        writer.write(f"{cells} {' '.join(group)}\n")
    return cells


def check(out, log):
    """Every shim reported the instance path it sits at in the test log, and each
    path got the netlist or RTL that the group asked for, exactly once."""
    with open(os.path.join(out, "expected.txt"), encoding="utf-8") as reader:
        expected = [line.split() for line in reader if line.strip()]
    with open(log, encoding="utf-8", errors="replace") as reader:
        seen = [line.split()[1:3] for line in reader if line.startswith("gls-parts: ")]
    # Escaped netlist instance names may come out with their backslash, and a
    # path below a netlist part runs through its shim and instance
    seen = [[entry[0], re.sub(r"\.(gen_gls_netlist_\d+\.)?u_netlist\.", ".", entry[1].replace("\\", ""))]
            for entry in seen if len(entry) == 2]
    problems = []
    for kind, path in expected:
        pattern = r".*\.u_top\." + re.escape(path)
        if kind == "netlist":
            pattern += r"\.gen_gls_netlist_\d+"
        hits = [entry for entry in seen if entry[0] == kind and re.fullmatch(pattern, entry[1])]
        if len(hits) != 1:
            problems.append(f"{kind} {path}: {len(hits)} reports")
    for kind in ("netlist", "rtl"):
        reported = sum(1 for entry in seen if entry[0] == kind)
        wanted = sum(1 for entry in expected if entry[0] == kind)
        if reported != wanted:
            problems.append(f"{reported} {kind} reports, {wanted} expected")
    if problems:
        for problem in problems:
            print(f"gls-parts: FAIL placement {problem}")
        sys.exit(1)
    print(f"gls-parts: placement of {len(expected)} shimmed instances confirmed")


def tree_rss(root):
    """Resident memory in bytes of a process and all its descendants."""
    parents = {}
    for entry in os.listdir("/proc"):
        if not entry.isdigit():
            continue
        try:
            with open(f"/proc/{entry}/stat", encoding="utf-8") as reader:
                fields = reader.read().rsplit(")", 1)[1].split()
            parents[int(entry)] = int(fields[1])
        except (OSError, IndexError, ValueError):
            continue
    members = {root}
    grown = True
    while grown:
        grown = False
        for pid, parent in parents.items():
            if parent in members and pid not in members:
                members.add(pid)
                grown = True
    total = 0
    page = os.sysconf("SC_PAGE_SIZE")
    for pid in members:
        try:
            with open(f"/proc/{pid}/statm", encoding="utf-8") as reader:
                total += int(reader.read().split()[1]) * page
        except (OSError, IndexError, ValueError):
            continue
    return total


def run_measured(usage, limit, command):
    """Runs a command, samples the memory of its whole process tree (parallel
    compiles add up, which /usr/bin/time does not show), and stops it past limit."""
    start = time.monotonic()
    process = subprocess.Popen(command, start_new_session=True)
    peak = 0
    stopped = False
    while True:
        pid, status, resources = os.wait4(process.pid, os.WNOHANG)
        if pid:
            break
        peak = max(peak, tree_rss(process.pid))
        if limit and peak > limit and not stopped:
            os.killpg(process.pid, signal.SIGKILL)
            stopped = True
        time.sleep(0.5)
    wall = time.monotonic() - start
    status = os.waitstatus_to_exitcode(status)
    cpu = resources.ru_utime + resources.ru_stime
    with open(usage, "w", encoding="utf-8") as writer:
        writer.write(f"{peak / 2**30:.2f} GB {wall:.0f} s wall {cpu:.0f} s cpu exit {status}"
                     f"{' stopped at the limit' if stopped else ''}\n")
    if stopped:
        print(f"gls-parts: FAIL {' '.join(command[:1])} stopped above {limit / 2**30:.2f} GB")
        return 1
    return 0 if status == 0 else 1


def main():
    if len(sys.argv) < 2:
        fail("usage: gls_parts.py plan <netlist> <cells> <groups file> | prep <netlist> <groups file> <index> <dir>"
             " | check <dir> <log> | run <usage file> <limit GB> -- <command>")
    command = sys.argv[1]
    if command == "plan" and len(sys.argv) == 5:
        netlist = Netlist(sys.argv[2])
        budget = int(sys.argv[3])
        groups = plan_groups(netlist, budget)
        with open(sys.argv[4], "w", encoding="utf-8") as writer:
            for group in groups:
                writer.write(" ".join(group) + "\n")
        total = sum(netlist.cells[name] * len(netlist.paths[name]) for name in netlist.order)
        print(f"gls-parts: {len(netlist.order)} parts, {total} cells, "
              f"{sum(netlist.cells.values())} distinct cells, {len(groups)} groups of at most {budget} cells")
        for name in netlist.order:
            if netlist.shared(name):
                print(f"gls-parts: {name} is shared by {len(netlist.paths[name])} instances")
        for number, group in enumerate(groups, 1):
            print(f"gls-parts: group {number}: {sum(netlist.cells[name] for name in group)} cells, "
                  f"{' '.join(group)}")
    elif command == "prep" and len(sys.argv) == 6:
        netlist = Netlist(sys.argv[2])
        with open(sys.argv[3], encoding="utf-8") as reader:
            groups = [line.split() for line in reader if line.strip()]
        index = int(sys.argv[4])
        if not 1 <= index <= len(groups):
            fail(f"group {index} not in 1 to {len(groups)}")
        cells = prepare(netlist, groups[index - 1], sys.argv[5])
        print(f"gls-parts: group {index} prepared, {cells} cells, {' '.join(groups[index - 1])}")
    elif command == "check" and len(sys.argv) == 4:
        check(sys.argv[2], sys.argv[3])
    elif command == "run" and len(sys.argv) > 5 and sys.argv[4] == "--":
        sys.exit(run_measured(sys.argv[2], float(sys.argv[3]) * 2**30, sys.argv[5:]))
    else:
        fail(f"bad arguments {' '.join(sys.argv[1:])}")


if __name__ == "__main__":
    main()
