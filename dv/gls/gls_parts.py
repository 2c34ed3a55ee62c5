#!/usr/bin/env python3
"""Verilator libraries of the linked netlist parts, and a memory guard for their builds.

The linked netlist of make synth holds one module per part (the glue of
tmk_top, each unit and each distinct aggregation lane), named after the RTL
module and its first instance path, for example
\\tmk_vagg_lane$tmk_top.u_vagg.gen_lane[0].u_lane, which tmk_vagg instantiates
sixteen times. Every part but the glue is written to a file of its own under a
plain library name, and its parent instantiates it by that name.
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


class Netlist:
    """Part modules of the linked netlist: cells, glue ports, children and instance paths."""

    def __init__(self, path):
        self.path = path
        self.order = []
        self.cells = {}
        self.children = {}
        self.glue_ports = []
        name = None
        with open(path, encoding="utf-8") as reader:
            for line in reader:
                if line.startswith("module "):
                    name = gls_prep.module_name(line).lstrip("\\")
                    if name in self.cells:
                        fail(f"{path}: module {name} defined twice")
                    self.order.append(name)
                    self.cells[name] = 0
                    self.children[name] = []
                    continue
                if name is None:
                    continue
                port = gls_prep.PORT_PATTERN.match(line)
                if port and name == GLUE:
                    self.glue_ports.append(port.groups())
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
        parents = {}
        for parent, children in self.children.items():
            for child, _ in children:
                if child not in self.cells:
                    fail(f"{parent} instantiates {child}, which the netlist does not hold")
                if parents.setdefault(child, parent) != parent:
                    fail(f"{child} is instantiated under {parents[child]} and {parent}")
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

    def distinct_children(self, name):
        return sorted({child for child, _ in self.children[name]})

    def build_order(self):
        """Every part below the glue, each after all of its children."""
        order = []

        def visit(name):
            for child in self.distinct_children(name):
                if child not in order:
                    visit(child)
            order.append(name)

        visit(GLUE)
        return order[:-1]


def library_names(netlist):
    """Library name of every part below the glue: its RTL module, with its
    instance name where synthesis made several modules of that RTL module."""
    modules = [split_name(name)[0] for name in netlist.order]
    names = {}
    for name in netlist.order:
        if name == GLUE:
            continue
        module, path = split_name(name)
        if modules.count(module) > 1:
            module += "_" + re.sub(r"\W+", "_", path.rsplit(".", 1)[-1]).strip("_")
        names[name] = module + "_netlist"
    if len(set(names.values())) != len(names):
        fail(f"library names are not unique: {' '.join(sorted(names.values()))}")
    return names


def prepare(netlist, out):
    """Writes the netlist of every part and of the glue into out, with the
    source list of each library and of the harness top."""
    os.makedirs(out, exist_ok=True)
    libraries = library_names(netlist)
    files = {name: os.path.join(out, f"{library}.v") for name, library in libraries.items()}
    files[GLUE] = os.path.join(out, "tmk_top_netlist.v")
    writers = {name: open(path, "w", encoding="utf-8") for name, path in files.items()}
    macros = set()
    with open(netlist.path, encoding="utf-8") as reader:
        writer = None
        for line in reader:
            if line.startswith("module "):
                name = gls_prep.module_name(line).lstrip("\\")
                writer = writers[name]
                if name == GLUE:
                    line = "module tmk_top_netlist" + line[len("module tmk_top"):]
                else:
                    line = f"module {libraries[name]} " + line[len("module ") + len(name) + 2:].lstrip()
            if writer is None:
                continue
            words = line.split(None, 1)
            if words and words[0].lstrip("\\") in libraries:
                line = line.replace(words[0], libraries[words[0].lstrip("\\")], 1)
            macro = gls_prep.MACRO_PATTERN.match(line)
            if macro:
                macros.add((macro.group(1), int(macro.group(2)), int(macro.group(3))))
            writer.write(line)
            if line.startswith("endmodule"):
                writer = None
    for writer in writers.values():
        writer.close()
    gls_prep.write_shim(os.path.join(out, "tmk_top.v"), gls_prep.group_ports(netlist.glue_ports))
    gls_prep.write_macros(os.path.join(out, "fakeram.v"), macros)

    # A parent reads the wrapper of each child library, which Verilator writes
    # next to the library. Static libraries link parents ahead of their children.
    def wrappers(name):
        return [os.path.join(out, libraries[child], f"{libraries[child]}.sv")
                for child in netlist.distinct_children(name)]

    order = netlist.build_order()
    with open(os.path.join(out, "libraries.txt"), "w", encoding="utf-8") as writer:
        writer.writelines(f"{libraries[name]}\n" for name in order)
    for name in order:
        with open(os.path.join(out, f"{libraries[name]}.f"), "w", encoding="utf-8") as writer:
            writer.writelines(path + "\n" for path in [files[name], os.path.join(out, "fakeram.v")] + wrappers(name))
    sources = [files[GLUE], os.path.join(out, "tmk_top.v"), os.path.join(out, "fakeram.v")] + wrappers(GLUE)
    sources += [os.path.abspath(os.path.join(out, libraries[name], f"lib{libraries[name]}.a"))
                for name in reversed(order)]
    with open(os.path.join(out, "sources.f"), "w", encoding="utf-8") as writer:
        writer.writelines(path + "\n" for path in sources)
    total = sum(netlist.cells[name] * len(netlist.paths[name]) for name in netlist.order)
    print(f"gls-parts: {netlist.path} prepared, {len(netlist.order)} parts, {total} cells, "
          f"{sum(netlist.cells.values())} distinct cells, {len(order)} libraries")
    for name in order:
        print(f"gls-parts: library {libraries[name]}, {netlist.cells[name]} cells, "
              f"{len(netlist.paths[name])} instances")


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
        fail("usage: gls_parts.py prep <netlist> <dir> | run <usage file> <limit GB> -- <command>")
    command = sys.argv[1]
    if command == "prep" and len(sys.argv) == 4:
        prepare(Netlist(sys.argv[2]), sys.argv[3])
    elif command == "run" and len(sys.argv) > 5 and sys.argv[4] == "--":
        sys.exit(run_measured(sys.argv[2], float(sys.argv[3]) * 2**30, sys.argv[5:]))
    else:
        fail(f"bad arguments {' '.join(sys.argv[1:])}")


if __name__ == "__main__":
    main()
