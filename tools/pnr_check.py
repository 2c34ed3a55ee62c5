#!/usr/bin/env python3
"""Check one finished OpenROAD flow run: routed, no router DRC, no setup or hold violation."""
import pathlib
import re
import sys


def main():
    run = pathlib.Path(sys.argv[1])
    failures = []
    finish = list(run.glob("reports/asap7/*/base/6_finish.rpt"))
    drc = list(run.glob("reports/asap7/*/base/5_route_drc.rpt"))
    final = list(run.glob("results/asap7/*/base/6_final.odb"))
    if not finish or not final:
        print(f"pnr: FAIL {run}: no finished design (6_finish.rpt or 6_final.odb missing)")
        return 1

    text = finish[0].read_text()
    figures = {}
    # The min path report is timed at the fast corner, the max at the slow one
    hold_section = text.split("report_checks -path_delay min", 1)[-1] if (
        "report_checks -path_delay min" in text) else ""
    for name, pattern, source in [
            ("setup violations", r"setup violation count (\d+)", text),
            ("hold violations", r"hold violation count (\d+)", text),
            ("worst setup slack", r"worst slack max (-?[\d.]+)", text),
            ("worst hold slack", r"(-?[\d.]+)\s+slack \((?:MET|VIOLATED)\)", hold_section)]:
        match = re.search(pattern, source)
        if not match:
            failures.append(f"section missing: {name}")
            continue
        figures[name] = float(match.group(1))
        print(f"pnr: {name} {match.group(1)}")
    for name in ("setup violations", "hold violations"):
        if figures.get(name, 0) > 0:
            failures.append(f"{name}: {figures[name]:.0f}")
    for name in ("worst setup slack", "worst hold slack"):
        if figures.get(name, 0) < 0:
            failures.append(f"{name}: {figures[name]}")

    # The router writes one block per remaining violation
    if drc:
        violations = len(re.findall(r"violation type", drc[0].read_text()))
        print(f"pnr: router DRC violations {violations}")
        if violations:
            failures.append(f"router DRC violations: {violations}")
    else:
        failures.append("section missing: 5_route_drc.rpt")

    for failure in failures:
        print(f"pnr: FAIL {failure}")
    print(f"pnr: {'FAIL' if failures else 'PASS'} {run}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
