#!/usr/bin/env python3
"""Area, setup slack and unit-crossing paths from the reports of make synth."""
import glob
import os
import re
import sys


def fail(message):
    print(f"synth: FAIL {message}")
    sys.exit(1)


def read_text(path):
    if not os.path.exists(path):
        fail(f"{path}: report missing")
    with open(path, encoding="utf-8", errors="replace") as handle:
        return handle.read()


def read_hierarchy(path):
    """Cell count and area of every module instance of a one-run synthesis, submodules included."""
    text = read_text(path)
    if "=== design hierarchy ===" not in text:
        # A design without submodules has one module section
        counts = re.findall(r"^\s+(\d+)\s+\S+ cells$", text, re.MULTILINE)
        areas = re.findall(r"^\s+Chip area for module '\\(\S+)': ([0-9.]+)$", text, re.MULTILINE)
        if len(counts) != 1 or len(areas) != 1:
            fail(f"{path}: design hierarchy section missing")
        return {areas[0][0]: (int(counts[0]), float(areas[0][1]))}
    block = text.split("=== design hierarchy ===", 1)[1].lstrip("\n").split("\n\n", 1)[0]
    area = {}
    for line in block.splitlines():
        fields = line.split()
        if fields[0] in ("|", "+----------Count"):
            continue
        if len(fields) != 3:
            fail(f"{path}: unparsed hierarchy line: {line.strip()}")
        try:
            area[fields[2]] = (int(fields[0]), float(fields[1]))
        except ValueError:
            fail(f"{path}: unparsed hierarchy line: {line.strip()}")
    if not area:
        fail(f"{path}: empty design hierarchy")
    return area


def read_part(path):
    """Own cell count and area of the one module that a part run mapped, and the
    instance count of each part below it."""
    text = read_text(path).split("Printing statistics.", 1)[-1]
    sections = re.findall(r"^=== (\S+) ===$(.*?)^\s+Chip area for module '\\(\S+)': ([0-9.]+)$",
                          text, re.MULTILINE | re.DOTALL)
    if len(sections) != 1 or sections[0][0] != sections[0][2]:
        fail(f"{path}: expected one module section")
    module, body, _, size = sections[0]
    cells = None
    below = 0
    children = {}
    for line in body.splitlines():
        count = re.match(r"^\s+(\d+)\s+\S+ cells$", line)
        blackbox = re.match(r"^\s+(\d+)\s+-\s+(\S+)$", line)
        if count:
            cells = int(count.group(1))
        elif blackbox and cells is not None:
            below += int(blackbox.group(1))
            child = blackbox.group(2).lstrip("\\")
            children[child] = children.get(child, 0) + int(blackbox.group(1))
    if cells is None:
        fail(f"{path}: cell count missing")
    return module, cells - below, float(size), children


def instance_of(module, top):
    """Instance below the top that a module of a split run belongs to."""
    if module == top:
        return top
    if "$" not in module:
        fail(f"unexpected module {module}")
    path = module.split("$", 1)[1]
    if not path.startswith(top + "."):
        fail(f"module {module} is not below {top}")
    return path[len(top) + 1:].split(".", 1)[0]


def read_area(top, directory):
    parts = sorted(glob.glob(os.path.join(directory, "part", "*", "area.rpt")))
    if not os.path.exists(os.path.join(directory, "parts.txt")):
        # One run: figures of the instances right below the top
        area = read_hierarchy(os.path.join(directory, "area.rpt"))
        instances = {}
        for module, figures in area.items():
            if module == top:
                instances[top] = figures
            elif "$" in module:
                path = module.split("$", 1)[1].split(".", 1)
                if len(path) == 2 and path[0] == top and "." not in path[1].replace("].", "]"):
                    instances[path[1]] = figures
        if top not in instances:
            fail(f"{directory}/area.rpt: no figures for {top}")
        return instances, None, None

    with open(os.path.join(directory, "parts.txt"), encoding="utf-8") as handle:
        names = [line.strip() for line in handle if line.strip()]
    if len(parts) != len(names):
        fail(f"{directory}: {len(parts)} part reports for {len(names)} parts")
    own = {}
    children = {}
    for path in parts:
        module, cells, size, below = read_part(path)
        own[module] = (cells, size)
        children[module] = below
    missing = set(names) - set(own)
    if missing:
        fail(f"{directory}: no area report for {sorted(missing)[0]}")

    # Identical instances share one part, which counts once per instance. The
    # parts are listed above the parts they instantiate.
    count = {top: 1}
    for name in names:
        for child, number in children[name].items():
            count[child] = count.get(child, 0) + count.get(name, 0) * number
    instances = {}
    for module, (cells, size) in own.items():
        if not count.get(module):
            fail(f"{directory}: part {module} is not instantiated")
        name = instance_of(module, top)
        total = instances.get(name, (0, 0.0))
        instances[name] = (total[0] + cells * count[module], total[1] + size * count[module])
    # Glue: the own cells of a part that holds other parts
    glue = {instance_of(name, top): own[name] for name in names if set(children[name]) & set(own)}
    return instances, own, glue


