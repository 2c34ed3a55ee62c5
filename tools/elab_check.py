#!/usr/bin/env python3
"""Fail on latches, logic loops, bad drivers and large memories in a Yosys elaboration."""
import json
import re
import sys

MEMORY_BITS_MAX = 4096
LATCH_TYPES = {"$dlatch", "$adlatch", "$dlatchsr", "$sr"}
REQUIRED_SECTIONS = [f"Executing {step}" for step in (
    "SLANG frontend", "HIERARCHY pass", "PROC pass", "PROC_DLATCH pass", "CHECK pass", "MEMORY_COLLECT pass",
    "JSON backend", "FLATTEN pass")] + ["Printing statistics", "^End of script"]


def net_names(module):
    names = {}
    for name, net in module.get("netnames", {}).items():
        for index, bit in enumerate(net["bits"]):
            if isinstance(bit, int):
                names.setdefault(bit, f"{name}[{index}]")
    return names


def used_bits(module):
    """Bits read by a cell input or driven out of a module port."""
    used = set()
    for cell in module.get("cells", {}).values():
        directions = cell.get("port_directions", {})
        for port, bits in cell["connections"].items():
            if directions.get(port, "input") != "output":
                used.update(bit for bit in bits if isinstance(bit, int))
    for port in module.get("ports", {}).values():
        if port["direction"] != "input":
            used.update(bit for bit in port["bits"] if isinstance(bit, int))
    return used


def main():
    log_path, json_path = sys.argv[1], sys.argv[2]
    problems = []
    with open(log_path, encoding="utf-8", errors="replace") as handle:
        log = handle.read()

    # Log sections
    for pattern in REQUIRED_SECTIONS:
        if not re.search(pattern, log, re.MULTILINE):
            problems.append(f"log section missing: {pattern}")
    reports = re.findall(r"^Found and reported (\d+) problems\.", log, re.MULTILINE)
    if len(reports) != 2:
        problems.append(f"expected 2 check summaries, found {len(reports)}")

    # Check pass findings
    for line in log.splitlines():
        if "Latch inferred" in line:
            problems.append("latch: " + line.strip())
        elif line.startswith("Warning: found logic loop"):
            problems.append("loop (a combinational loop, or a latch in always_comb): "
                            + line.strip())
        elif line.startswith("Warning: multiple conflicting drivers"):
            problems.append("multiple drivers: " + line.strip())
        elif line.startswith("Warning: Wire") and "no driver" in line:
            problems.append("undriven: " + line.strip())
        elif line.startswith("Warning:") and "latch" in line.lower():
            problems.append("latch: " + line.strip())
        elif line.startswith("ERROR"):
            problems.append(line.strip())
    for count in reports:
        if int(count) != 0 and not any(p.startswith(("loop", "multiple", "undriven", "latch"))
                                       for p in problems):
            problems.append(f"check reported {count} problems of an unparsed kind")

    # Netlist before flattening
    try:
        with open(json_path, encoding="utf-8") as handle:
            design = json.load(handle)
    except (OSError, ValueError) as error:
        problems.append(f"netlist unreadable: {error}")
        design = {"modules": {}}
    if not design["modules"]:
        problems.append("netlist has no modules")
    memories = 0
    for module_name, module in design["modules"].items():
        names = None
        used = used_bits(module)
        for cell_name, cell in module.get("cells", {}).items():
            kind = cell["type"]
            if kind in LATCH_TYPES:
                problems.append(f"latch cell {module_name}.{cell_name}")
            elif kind in ("$mem", "$mem_v2"):
                memories += 1
                bits = int(cell["parameters"]["WIDTH"], 2) * int(cell["parameters"]["SIZE"], 2)
                if bits > MEMORY_BITS_MAX:
                    problems.append(f"memory {module_name}.{cell_name} has {bits} bits, "
                                    f"above {MEMORY_BITS_MAX}")
            elif kind == "$buf" and "x" in cell["connections"]["A"]:
                # The slang frontend drives x into a variable that is never
                # assigned, or only assigned in a reset branch
                names = names or net_names(module)
                sinks = [names.get(bit, str(bit)) for bit, source in
                         zip(cell["connections"]["Y"], cell["connections"]["A"])
                         if source == "x" and bit in used]
                if sinks:
                    problems.append(f"undriven (never assigned, or only in reset) "
                                    f"{module_name}: {', '.join(sinks[:8])}")

    print(f"elab: {len(design['modules'])} modules, {memories} inferred memories")
    for problem in problems:
        print("elab: " + problem)
    if problems:
        print(f"elab: FAIL ({len(problems)} problems)")
        return 1
    print("elab: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
