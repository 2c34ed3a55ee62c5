#!/usr/bin/env python3
"""Per-unit line and branch coverage and the functional cover bins from a merged Verilator coverage file."""

import argparse
import glob
import os
import re
import sys
from collections import defaultdict

UNITS = ["tmk_regs", "tmk_rd", "tmk_mesh", "tmk_tcache", "tmk_remap", "tmk_lbuf", "tmk_cwgt", "tmk_vagg",
         "tmk_hagg", "tmk_sgm", "tmk_sel", "tmk_post"]
# Rows of the report: the units, then tmk_top and the package functions
REPORT_UNITS = UNITS + ["tmk_top", "tmk_pkg"]
# Parts of tmk_top that sit in modules of their own
TOP_PARTS = {"u_read_skid", "u_packet_skid"}
ARM_KINDS = {"if", "elsif", "else", "case"}
RUN_RESULT = re.compile(r"^(\S+)\s+(PASS|FAIL|KNOWN ISSUE|not run)")


def entries(path):
    """Numbered lines of a list file, without blank lines and comments."""
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if text and not text.startswith("#"):
                yield number, text


def parse_points(path):
    points = []
    with open(path, encoding="utf-8", errors="replace") as handle:
        for number, text in enumerate(handle, 1):
            if text.startswith("#") or not text.strip():
                continue
            match = re.match(r"^C '(.*)' (\d+)$", text.rstrip("\n"))
            if not match:
                sys.exit(f"coverage: FAIL, {path}:{number} does not parse")
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
            fields["count"] = int(match.group(2))
            points.append(fields)
    return points