def read_sections(path, first):
    """Sections of a report of syn/sta.tcl, from the first one named first to the
    end marker, each as its heading words and its lines."""
    text = read_text(path)
    # A module missing from the netlist would be timed as an empty black box
    if "black box" in text:
        fail(f"{path}: a module is missing from the netlist")
    lines = text.splitlines()
    if "== end" not in lines:
        fail(f"{path}: report incomplete (no end marker)")
    start = next((index for index, line in enumerate(lines) if line.startswith(f"== {first}")), None)
    if start is None:
        fail(f"{path}: {first} section missing")
    sections = []
    for line in lines[start:len(lines) - lines[::-1].index("== end") - 1]:
        if line.startswith("=="):
            sections.append((line.split(), []))
        else:
            sections[-1][1].append(line)
    return sections


def table(path, heading, lines):
    """Rows of a section that starts with a column header."""
    if not lines or not lines[0].startswith(("unit ", "slack_ps ")):
        fail(f"{path}: {' '.join(heading)} has no column header")
    return lines[1:]


def read_timing(path):
    sections = read_sections(path, "summary")
    kinds = [heading[1] for heading, _ in sections]
    if kinds[:2] != ["summary", "crossing"] or set(kinds[2:]) - {"path"}:
        fail(f"{path}: sections {' '.join(kinds)}, expected summary, crossing and path")
    summary = {}
    for line in table(path, *sections[0]):
        fields = line.split()
        if len(fields) != 6:
            fail(f"{path}: unparsed summary line: {line}")
        summary[fields[0]] = (float(fields[1]), int(fields[2]), float(fields[3]), int(fields[4]),
                              float(fields[5]))
    if not summary:
        fail(f"{path}: no endpoints timed")

    # Worst paths between two units, then the report of each unit's worst paths
    crossing = [parse_path(path, line) for line in table(path, *sections[1])]
    paths = {}
    for heading, lines in sections[2:]:
        if len(heading) < 4 or not heading[3].isdigit():
            fail(f"{path}: unparsed path heading: {' '.join(heading)}")
        text = "\n".join(lines)
        if not (re.search(r"^Startpoint: \S+", text, re.MULTILINE)
                and re.search(r"^Endpoint: \S+", text, re.MULTILINE)
                and re.search(r"^\s*-?[0-9.]+\s+slack \((VIOLATED|MET)\)", text, re.MULTILINE)):
            fail(f"{path}: unparsed path report of {heading[2]}")
        paths.setdefault(heading[2], []).append(parse_path(path, " ".join(heading[4:])))
    for unit in summary:
        if unit not in paths:
            fail(f"{path}: no path report for {unit}")
    return summary, crossing, paths


def parse_path(path, line):
    """One path line: slack, start unit, end unit, units passed, startpoint, endpoint."""
    fields = line.split()
    if len(fields) != 6:
        fail(f"{path}: unparsed path line: {line}")
    try:
        slack = float(fields[0])
    except ValueError:
        fail(f"{path}: unparsed path line: {line}")
    passed = [] if fields[3] == "-" else fields[3].split(",")
    return {"slack": slack, "start_unit": fields[1], "end_unit": fields[2], "passed": passed,
            "startpoint": fields[4], "endpoint": fields[5]}


def read_ports(path):
    """Combinational paths from the inputs to the outputs of each unit, and chains of them."""
    sections = read_sections(path, "ports")
    if [heading[1] for heading, _ in sections] != ["ports", "chains"]:
        fail(f"{path}: expected a ports and a chains section")
    pairs = []
    for line in table(path, *sections[0]):
        fields = line.split()
        if len(fields) != 5:
            fail(f"{path}: unparsed port line: {line}")
        pairs.append((fields[0], fields[1], fields[2], int(fields[3]), float(fields[4])))
    return pairs, [parse_path(path, line) for line in table(path, *sections[1])]


