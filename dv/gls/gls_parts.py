#!/usr/bin/env python3
"""Harness sources with some parts of the linked netlist in place of their RTL.

The linked netlist of make synth holds one module per part (the glue of
tmk_top, each unit and each aggregation lane), named after the RTL module and
its instance path, for example \\tmk_vagg_lane$tmk_top.u_vagg.gen_lane[3].u_lane.
A part whose parent stays in RTL gets a shim with the header of its RTL module,
which picks the netlist module for that instance and the renamed RTL for the
others. A part left in RTL under a parent taken from the netlist gets a module
with the netlist name and ports around its RTL.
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

# How an instance of a module with several instances is told apart by its
# parameters, and the parameters it gets from its RTL parent. They copy the
# instantiations in tmk_top, tmk_vagg and tmk_hagg. A rule that matches several
# instances (shared) is used only when their netlist modules are twins.
INSTANCE_RULES = (
    (r"u_tcache_left", "Right == 1'b0", ".Right(1'b0), .FifoDepth(TmkDefaultCfg.LeftFifoDepth)", False),
    (r"u_tcache_right", "Right == 1'b1", ".Right(1'b1), .FifoDepth(TmkDefaultCfg.RightFifoDepth)", False),
    (r"u_vagg\.gen_lane\[(\d+)\]\.u_lane", "Lane == {0}", ".Lane({0}), .Stages(4)", False),
    (r"u_hagg\.gen_lane\[(\d+)\]\.u_lane", "Groups != 1", ".Stages(5)", True),
    (r"u_hagg\.u_weight_lane", "Groups == 1", ".Stages(5), .Groups(1)", False),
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
    """Condition, parameters and sharing of an instance path, from INSTANCE_RULES."""
    for pattern, condition, parameters, shared in INSTANCE_RULES:
        match = re.fullmatch(pattern, path)
        if match:
            return condition.format(*match.groups()), parameters.format(*match.groups()), shared
    return None


class Netlist:
    """Part modules of the linked netlist: cells, ports, children and twins."""

    def __init__(self, path):
        self.path = path
        self.order = []
        self.cells = {}
        self.ports = {}
        self.header = {}
        self.children = {}
        self.twins = gls_prep.module_twins(path)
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
                        self.children[name].append(child.group(1).lstrip("\\"))
                if line.startswith("endmodule"):
                    name = None
        if GLUE not in self.cells:
            fail(f"{path}: no module {GLUE}")
        self.twins = {twin.lstrip("\\"): first.lstrip("\\") for twin, first in self.twins.items()}
        self.parent = {}
        for parent, children in self.children.items():
            for child in children:
                if child not in self.cells:
                    fail(f"{parent} instantiates {child}, which the netlist does not hold")
                if child in self.parent:
                    fail(f"{child} is instantiated twice")
                self.parent[child] = parent
        for name in self.order:
            if name != GLUE and name not in self.parent:
                fail(f"{name} is instantiated nowhere")

    def distinct(self):
        """Parts that are not the twin of an earlier part, in netlist order."""
        return [name for name in self.order if name not in self.twins]

    def twins_of(self, name):
        return [twin for twin, first in self.twins.items() if first == name]


def plan_groups(netlist, budget):
    """Groups of distinct parts with at most budget cells each, first fit by
    size. A part with twins goes with its parent, where it runs at one instance."""
    bundles = []
    bundled = set()
    for name in netlist.distinct():
        parent = netlist.parent.get(name)
        if netlist.twins_of(name) and parent in netlist.cells and parent not in netlist.twins:
            bundles.append([parent, name])
            bundled.update((parent, name))
    bundles += [[name] for name in netlist.distinct() if name not in bundled]
    bundles.sort(key=lambda bundle: -sum(netlist.cells[name] for name in bundle))
    groups = []
    totals = []
    for bundle in bundles:
        size = sum(netlist.cells[name] for name in bundle)
        if size > budget:
            print(f"gls-parts: {' '.join(bundle)} has {size} cells, above the budget of {budget}")
        for index, total in enumerate(totals):
            if total + size <= budget:
                groups[index] += bundle
                totals[index] += size
                break
        else:
            groups.append(list(bundle))
            totals.append(size)
    return groups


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
        if name not in netlist.cells or name in netlist.twins:
            fail(f"{name} is not a distinct part of {netlist.path}")
    # Under a netlist parent a part that stands for its twins runs at its own
    # instance, and its twins stay in RTL. Under an RTL parent the shim cannot
    # tell the twins apart, so all of them take the netlist.
    selected = set(group)
    for name in group:
        if netlist.parent.get(name) not in group:
            selected.update(netlist.twins_of(name))

    # Every selected part and its parent: under an RTL parent it needs a forward
    # shim, under a netlist parent it is used by name. Unselected children of a
    # selected parent need a reverse shim.
    forward = {}
    reverse = []
    for name in netlist.order:
        if name == GLUE:
            continue
        parent = netlist.parent[name]
        module, path = split_name(name)
        if name in selected and parent not in selected:
            forward.setdefault(module, []).append(name)
        elif name not in selected and parent in selected:
            reverse.append(name)

    sources = []
    expected = []
    replaced = set()
    shim_lines = ["// Generated by dv/gls/gls_parts.py: netlist parts in RTL context and RTL parts in netlist context"]
    rtl_copies = []
    for module, names in sorted(forward.items()):
        path, lines, header, parameters, rtl_ports = rtl_header(module)
        replaced.add(path)
        copy = [re.sub(rf"^module\s+{module}\b", f"module {module}_gls_rtl", line) for line in lines]
        rtl_copies.extend(copy)
        instances = [name for name in netlist.order if name != GLUE and split_name(name)[0] == module]
        shim_lines.extend(line.rstrip("\n") for line in header)
        branches = []
        for index, name in enumerate(names):
            _, path_below = split_name(name)
            widths = netlist_widths(netlist.ports[name])
            used = netlist.twins.get(name, name)
            if len(instances) > 1:
                rule = instance_rule(path_below)
                if rule is None:
                    fail(f"{name}: {module} has {len(instances)} instances and no rule tells them apart")
                condition, _, shared = rule
                if shared:
                    peers = [other for other in instances if instance_rule(split_name(other)[1]) == rule]
                    roots = {netlist.twins.get(other, other) for other in peers}
                    if len(roots) != 1:
                        fail(f"{name}: the instances under '{condition}' are not twins, so one cannot stand for all")
            else:
                condition = "1"
            if condition in [c for c, _ in branches]:
                continue
            label = f"gen_gls_netlist_{index}"
            body = [f"    {escaped(used)} u_netlist ("]
            body.append("        " + ",\n        ".join(port_connections(rtl_ports, widths, name)))
            body.append("    );")
            body.append(f"    initial $display(\"gls-parts: netlist %m {used}\");")
            body.extend("  " + line for line in width_checks(widths, name, f"n{index}"))
            branches.append((condition, [f"if ({condition}) begin : {label}"] + body))
        for number, (_, body) in enumerate(branches):
            shim_lines.append(("  " if number == 0 else "  end else ") + body[0])
            shim_lines.extend(body[1:])
        passing = ", ".join(f".{name}({name})" for name in parameters)
        rtl_instance = [f"    {module}_gls_rtl #({passing}) u_rtl (.*);" if passing
                        else f"    {module}_gls_rtl u_rtl (.*);"]
        if branches and branches[0][0] != "1":
            shim_lines.append("  end else begin : gen_gls_rtl")
            shim_lines.extend(rtl_instance)
        shim_lines.append("  end")
        shim_lines.append("endmodule")
        shim_lines.append("")
        expected.extend(("netlist", split_name(name)[1]) for name in names)

    for name in reverse:
        module, path_below = split_name(name)
        _, _, _, _, rtl_ports = rtl_header(module)
        widths = netlist_widths(netlist.ports[name])
        rule = instance_rule(path_below)
        parameters = rule[1] if rule else ""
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
        expected.append(("rtl", path_below))

    # The netlist modules of the selected parts, twins named after their first
    netlist_path = os.path.join(out, "parts_netlist.v")
    macros = set()
    keep = {name for name in selected if name not in netlist.twins}
    with open(netlist.path, encoding="utf-8") as reader, open(netlist_path, "w", encoding="utf-8") as writer:
        copying = False
        for line in reader:
            if line.startswith("module "):
                name = gls_prep.module_name(line).lstrip("\\")
                copying = name in keep
                if copying and name == GLUE:
                    line = "module tmk_top_netlist" + line[len("module tmk_top"):]
                if copying and netlist.twins_of(name):
                    # A part that stands for its twins is kept out of
                    # inlining, so that the C++ holds its logic once. Verilator
                    # still schedules every instance, so its memory grows with
                    # the instances all the same.
                    gls_prep.copy_header(line, reader, writer)
                    writer.write("/*verilator no_inline_module*/\n")
                    continue
            if not copying:
                continue
            words = line.split(None, 1)
            # A twin left in RTL keeps its own name for its reverse shim
            if words and words[0].lstrip("\\") in netlist.twins and words[0].lstrip("\\") in selected:
                line = line.replace(words[0], escaped(netlist.twins[words[0].lstrip("\\")]).rstrip(), 1)
            macro = gls_prep.MACRO_PATTERN.match(line)
            if macro:
                macros.add((macro.group(1), int(macro.group(2)), int(macro.group(3))))
            writer.write(line)
            if line.startswith("endmodule"):
                copying = False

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
    with open(os.path.join(out, "sources.f"), "w", encoding="utf-8") as writer:
        writer.writelines(path + "\n" for path in sources)
    with open(os.path.join(out, "expected.txt"), "w", encoding="utf-8") as writer:
        writer.writelines(f"{kind} {path}\n" for kind, path in expected)
    cells = sum(netlist.cells[name] for name in keep)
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
        distinct = netlist.distinct()
        with open(sys.argv[4], "w", encoding="utf-8") as writer:
            for group in groups:
                writer.write(" ".join(group) + "\n")
        total = sum(netlist.cells.values())
        print(f"gls-parts: {len(netlist.order)} parts, {len(distinct)} distinct, {total} cells, "
              f"{sum(netlist.cells[name] for name in distinct)} distinct cells, {len(groups)} groups "
              f"of at most {budget} cells")
        for first in distinct:
            twins = netlist.twins_of(first)
            if twins:
                print(f"gls-parts: {first} stands for {len(twins)} twins")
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
