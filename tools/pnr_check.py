#!/usr/bin/env python3
"""Check one finished layout run of make pnr and print its figures."""
import pathlib
import re
import sys

FIGURES = {"design": str, "std_cells": int, "macros": int, "cell_area_um2": float, "core_area_um2": float,
           "utilization_pct": float}
FIGURES.update({f"{check}_{kind}_{corner}_ps": float
                for corner in ("WC", "BC") for check in ("setup", "hold") for kind in ("wns", "tns")})
FIGURES["unrouted_nets"] = int

# Lines of the detailed router's violation report
DRC_LINES = [
    ("type", re.compile(r"violation type: \S.*")),
    ("srcs", re.compile(r"\s+srcs:.*")),
    ("comment", re.compile(r"\s+comment:.*")),
    ("bbox", re.compile(r"\s+bbox = \( -?[\d.]+, -?[\d.]+ \) - \( -?[\d.]+, -?[\d.]+ \) on Layer \S+")),
]


def one_file(run, pattern, failures):
    found = sorted(run.glob(pattern))
    if len(found) != 1:
        failures.append(f"expected one {pattern}, found {len(found)}")
        return None
    return found[0]


def read_figures(path, failures):
    figures = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        match = re.fullmatch(r"(\w+) (\S+)", line)
        if not match or match.group(1) not in FIGURES:
            failures.append(f"unparsed line {path.name}:{number}: {line!r}")
            continue
        name, value = match.groups()
        if name in figures:
            failures.append(f"repeated figure {path.name}:{number}: {name}")
            continue
        try:
            figures[name] = FIGURES[name](value)
        except ValueError:
            failures.append(f"unparsed value {path.name}:{number}: {line!r}")
    for name in FIGURES:
        if name not in figures:
            failures.append(f"section missing: {name} in {path.name}")
    return figures


def count_drc(path, failures):
    counts = {kind: 0 for kind, _ in DRC_LINES}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip():
            continue
        for kind, pattern in DRC_LINES:
            if pattern.fullmatch(line):
                counts[kind] += 1
                break
        else:
            failures.append(f"unparsed line {path.name}:{number}: {line!r}")
    if counts["type"] != counts["bbox"]:
        failures.append(f"{path.name}: {counts['type']} violations but {counts['bbox']} boxes")
    return counts["type"]


def main():
    if len(sys.argv) != 2:
        print("usage: pnr_check.py <flow run directory>")
        return 1
    run = pathlib.Path(sys.argv[1])
    failures = []

    final = one_file(run, "results/asap7/*/base/6_final.odb", failures)
    report = one_file(run, "reports/asap7/*/base/tmk_pnr.rpt", failures)
    drc_report = one_file(run, "reports/asap7/*/base/5_route_drc.rpt", failures)
    figures = read_figures(report, failures) if report else {}
    drc = count_drc(drc_report, failures) if drc_report else None

    if figures.get("unrouted_nets", 0) > 0:
        failures.append(f"unrouted nets: {figures['unrouted_nets']}")
    if drc:
        failures.append(f"router DRC violations: {drc}")
    for name, value in figures.items():
        if name.endswith("_wns_WC_ps") or name.endswith("_wns_BC_ps"):
            if value < 0:
                failures.append(f"negative slack: {name} {value}")
            elif value > 1e6:
                failures.append(f"no path timed: {name} {value}")

    if len(figures) == len(FIGURES) and drc is not None:
        print(f"pnr: {figures['design']} cells {figures['std_cells']} macros {figures['macros']}"
              f" area {figures['cell_area_um2']:.1f} um2 utilization {figures['utilization_pct']:.1f}%"
              f" setup WNS WC {figures['setup_wns_WC_ps']:.1f} ps"
              f" hold WNS BC {figures['hold_wns_BC_ps']:.1f} ps"
              f" (setup BC {figures['setup_wns_BC_ps']:.1f}, hold WC {figures['hold_wns_WC_ps']:.1f})"
              f" DRC {drc} unrouted {figures['unrouted_nets']}")
    for failure in failures:
        print(f"pnr: FAIL {failure}")
    print(f"pnr: {'FAIL' if failures else 'PASS'} {run}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
