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
        return instances, None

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
    return instances, own


def read_timing(path):
    lines = read_text(path).splitlines()
    if "== end" not in lines:
        fail(f"{path}: report incomplete (no end marker)")
    try:
        start = lines.index(next(line for line in lines if line.startswith("== summary")))
    except StopIteration:
        fail(f"{path}: summary section missing")
    summary = {}
    index = start + 2
    while index < len(lines) and not lines[index].startswith("=="):
        fields = lines[index].split()
        if len(fields) != 6:
            fail(f"{path}: unparsed summary line: {lines[index]}")
        summary[fields[0]] = (float(fields[1]), int(fields[2]), float(fields[3]), int(fields[4]),
                              float(fields[5]))
        index += 1
    if not summary:
        fail(f"{path}: no endpoints timed")

    # Worst paths between two units
    if index >= len(lines) or not lines[index].startswith("== crossing"):
        fail(f"{path}: crossing section missing")
    crossing = []
    index += 2
    while index < len(lines) and not lines[index].startswith("=="):
        crossing.append(parse_path(path, lines[index]))
        index += 1

    # Start, end and slack of every reported path
    paths = {}
    current = None
    for line in lines[index:]:
        header = re.match(r"== path (\S+) (\d+) (.*)$", line)
        if header:
            current = parse_path(path, header.group(3))
            current.update({"start": None, "end": None, "reported": None})
            paths.setdefault(header.group(1), []).append(current)
        elif current is not None:
            point = re.match(r"(Startpoint|Endpoint): (\S+)", line)
            slack = re.match(r"\s*(-?[0-9.]+)\s+slack \((VIOLATED|MET)\)", line)
            if point:
                current["start" if point.group(1) == "Startpoint" else "end"] = point.group(2)
            elif slack:
                current["reported"] = float(slack.group(1))
    for unit, entries in paths.items():
        for entry in entries:
            if None in (entry["start"], entry["end"], entry["reported"]):
                fail(f"{path}: unparsed path report of {unit}")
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
    lines = read_text(path).splitlines()
    if "== end" not in lines:
        fail(f"{path}: report incomplete (no end marker)")
    section = None
    pairs = []
    chains = []
    for line in lines:
        if line.startswith("== ports"):
            section = "ports"
        elif line.startswith("== chains"):
            section = "chains"
        elif line == "== end":
            section = None
        elif section == "ports" and not line.startswith("unit "):
            fields = line.split()
            if len(fields) != 5:
                fail(f"{path}: unparsed port line: {line}")
            pairs.append((fields[0], fields[1], fields[2], int(fields[3]), float(fields[4])))
        elif section == "chains" and not line.startswith("slack_ps "):
            chains.append(parse_path(path, line))
    if section is not None:
        fail(f"{path}: report incomplete")
    return pairs, chains


def run_figures(directory):
    """Wall clock of the whole run and peak memory of each program."""
    figures = []
    wall = read_text(os.path.join(directory, "wall.txt")).split()
    figures.append(f"wall clock {wall[-2]} s")
    yosys = sorted(glob.glob(os.path.join(directory, "part", "*", "yosys.time")))
    runs = [("yosys", yosys or [os.path.join(directory, "yosys.time")])]
    names = os.path.join(directory, "parts.txt")
    if os.path.exists(names):
        # Every part of a split run is buffered on its own before linking
        with open(names, encoding="utf-8") as handle:
            count = len([line for line in handle if line.strip()])
        buffer = [os.path.join(directory, "part", str(part), "buffer.time") for part in range(1, count + 1)]
        for part in range(1, count + 1):
            log = read_text(os.path.join(directory, "part", str(part), "buffer.log"))
            if "\nbuffer: done" not in log:
                fail(f"{directory}/part/{part}/buffer.log: buffering incomplete")
        runs.append(("openroad buffer", buffer))
    runs += [("timing", [os.path.join(directory, "sta.time")]),
             ("ports", [os.path.join(directory, "ports.time")])]
    for label, files in runs:
        peaks = []
        for name in files:
            text = read_text(name)
            peak = re.search(r"Maximum resident set size \(kbytes\): (\d+)", text)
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
    instances, own = read_area(top, directory)
    summary, crossing, paths = read_timing(os.path.join(directory, "timing.rpt"))
    pairs, chains = read_ports(os.path.join(directory, "ports.rpt"))
    # A module missing from the netlist would be timed as an empty black box
    for report in ("timing.rpt", "ports.rpt"):
        if "black box" in read_text(os.path.join(directory, report)):
            fail(f"{directory}/{report}: a module is missing from the netlist")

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
    reused_path = os.path.join(directory, "reused.txt")
    reused = read_text(reused_path).split() if os.path.exists(reused_path) else []
    if reused:
        print(f"Netlists kept from the previous run (SYNTH_ONLY): {len(reused)} parts, "
              f"{', '.join(reused)}")
    if failing_units:
        fail(f"{top} timing: {failing_units} instances with negative setup slack at 2,500 ps")
    if chains:
        fail(f"{top}: {len(chains)} combinational paths through more than one unit")
    print(f"synth: PASS {top}")


if __name__ == "__main__":
    main()
