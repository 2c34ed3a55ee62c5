#!/usr/bin/env python3
"""Write a mutant table row's fault into a copy of its RTL file.

The copy goes to the output folder under the same file name. With --rename the
module is renamed to <module>_mutant, so that a miter can hold both versions.
A fault that is no table row is given instead by --file, --line, --old and
--new, with a name in place of the row id.
"""
import argparse
import pathlib
import re
import sys

COLUMNS = ["id", "unit", "file", "line", "kind", "old", "new", "test", "status"]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("row", help="row id, for example m022, or the name of a fault")
    parser.add_argument("output", help="folder for the mutated copy")
    parser.add_argument("--table", default="dv/mutants/table.tsv")
    parser.add_argument("--rename", action="store_true")
    parser.add_argument("--file", help="RTL file of a fault that is no table row")
    parser.add_argument("--line", type=int, help="line number of that fault")
    parser.add_argument("--old", help="text of that line")
    parser.add_argument("--new", help="text that replaces it")
    arguments = parser.parse_args()

    fault = [arguments.file, arguments.line, arguments.old, arguments.new]
    if any(value is not None for value in fault):
        if None in fault:
            sys.exit("mutate: --file, --line, --old and --new go together")
        row = {"file": arguments.file, "line": str(arguments.line), "old": arguments.old,
               "new": arguments.new}
    else:
        rows = [dict(zip(COLUMNS, line.split("\t")))
                for line in pathlib.Path(arguments.table).read_text().splitlines()
                if line.startswith(arguments.row + "\t")]
        if len(rows) != 1:
            sys.exit(f"mutate: row {arguments.row} not found once in {arguments.table}")
        row = rows[0]

    source = pathlib.Path(row["file"])
    lines = source.read_text().split("\n")
    number = int(row["line"])
    text = lines[number - 1]
    if text.strip() != row["old"]:
        sys.exit(f"mutate: {source}:{number} no longer reads '{row['old']}'")
    lines[number - 1] = text[:len(text) - len(text.lstrip())] + row["new"]
    mutated = "\n".join(lines)

    if arguments.rename:
        module = source.stem
        mutated, count = re.subn(rf"^module\s+{module}\b", f"module {module}_mutant", mutated,
                                 flags=re.MULTILINE)
        if count != 1:
            sys.exit(f"mutate: module {module} not found in {source}")

    output = pathlib.Path(arguments.output)
    output.mkdir(parents=True, exist_ok=True)
    name = f"{source.stem}_mutant.sv" if arguments.rename else source.name
    (output / name).write_text(mutated)
    print(f"mutate: {arguments.row} applied to {output / name}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