def span_lines(span, line):
    """Source lines of a point from its S field, for example 92,100-101."""
    lines = set()
    for part in filter(None, span.split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines or {line}


def assertion_ranges(path):
    """Line ranges inside `ifndef SYNTHESIS blocks, which hold only assertions and their helpers."""
    ranges, start = [], None
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            if text.startswith("`ifndef SYNTHESIS"):
                start = number
            elif text.startswith("`endif") and start is not None:
                ranges.append((start, number))
                start = None
    return ranges


def read_exclusions(path):
    """Lines of the form file:first[-last] point-kind category: reason."""
    exclusions = []
    for number, text in entries(path):
        match = re.match(r"^(\S+):(\d+)(?:-(\d+))?\s+(all|block|if|elsif|else|case|cond_then|cond_else)\s+"
                         r"(unreachable|unmeasured):\s+(\S.{15,})$", text)
        if not match or not os.path.isfile(match.group(1)):
            sys.exit(f"coverage: FAIL, exclusion {path}:{number} needs an existing file:line range, a point kind, "
                     "a category and a reason")
        first = int(match.group(2))
        exclusions.append((match.group(1), first, int(match.group(3) or first), match.group(4), match.group(5)))
    return exclusions


def unit_of(hierarchy):
    """Unit of a point from its instance path, for example tb.tmk_tb.u_top.u_tcache_left.u_tag."""
    parts = hierarchy.split(".")
    # Verilator counts a package function once, under the package, whichever unit calls it
    if parts[-1] == "tmk_pkg":
        return "tmk_pkg"
    if "u_top" not in parts:
        return None
    below = parts[parts.index("u_top") + 1:]
    if not below or below[0] in TOP_PARTS:
        return "tmk_top"
    # Verilator joins the paths of like instances with a wildcard (u_tcache_*t)
    return "tmk_" + re.sub(r"_(left|right|\*.*)$", "", below[0][2:])


def check_cover_points(logs, run):
    """The test plan's cover points, read from each test's cover line and log."""
    totals, problems, most_reads = defaultdict(int), [], 0
    fields = {"ar_stalls": r"stalls AR (\d+)", "aw_stalls": r"AW (\d+) W", "w_stalls": r" W (\d+);",
              "interleaved": r"(\d+) interleaved", "reordered": r"(\d+) bursts completed ahead",
              "w_before_aw": r"(\d+) W beats ahead", "disparity_splits": r"(\d+) disparity and \d+ confidence bursts",
              "confidence_splits": r"(\d+) confidence bursts ending on a 4 KB",
              "errors": r"(\d+) error responses"}
    errors_by_test = {}
    for name in run:
        path = os.path.join(logs, name + ".log")
        text = open(path, encoding="utf-8", errors="replace").read() if os.path.isfile(path) else ""
        lines = [line for line in text.splitlines() if line.startswith("cover:")]
        if len(lines) != 1:
            problems.append(f"{name}: {len(lines)} cover lines in its log")
            continue
        for key, pattern in fields.items():
            match = re.search(pattern, lines[0])
            if not match:
                problems.append(f"{name}: cover line has no {key}")
                continue
            totals[key] += int(match.group(1))
        match = re.search(r"(\d+) reads outstanding at most", lines[0])
        most_reads = max(most_reads, int(match.group(1)) if match else 0)
        limit = re.findall(r"^read limit cover: (\d+) AR handshakes .* in which (\d+) R beats interleaved and (\d+) "
                           r"bursts completed ahead", text, re.MULTILINE)
        if len(limit) != 1:
            problems.append(f"{name}: {len(limit)} read limit cover lines in its log")
        else:
            for key, value in zip(("limit_reads", "limit_interleaved", "limit_reordered"), limit[0]):
                totals[key] += int(value)
        errors_by_test[name] = int(re.search(fields["errors"], lines[0]).group(1))
        if name == "reset_port_mid_frame":
            queued = [int(n) for n in re.findall(r"(?:reads outstanding|waiting for data|waiting for an AW|"
                                                 r"responses queued): (\d+)", text)]
            totals["reset_in_flight"] = sum(queued)
    checks = [
        ("AR, AW and W held by a low READY", min(totals["ar_stalls"], totals["aw_stalls"], totals["w_stalls"]) > 0),
        ("R beats of two bursts interleaved", totals["interleaved"] > 0),
        ("burst completing before an older one", totals["reordered"] > 0),
        (f"reads outstanding at once (most {most_reads} of 16)", most_reads >= 2),
        ("all 16 read IDs in flight, with an R beat interleaved and a burst completing ahead of an older one then",
         min(totals["limit_reads"], totals["limit_interleaved"], totals["limit_reordered"]) > 0),
        ("write burst ending on a 4 KB boundary inside a row, in each plane",
         min(totals["disparity_splits"], totals["confidence_splits"]) > 0),
        ("error response given in every err_* test",
         bool([n for n in run if n.startswith("err_")]) and
         all(errors_by_test.get(n, 0) > 0 for n in run if n.startswith("err_"))),
        ("STATUS PENDING, HOLD and ABORTING observed, OVERRUN set (checked in regs_* tests)",
         all(run.get(n) == "PASS" for n in ("regs_records_hold", "regs_overrun_pending", "regs_abort_cases"))),
        ("reset with reads or writes in flight", totals["reset_in_flight"] > 0),
    ]
    print(f"\ncover points of the test plan (W beats ahead of their AW, printed only: {totals['w_before_aw']})")
    for label, reached in checks:
        print(f"  {'reached' if reached else 'MISSED '}  {label}")
    for problem in problems:
        print(f"  MISSING  {problem}")
    return all(reached for _, reached in checks) and not problems


def check_cover_bins(points, expected_path):
    """Functional cover bins: every listed bin present and reached, and no bin that is not listed."""
    counts = defaultdict(int)
    for point in points:
        if point.get("t") == "covergroup":
            counts[point.get("h", "")] += point["count"]
    expected = []
    for number, text in entries(expected_path):
        if not re.fullmatch(r"\w+\.\w+\.\w+", text):
            sys.exit(f"coverage: FAIL, {expected_path}:{number} is not covergroup.coverpoint.bin")
        expected.append(text)
    ok = bool(counts)
    print(f"\nfunctional cover bins ({len(expected)} listed in {expected_path}, {len(counts)} in the data)")
    for name in expected:
        if name not in counts:
            print(f"  MISSING  {name} is not in the coverage data")
            ok = False
            continue
        print(f"  {'reached' if counts[name] else 'EMPTY  '}  {name:<50} {counts[name]:>8}")
        ok &= counts[name] > 0
    for name in sorted(set(counts) - set(expected)):
        print(f"  UNLISTED {name} is in the data but not in {expected_path}")
        ok = False
    return ok


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    for name in ("data", "exclude", "tests", "parts", "logs", "bins"):
        parser.add_argument("--" + name, required=True)
    parser.add_argument("--limit", type=float, required=True)
    args = parser.parse_args()

    for path in (args.data, args.exclude, args.tests, args.bins):
        if not os.path.isfile(path):
            print(f"coverage: FAIL, {path} is missing")
            return 1
    run = {}
    for text in open(args.tests, encoding="utf-8"):
        match = RUN_RESULT.match(text)
        if match:
            run[match.group(1)] = match.group(2)
    skipped = sorted(name for name, result in run.items() if result == "not run")
    run = {name: result for name, result in run.items() if result != "not run"}
    parts = glob.glob(os.path.join(args.parts, "*.dat"))
    written = {os.path.basename(path).split(".")[0] for path in parts}
    ok = bool(run) and set(run) <= written and not skipped
    print(f"tests run: {len(run)}, not run: {len(skipped)}, coverage files: {len(parts)}")
    for name in skipped:
        print(f"  NOT RUN  {name} (a feature it needs is not in the feature list)")
    for name in sorted(set(run) - written):
        print(f"  MISSING  no coverage file for {name}")

    # verilator_coverage merges past a line that does not parse, so each test's file is read as well
    for path in parts:
        parse_points(path)
    exclusions = read_exclusions(args.exclude)
    asserts = {}
    matched = defaultdict(int)
    reached = set()

    def excluded(path, line, comment=None):
        if path not in asserts:
            asserts[path] = assertion_ranges(path)
        if any(first <= line <= last for first, last in asserts[path]):
            return "assertion"
        for index, (file, first, last, kind, category) in enumerate(exclusions):
            if path == file and first <= line <= last and comment and kind in ("all", comment):
                matched[index] += 1
                return category
        return None

    # Points are merged over the instances of a unit, so a statement counts as
    # covered when any instance of its module reached it
    arms = defaultdict(int)
    lines = defaultdict(int)
    dropped = defaultdict(int)
    unknown = set()
    points = parse_points(args.data)
    for point in points:
        path, line, unit = point.get("f", ""), int(point.get("l", 0)), unit_of(point.get("h", ""))
        if not path.startswith("rtl/") or unit is None:
            continue
        if unit not in REPORT_UNITS:
            unknown.add(point.get("h", ""))
            continue
        kind, comment = point.get("page", "").split("/")[0], point.get("o", "")
        reason = excluded(path, line, comment)
        if reason:
            dropped[reason] += 1
            if reason != "assertion" and point["count"]:
                reached.add(f"{path}:{line} {comment}")
            continue
        if kind == "v_branch" or (kind == "v_line" and comment in ARM_KINDS):
            arms[(unit, path, line, point.get("n", ""), comment)] += point["count"]
        if kind == "v_line" and (comment == "block" or point.get("S")):
            for number in span_lines(point.get("S", ""), line):
                if not excluded(path, number):
                    lines[(unit, path, number)] = max(lines[(unit, path, number)], point["count"])

    print(f"\npoints excluded: {dropped['assertion']} in `ifndef SYNTHESIS assertion code, "
          f"{dropped['unreachable']} unreachable and {dropped['unmeasured']} without a counter in the model, "
          f"by {len(exclusions)} listed exclusions ({args.exclude})")
    print(f"\n{'unit':<12} {'lines':>15} {'%':>6} {'branches':>15} {'%':>6}  result (limit {args.limit:g}%)")
    totals = [0, 0, 0, 0]
    for unit in REPORT_UNITS:
        line_counts = [count for key, count in lines.items() if key[0] == unit]
        arm_counts = [count for key, count in arms.items() if key[0] == unit]
        if unit in ("tmk_top", "tmk_pkg") and not line_counts and not arm_counts:
            continue
        if not line_counts or not arm_counts:
            print(f"{unit:<12} MISSING, no line or branch points")
            ok = False
            continue
        figures = [sum(1 for count in line_counts if count), len(line_counts),
                   sum(1 for count in arm_counts if count), len(arm_counts)]
        line_pct, arm_pct = 100.0 * figures[0] / figures[1], 100.0 * figures[2] / figures[3]
        passed = line_pct >= args.limit and arm_pct >= args.limit
        ok &= passed
        totals = [total + figure for total, figure in zip(totals, figures)]
        print(f"{unit:<12} {figures[0]:>7}/{figures[1]:<7} {line_pct:6.1f} {figures[2]:>7}/{figures[3]:<7} "
              f"{arm_pct:6.1f}  {'PASS' if passed else 'FAIL'}")
    if totals[1] and totals[3]:
        print(f"{'all':<12} {totals[0]:>7}/{totals[1]:<7} {100.0 * totals[0] / totals[1]:6.1f} "
              f"{totals[2]:>7}/{totals[3]:<7} {100.0 * totals[2] / totals[3]:6.1f}")

    for hierarchy in sorted(unknown):
        print(f"  UNKNOWN  {hierarchy} belongs to no unit of the report")
        ok = False

    # An exclusion left behind by a moved line matches nothing or hides a reached point
    for index, (file, first, last, kind, category) in enumerate(exclusions):
        if not matched[index]:
            print(f"  STALE  exclusion {file}:{first}-{last} {kind} matches no coverage point")
            ok = False
    for point in sorted(reached):
        print(f"  STALE  exclusion drops the reached point {point}")
        ok = False

    ok &= check_cover_points(args.logs, run)
    ok &= check_cover_bins(points, args.bins)
    print(f"\ncoverage: {'PASS' if ok else 'FAIL'}")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