def run_figures(directory):
    """Wall clock of the whole run and peak memory of each program."""
    figures = [f"wall clock {read_text(os.path.join(directory, 'wall.txt')).split()[-2]} s"]
    names = os.path.join(directory, "parts.txt")
    if os.path.exists(names):
        # Every part of a split run is mapped and buffered on its own
        count = len([line for line in read_text(names).splitlines() if line.strip()])
        runs = [(label, [os.path.join(directory, "part", str(part), name) for part in range(1, count + 1)])
                for label, name in (("yosys", "yosys.time"), ("openroad buffer", "buffer.time"))]
    else:
        runs = [("yosys", [os.path.join(directory, "yosys.time")])]
    runs += [("timing", [os.path.join(directory, "sta.time")]),
             ("ports", [os.path.join(directory, "ports.time")])]
    for label, files in runs:
        peaks = []
        for name in files:
            peak = re.search(r"Maximum resident set size \(kbytes\): (\d+)", read_text(name))
            if not peak:
                fail(f"{name}: no peak memory")
            peaks.append(int(peak.group(1)))
        runs = f"{len(files)} runs, " if len(files) > 1 else ""
        figures.append(f"{label} {runs}peak {max(peaks) / 1e6:.1f} GB")
    return ", ".join(figures)


def main():
    if len(sys.argv) != 3:
        fail("usage: synth_report.py TOP SYNTH_DIR")
    top, directory = sys.argv[1:]
    instances, own, glue = read_area(top, directory)
    summary, crossing, paths = read_timing(os.path.join(directory, "timing.rpt"))
    pairs, chains = read_ports(os.path.join(directory, "ports.rpt"))

    for name in instances:
        if name not in summary and instances[name][0] > 0:
            fail(f"{directory}/timing.rpt: no timed endpoint in {name}")

    print(f"{'instance':34} {'cells':>9} {'area um2':>11} {'wns ps':>9} {'failing':>8} {'tns ps':>11}"
          f" {'flop wns':>9}")
    failing_units = 0
    for name in sorted(set(instances) | set(summary)):
        cells, size = instances.get(name, (0, 0.0))
        worst, failing, total, _, internal = summary.get(name, (float("nan"), 0, 0.0, 0, float("nan")))
        failing_units += failing > 0
        print(f"{name:34} {cells:9d} {size:11.1f} {worst:9.1f} {failing:8d} {total:11.1f} {internal:9.1f}")
    failing_endpoints = sum(figures[1] for figures in summary.values())
    total_cells = sum(figures[0] for figures in instances.values())
    total_area = sum(figures[1] for figures in instances.values())
    print(f"{'total':34} {total_cells:9d} {total_area:11.1f} {'':9} {failing_endpoints:8d}")
    if own is not None:
        print(f"{'distinct (each part once)':34} {sum(cells for cells, _ in own.values()):9d}"
              f" {sum(size for _, size in own.values()):11.1f}")
        for name, (cells, size) in sorted(glue.items()):
            print(f"{name + ' outside its parts':34} {cells:9d} {size:11.1f}")

    print("\nWorst paths (start unit -> end unit)")
    for name in sorted(paths):
        for entry in paths[name]:
            through = f" through {','.join(entry['passed'])}" if entry["passed"] else ""
            print(f"{name}: {entry['slack']:.1f} ps  {entry['start_unit']} -> {entry['end_unit']}{through}"
                  f"  {entry['startpoint']} -> {entry['endpoint']}")

    print("\nWorst paths between units")
    if not crossing:
        print("none")
    for entry in crossing:
        through = f" through {','.join(entry['passed'])}" if entry["passed"] else ""
        print(f"{entry['slack']:.1f} ps  {entry['start_unit']} -> {entry['end_unit']}{through}"
              f"  {entry['startpoint']} -> {entry['endpoint']}")

    print("\nCombinational input to output paths per unit")
    if not pairs:
        print("none")
    for unit, source, sink, count, slack in pairs:
        print(f"{unit}: {source} -> {sink} ({count} endpoints)")

    print("\nCombinational paths through more than one unit")
    if not chains:
        print("none")
    for entry in chains:
        print(f"{entry['start_unit']} -> {','.join(entry['passed'])} -> {entry['end_unit']}"
              f"  {entry['startpoint']} -> {entry['endpoint']}")

    print(f"\nRun: {run_figures(directory)}")
    if failing_units:
        fail(f"{top} timing: {failing_units} instances with negative setup slack at 2,500 ps")
    if chains:
        fail(f"{top}: {len(chains)} combinational paths through more than one unit")
    print(f"synth: PASS {top}")


if __name__ == "__main__":
    main()
