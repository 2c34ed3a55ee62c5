#!/usr/bin/env python3
"""Area and setup slack per unit from the Yosys and OpenSTA reports of make synth."""
import re
import sys


def fail(message):
    print(f"synth: FAIL {message}")
    sys.exit(1)


def read_area(path):
    """Cell count and area of every module instance, submodules included."""
    with open(path, encoding="utf-8", errors="replace") as handle:
        text = handle.read()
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


def read_timing(path):
    with open(path, encoding="utf-8", errors="replace") as handle:
        lines = handle.read().splitlines()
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

    # Start, end and slack of every reported path
    paths = {}
    current = None
    for line in lines[index:]:
        header = re.match(r"== path (\S+) (\d+)$", line)
        if header:
            current = {"unit": header.group(1), "start": None, "end": None, "slack": None}
            paths.setdefault(current["unit"], []).append(current)
        elif current is not None:
            point = re.match(r"(Startpoint|Endpoint): (\S+)", line)
            slack = re.match(r"\s*(-?[0-9.]+)\s+slack \((VIOLATED|MET)\)", line)
            if point:
                current["start" if point.group(1) == "Startpoint" else "end"] = point.group(2)
            elif slack:
                current["slack"] = float(slack.group(1))
    for unit, entries in paths.items():
        for entry in entries:
            if None in (entry["start"], entry["end"], entry["slack"]):
                fail(f"{path}: unparsed path report of {unit}")
    for unit in summary:
        if unit not in paths:
            fail(f"{path}: no path report for {unit}")
    return summary, paths


def main():
    if len(sys.argv) != 4:
        fail("usage: synth_report.py TOP AREA_REPORT TIMING_REPORT")
    top, area_path, timing_path = sys.argv[1:]
    area = read_area(area_path)
    summary, paths = read_timing(timing_path)

    # Area of each instance below the top, named as in the netlist
    instances = {}
    for module, figures in area.items():
        if module == top:
            instances[top] = figures
        elif "$" in module:
            path = module.split("$", 1)[1].split(".", 1)
            if len(path) == 2 and path[0] == top and "." not in path[1].replace("].", "]"):
                instances[path[1]] = figures
    if top not in instances:
        fail(f"{area_path}: no figures for {top}")

    for name in instances:
        if name not in summary:
            fail(f"{timing_path}: no timed endpoint in {name}")

    print(f"{'instance':34} {'cells':>9} {'area um2':>11} {'wns ps':>9} {'failing':>8} {'tns ps':>11}"
          f" {'flop wns':>9}")
    failing_units = 0
    for name in sorted(set(instances) | set(summary)):
        cells, size = instances.get(name, (0, 0.0))
        worst, failing, total, _, internal = summary[name]
        failing_units += failing > 0
        print(f"{name:34} {cells:9d} {size:11.1f} {worst:9.1f} {failing:8d} {total:11.1f} {internal:9.1f}")
    print()
    for name in sorted(paths):
        for entry in paths[name]:
            print(f"{name}: {entry['slack']:.1f} ps  {entry['start']} -> {entry['end']}")

    if failing_units:
        fail(f"{top} timing: {failing_units} instances with negative setup slack at 2,500 ps")
    print(f"synth: PASS {top}")


if __name__ == "__main__":
    main()
