#!/usr/bin/env python3
"""Print the result of one finished sby task from its own work directory, or fail."""
import pathlib
import re
import sys

if len(sys.argv) not in (4, 5) or sys.argv[2] not in ("prove", "cover"):
    sys.exit("usage: sby_result.py TARGET prove|cover WORKDIR [CONFIGURATION]")
target, mode, workdir = sys.argv[1:4]
work = pathlib.Path(workdir)


def fail(reason):
    sys.exit(f"{target}: FAIL, {reason} ({workdir})")


# The status file names the full summary file, and the log has the engine steps
try:
    status = (work / "status").read_text().split()
    summary = (work / status[0]).read_text().splitlines() if status else []
    log = (work / "logfile.txt").read_text()
except OSError as error:
    fail(f"no sby output: {error}")
if not status or status[0] != "PASS":
    fail(f"sby status {' '.join(status) or 'missing'}")

seconds = [int(line) for line in re.findall(r"^Elapsed clock time .*\((\d+)\)$", "\n".join(summary), re.M)]
engines = [re.fullmatch(r"engine_\d+ \((.+)\) returned (\w+)(?: for (\w+))?", line) for line in summary
           if re.match(r"engine_\d+ \(", line)]
if len(seconds) != 1 or not engines or None in engines:
    fail("summary not parsed")
if any(engine[2].lower() != "pass" for engine in engines):
    fail("an engine did not return pass")
engine_names = sorted({engine[1] for engine in engines})
cases = [engine[3] for engine in engines if engine[3]]
result = f"PASS in {seconds[0]} s, {' and '.join(engine_names)} returned pass"
if cases:
    result += f" for {' and '.join(cases)}"

if mode == "prove":
    if any("reached cover" in line for line in summary):
        fail("cover results in a prove task")
    if cases:
        steps = [int(step) for step in re.findall(r"engine_\d+\.induction: .*Trying induction in step (\d+)", log)]
        if "successful proof by k-induction." not in summary or not steps:
            fail("no k-induction result")
        result += f", k-induction at depth {max(steps)}, unbounded"
    elif all(name.startswith("abc pdr") for name in engine_names) and "Property proved." in log:
        result += ", unbounded"
    else:
        fail("engine gives no unbounded proof")
else:
    covers = {}
    for line in summary:
        if "cover statement" in line:
            found = re.fullmatch(r"\s+reached cover statement \S+ at ([^:\s]+):(\d+)\.\S+ steps? ([\d, ]+)", line)
            if not found:
                fail(f"cover line not parsed: {line.strip()}")
            place = (found[1], int(found[2]))
            covers[place] = min([int(step) for step in found[3].split(",")] + [covers.get(place, 1 << 30)])
    window = re.findall(r"starting process .*yosys-smtbmc .* -c .*-t (?:(\d+):)?(\d+) ", log)
    if not covers or len(window) != 1:
        fail("no cover reached" if not covers else "search steps not parsed")
    result += f", steps {window[0][0] or 0} to {int(window[0][1]) - 1} searched"
    reached = ", ".join(f"{name}:{line} at step {step}" for (name, line), step in sorted(covers.items()))
    result += f", {len(covers)} covers reached ({reached})"

configuration = f". Configuration: {sys.argv[4]}" if len(sys.argv) == 5 else ""
print(f"{target}: {result}{configuration}")
