#!/usr/bin/env python3
"""Draw one-line RTL faults with shuf and append them to the mutant table.

Verification code and the lines that only it reads are never offered, because
no test of the product can see a fault in them. From a package, only the bodies
of its functions are offered, and the constants that --constant names. --diff
offers only the lines that a revision range adds or modifies, and --follow
moves the rows' line numbers across such a change before a draw.
"""
import argparse
import pathlib
import random
import re
import subprocess
import sys

# The test that runs a unit's rows: its own testbench, or the unit test that covers it
TESTS = {"regs": "unit-regs", "rd": "unit-tcache", "mesh": "unit-mesh", "tcache": "unit-tcache",
         "remap": "unit-remap", "lbuf": "unit-lbuf", "cwgt": "unit-lbuf", "vagg": "unit-agg",
         "hagg": "unit-agg", "sel": "unit-sel", "post": "unit-post", "sgm": "unit-sgm"}
UNITS = list(TESTS)
# tmk_credit_fifo.sv goes with vagg, whose only row was drawn before the file existed, so
# that no earlier draw changes. An empty unit in --shared leaves a file out.
SHARED = {"tmk_fifo.sv": "sel", "tmk_credit_fifo.sv": "vagg"}
# Package functions and the unit whose test runs their rows. tmk_burst_beats is also
# called by mesh and goes with post, whose testbench places bases near 4 KB boundaries.
# A --shared entry for the package file overrides this table.
FUNCTIONS = {"tmk_burst_beats": "post", "tmk_colour": "cwgt", "tmk_absolute_difference": "cwgt",
             "tmk_colour_distance": "cwgt", "tmk_weight_code": "cwgt"}
# Package constants offered with their whole definition, filled from --constant only, so
# that a draw without it offers the same lines as before
CONSTANTS = {}
TABLE = pathlib.Path("dv/mutants/table.tsv")
COLUMNS = ["id", "unit", "file", "line", "kind", "old", "new", "test", "status"]
CONTROL_WORDS = re.compile(
    r"\b(if|case)\b|valid|ready|state|req|ack|busy|done|start|abort|pending|enable|full|"
    r"empty|last|first|stall|grant|count|error|irq|_en\b")
SKIP = re.compile(r"^\s*(//|`|import|module|endmodule|input|output|parameter|localparam|"
                  r"typedef|function|endfunction|for\b|else\s*\$|\$)|rst_ni|\|->|\|=>|->")
# Generate block of an elaboration check, whose condition may span lines
CHECK_BLOCK = re.compile(r"\bbegin\s*:\s*gen_\w*check")
DECLARATION = re.compile(r"^\s*(logic|wire|reg|bit|int|integer|genvar|\w+_t)\b[^=]*;")
PROPERTY = re.compile(r"\b(assert|assume|cover|property)\b")
PACKAGE = re.compile(r"^\s*package\b")
FUNCTION = re.compile(r"^\s*function\b.*?\b([A-Za-z_]\w*)\s*\(")
CONSTANT = re.compile(r"^\s*localparam\b[^=]*?\b([A-Za-z_]\w*)\s*(?:\[[^=]*\])?\s*=")
ENDFUNCTION = re.compile(r"^\s*endfunction\b")
ASSIGN = re.compile(r"^\s*(assign\s+)?[\w\.\[\]:+\-\s']*?\s(<=|=)\s")


def split_assignment(text):
    """Return the index after the assignment operator, or 0 if there is none."""
    match = ASSIGN.match(text)
    return match.end() if match else 0


def operators(text):
    """Every applicable fault of a line, as (name, new text)."""
    found = []
    start = split_assignment(text)
    head, body = text[:start], text[start:]
    condition = re.match(r"^(\s*(?:end\s+)?(?:else\s+)?if\s*)\((.*)\)(\s*begin)?\s*$", text)
    if condition:
        prefix, expression, tail = condition.group(1), condition.group(2), condition.group(3) or ""
        found.append(("invert condition", f"{prefix}(!({expression})){tail}"))
        found.append(("condition to 0", f"{prefix}(1'b0){tail}"))
        found.append(("condition to 1", f"{prefix}(1'b1){tail}"))
    swaps = [("==", "!="), ("!=", "=="), ("&&", "||"), ("||", "&&"), (" & ", " | "),
             (" | ", " & "), (" + ", " - "), (" - ", " + ")]
    for old, new in swaps:
        if old in body:
            found.append((f"swap {old.strip()}", head + body.replace(old, new, 1)))
    comparison = re.search(r"(?<![<>=!])(<|>)(?![<>=])", body)
    if comparison:
        index = comparison.start()
        found.append(("widen comparison", head + body[:index + 1] + "=" + body[index + 1:]))
    comparison = re.search(r"(<=|>=)", body)
    if comparison:
        index = comparison.start()
        found.append(("narrow comparison", head + body[:index + 1] + body[index + 2:]))
    # Constants outside bit selects, which would only change a width
    number = None
    for match in re.finditer(r"(\d+'d)?\b(\d+)\b(?!')", body):
        depth = body[:match.start()].count("[") - body[:match.start()].count("]")
        if depth == 0 and not re.match(r"^\d+'[bh]", body[match.start():]):
            number = match
            break
    if number:
        value = int(number.group(2))
        new_value = value + 1 if value == 0 else value - 1
        new = body[:number.start(2)] + str(new_value) + body[number.end(2):]
        found.append(("constant off by one", head + new))
    reset = re.match(r"^(\s*[\w\.\[\]:]+\s*<=\s*)('0|'1|1'b0|1'b1)(\s*;.*)$", text)
    if reset:
        flipped = {"'0": "'1", "'1": "'0", "1'b0": "1'b1", "1'b1": "1'b0"}[reset.group(2)]
        found.append(("reset value", reset.group(1) + flipped + reset.group(3)))
    # One fault per conditional operator, which is the same as swapping its arms
    for first, last in select_conditions(text, start):
        condition = text[first:last]
        if not enclosed(condition):
            condition = f"({condition})"
        found.append(("invert select", f"{text[:first]}!{condition}{text[last:]}"))
    return [(name, new) for name, new in found if new != text]


OPENING = {")": "(", "]": "[", "}": "{"}
# A ? in a based literal such as 4'b1?0? is a digit
WILDCARD = re.compile(r"'[sS]?[bBoOhH][0-9a-fA-FxXzZ_?]*$")


def enclosed(expression):
    """Whether one pair of parentheses encloses the whole expression."""
    if not (expression.startswith("(") and expression.endswith(")")):
        return False
    depth = 0
    for index, character in enumerate(expression):
        depth += {"(": 1, ")": -1}.get(character, 0)
        if depth == 0 and index < len(expression) - 1:
            return False
    return True


def select_conditions(text, start):
    """Spans of the conditions of the ?: operators whose condition lies wholly on the line.

    A condition reaches back to the nearest opening bracket, comma, ?, : or = at its
    own depth, or to the assignment operator or a return. A condition that reaches the
    start of a line without either may have begun on an earlier line and is left out.
    """
    code = strip_comment(text)
    spans = []
    for position, character in enumerate(code):
        if (character != "?" or position < start or code[:position].count('"') % 2
                or WILDCARD.search(code[:position])):
            continue
        depth = 0
        index = position - 1
        first = None
        while index >= start:
            character = code[index]
            if character in OPENING:
                depth += 1
            elif character in "([{":
                if depth == 0:
                    first = index + 1
                    break
                depth -= 1
            elif depth == 0 and (character in ",?" or (character == ":" and "::" not in
                                                       code[index - 1:index + 2])
                                 or (character == "=" and (index == 0 or code[index - 1] not in "=!<>")
                                     and code[index + 1] != "=")):
                first = index + 1
                break
            index -= 1
        if first is None and depth == 0:
            keyword = re.match(r"^\s*return\s", code[start:])
            if start > 0:
                first = start
            elif keyword:
                first = keyword.end()
        if first is None:
            continue
        condition = code[first:position]
        first += len(condition) - len(condition.lstrip())
        last = first + len(condition.strip())
        if last > first:
            spans.append((first, last))
    return spans


VERIFICATION_MACROS = {"SYNTHESIS": "ifndef", "FORMAL": "ifdef"}
IDENTIFIER = re.compile(r"[A-Za-z_]\w*")
TARGET = re.compile(r"^\s*(?:end\s+)?(?:else\s+)?(?:assign\s+)?([A-Za-z_]\w*)[\w\.\[\]:+\-\s']*?\s(?:<=|=)\s")
OUTPUT_PORT = re.compile(r"^\s*output\b")
# A declaration has whitespace after its type, unlike a cast such as ref_t'(x)
DECLARED = re.compile(r"^\s*(logic|wire|reg|bit|int|integer|genvar|\w+_t)\s[^=]*;")


def strip_comment(text):
    return text.split("//", 1)[0]


def verification_lines(lines):
    """Flags per line: inside an assertion statement or a verification-only block."""
    flags = []
    stack = []
    in_property = False
    for text in lines:
        directive = re.match(r"^\s*`(ifdef|ifndef|elsif|else|endif)\b\s*(\w*)", text)
        if directive:
            word, macro = directive.group(1), directive.group(2)
            if word in ("ifdef", "ifndef"):
                stack.append(VERIFICATION_MACROS.get(macro) == word)
            elif word == "else" and stack:
                stack[-1] = False
            elif word == "elsif" and stack:
                stack[-1] = VERIFICATION_MACROS.get(macro) == "ifdef"
            elif word == "endif" and stack:
                stack.pop()
            flags.append(True)
            continue
        if PROPERTY.search(strip_comment(text)):
            in_property = True
        flags.append(in_property or any(stack))
        if in_property:
            in_property = not strip_comment(text).rstrip().endswith(";")
    for index, text in enumerate(lines):
        if CHECK_BLOCK.search(strip_comment(text)):
            flag_check_block(lines, flags, index)
    return flags


def flag_check_block(lines, flags, index):
    """Flag an elaboration check: its condition lines, its begin line and its body."""
    start = index
    while (start > 0 and not re.match(r"^\s*(if|for)\b", lines[start])
           and not re.search(r"(;|\bbegin|\bend)\s*$", strip_comment(lines[start - 1]).rstrip())):
        start -= 1
    depth = 0
    position = start
    while position < len(lines):
        flags[position] = True
        text = strip_comment(lines[position])
        for token in re.findall(r"\b(begin|end)\b", text):
            depth += 1 if token == "begin" else -1
        position += 1
        if position > index and depth <= 0:
            break


def assigned_signals(lines, index):
    """Signals that line index assigns, or that the if or case on it controls."""
    text = strip_comment(lines[index])
    controls = re.match(r"^\s*(?:end\s+)?(?:else\s+)?(if|case)\b", text)
    if not controls:
        target = TARGET.match(text)
        return {target.group(1)} if target else set()
    signals = set()
    if controls.group(1) == "case":
        for following in lines[index + 1:]:
            following = strip_comment(following)
            if re.search(r"\bendcase\b", following):
                break
            target = TARGET.match(following)
            if target:
                signals.add(target.group(1))
        return signals
    # Skip the end that closes the previous branch on an "end else if" line
    tokens = re.findall(r"\b(begin|end|else)\b", re.sub(r"^\s*end\b", "", text))
    depth = tokens.count("begin") - tokens.count("end")
    if depth <= 0:
        # A single statement without begin, on the same line or the next one
        target = TARGET.match(re.sub(r"^.*?\)\s*", "", text, count=1)) or (
            TARGET.match(strip_comment(lines[index + 1])) if index + 1 < len(lines) else None)
        return {target.group(1)} if target else set()
    position = index + 1
    while position < len(lines) and depth > 0:
        following = strip_comment(lines[position])
        target = TARGET.match(following)
        if target:
            signals.add(target.group(1))
        for token in re.findall(r"\b(begin|end)\b", following):
            depth += 1 if token == "begin" else -1
        position += 1
        # An else on the next line belongs to the same condition
        if (depth == 0 and position < len(lines)
                and re.match(r"^\s*else\b.*\bbegin\b", lines[position])):
            depth = 1
            position += 1
    return signals


def product_reads(lines, verification):
    """Identifiers read by product logic: outside verification code and not as an assignment target."""
    reads = set()
    for text, flagged in zip(lines, verification):
        if flagged:
            continue
        text = strip_comment(text)
        if DECLARED.match(text) and not OUTPUT_PORT.match(text):
            continue
        target = TARGET.match(text)
        if target:
            text = text[:target.start(1)] + text[target.end(1):]
        reads.update(IDENTIFIER.findall(text))
    return reads


def unit_of(path):
    if path.name in SHARED:
        return SHARED[path.name] or None
    name = path.stem[len("tmk_"):]
    for unit in sorted(UNITS, key=len, reverse=True):
        if name == unit or name.startswith(unit + "_"):
            return unit
    return None


def line_units(path, lines):
    """Unit of each line, or None for a line that is never offered."""
    if not any(PACKAGE.match(text) for text in lines):
        return [unit_of(path)] * len(lines)
    units = []
    function = None
    constant = None
    for text in lines:
        header = FUNCTION.match(text)
        if header:
            function = header.group(1)
            if path.name not in SHARED and function not in FUNCTIONS:
                sys.exit(f"mutants_draw: function {function} of {path} has no unit in FUNCTIONS")
        header = CONSTANT.match(text)
        if function is None and header and header.group(1) in CONSTANTS:
            constant = header.group(1)
        if constant is not None:
            units.append(CONSTANTS[constant])
            if strip_comment(text).rstrip().endswith(";"):
                constant = None
        elif function is None:
            units.append(None)
        else:
            units.append(unit_of(path) if path.name in SHARED else FUNCTIONS[function])
        if ENDFUNCTION.match(text):
            function = None
    return units


def constant_lines(lines):
    """Flags per line: part of the definition of a constant named by --constant."""
    flags = []
    inside = False
    for text in lines:
        header = CONSTANT.match(text)
        if header and header.group(1) in CONSTANTS:
            inside = True
        flags.append(inside)
        if inside and strip_comment(text).rstrip().endswith(";"):
            inside = False
    return flags


def read_table():
    if not TABLE.exists():
        return []
    rows = []
    for line in TABLE.read_text().splitlines():
        if line.startswith("#") or not line.strip() or line.startswith("id\t"):
            continue
        rows.append(dict(zip(COLUMNS, line.split("\t"))))
    return rows


def shuf(lines, count, seed, work):
    source = work / f"random_source_{seed}"
    source.write_bytes(random.Random(seed).randbytes(1 << 20))
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                            input="\n".join(lines) + "\n", capture_output=True, text=True,
                            check=True)
    return [line for line in result.stdout.splitlines() if line]


HUNK = re.compile(r"^@@ -(\d+)(?:,(\d+))? \+(\d+)(?:,(\d+))? @@")


def git_diff(revisions):
    """RTL files that a revision range changes, as (old path, new path, hunks).

    A range A..B compares two commits, and a single revision compares it with the
    working tree. A path is None for a file added or deleted, and each hunk is
    (old first, old count, new first, new count) as git prints it with -U0.
    """
    if "..." in revisions:
        sys.exit(f"mutants_draw: give the range as A..B, not {revisions}")
    command = ["git", "diff", "--no-color", "--no-ext-diff", "-U0", "--find-renames"]
    command += [part or "HEAD" for part in revisions.split("..", 1)]
    result = subprocess.run(command + ["--", "rtl"], capture_output=True, text=True)
    if result.returncode != 0:
        sys.exit(f"mutants_draw: git diff {revisions} failed: {result.stderr.strip()}")
    changes = []
    for line in result.stdout.splitlines():
        if line.startswith("diff --git "):
            old, new = line[len("diff --git "):].split(" b/", 1)
            changes.append([old[len("a/"):], new, []])
        elif line.startswith("new file mode "):
            changes[-1][0] = None
        elif line.startswith("deleted file mode "):
            changes[-1][1] = None
        elif HUNK.match(line):
            numbers = HUNK.match(line).groups()
            changes[-1][2].append(tuple(int(value) if value is not None else 1
                                        for value in numbers))
    return [tuple(change) for change in changes]


def tree_matches(revisions):
    """Whether the RTL of the working tree is that of the range's last revision."""
    if ".." not in revisions:
        return True
    last = revisions.split("..", 1)[1] or "HEAD"
    return subprocess.run(["git", "diff", "--quiet", last, "--", "rtl"]).returncode == 0


def changed_lines(changes):
    """Lines of the working tree that the change adds or modifies, by file."""
    lines = {}
    for _, new, hunks in changes:
        if new is None:
            continue
        numbers = lines.setdefault(new, set())
        for _, _, first, count in hunks:
            numbers.update(range(first, first + count))
    return {name: numbers for name, numbers in lines.items() if numbers}


def follow_line(number, hunks):
    """Line number after the change of an old line, or None if the change touched it."""
    shift = 0
    for first, count, _, new_count in hunks:
        if count and first <= number < first + count:
            return None
        # A hunk without old lines inserts after its first line
        if (count and first + count <= number) or (not count and first < number):
            shift += new_count - count
    return number + shift


def stale_rows(rows, names=None):
    """Live rows whose line no longer reads their old text, in the given files or all."""
    stale = []
    for row in rows:
        if row["status"].startswith("removed") or (names is not None and row["file"] not in names):
            continue
        path = pathlib.Path(row["file"])
        lines = path.read_text().splitlines() if path.is_file() else []
        number = int(row["line"])
        if number > len(lines) or lines[number - 1].strip() != row["old"]:
            stale.append(row)
    return stale


def follow(revisions):
    """Move the rows' lines across a change and rewrite the table, or name the rows it broke."""
    if not tree_matches(revisions):
        sys.exit(f"mutants_draw: the RTL of the working tree is not that of {revisions}")
    moves = {old: (new, hunks) for old, new, hunks in git_diff(revisions) if old is not None}
    located = {}
    for row in read_table():
        if row["status"].startswith("removed") or row["file"] not in moves:
            continue
        new, hunks = moves[row["file"]]
        number = follow_line(int(row["line"]), hunks) if new is not None else None
        lines = pathlib.Path(new).read_text().splitlines() if new is not None else []
        if number is None or number > len(lines) or lines[number - 1].strip() != row["old"]:
            # A row that was moved already still reads its text where it is
            if row not in stale_rows([row]):
                print(f"mutants_draw: {row['id']} {row['file']}:{row['line']} left in place")
            else:
                print(f"mutants_draw: {row['id']} {row['file']}:{row['line']} changed or gone")
            continue
        if (new, number) != (row["file"], int(row["line"])):
            located[row["id"]] = (new, str(number))
            print(f"mutants_draw: {row['id']} {row['file']}:{row['line']} -> {new}:{number}")
    text = []
    for line in TABLE.read_text().splitlines():
        fields = line.split("\t")
        if fields[0] in located:
            fields[2], fields[3] = located[fields[0]]
        text.append("\t".join(fields))
    TABLE.write_text("\n".join(text) + "\n")
    for row in stale_rows(read_table()):
        print(f"mutants_draw: {row['id']} {row['file']}:{row['line']} does not read its old text")
    print(f"mutants_draw: moved {len(located)} rows across {revisions}")
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--count", type=int, default=30, help="rows to draw")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--units", default=",".join(UNITS), help="comma-separated units")
    parser.add_argument("--test", action="append", default=[],
                        help="unit=make-target instead of the unit's test in TESTS")
    parser.add_argument("--kind", choices=["both", "control", "data"], default="both",
                        help="draw half and half, or only one kind for a replacement row")
    parser.add_argument("--first-id", type=int, default=0,
                        help="id of the first new row, default one past the table's last")
    parser.add_argument("--files", default="",
                        help="comma-separated RTL files to draw from, default every file")
    parser.add_argument("--lines", action="append", default=[],
                        help="file:first-last,... to offer only those lines of the file, "
                        "for example the lines that a change touched")
    parser.add_argument("--diff", default="",
                        help="revision range A..B, or one revision against the working tree, "
                        "to offer only the RTL lines that it adds or modifies")
    parser.add_argument("--follow", default="",
                        help="revision range whose change moves the rows' lines: rewrite their "
                        "line numbers, name the rows whose line it changed, and draw nothing")
    parser.add_argument("--constant", action="append", default=[],
                        help="name=unit to offer the definition of a package constant under "
                        "the unit, whose test then runs its row")
    parser.add_argument("--retake", action="store_true",
                        help="also offer the lines that rows already name, each with the "
                        "faults that none of its rows has, for example after a new operator")
    parser.add_argument("--control", type=int, default=None,
                        help="control rows of the count, overrides --kind")
    parser.add_argument("--shared", action="append", default=[],
                        help="file=unit for a module shared by several units, or file= to "
                        "leave it out, added to "
                        + ", ".join(f"{name}={unit}" for name, unit in SHARED.items()))
    arguments = parser.parse_args()
    if arguments.follow:
        return follow(arguments.follow)

    units = arguments.units.split(",")
    tests = dict(item.split("=", 1) for item in arguments.test)
    for item in arguments.shared:
        name, unit = item.split("=", 1)
        SHARED[pathlib.Path(name).name] = unit
    for item in arguments.constant:
        name, unit = item.split("=", 1)
        if unit not in UNITS:
            sys.exit(f"mutants_draw: unknown unit {unit} for constant {name}")
        CONSTANTS[name] = unit
    files = ({str(pathlib.Path(name)) for name in arguments.files.split(",")}
             if arguments.files else None)
    if files and not all(pathlib.Path(name).is_file() for name in files):
        sys.exit(f"mutants_draw: no such file in {arguments.files}")
    only_lines = {}
    for item in arguments.lines:
        name, ranges = item.rsplit(":", 1)
        numbers = only_lines.setdefault(str(pathlib.Path(name)), set())
        for span in ranges.split(","):
            first, _, last = span.partition("-")
            numbers.update(range(int(first), int(last or first) + 1))
    if arguments.diff:
        if not tree_matches(arguments.diff):
            sys.exit(f"mutants_draw: the RTL of the working tree is not that of {arguments.diff}")
        changed = changed_lines(git_diff(arguments.diff))
        # Files that the change leaves alone offer nothing, and --lines narrows further
        files = set(changed) if files is None else files & set(changed)
        for name, numbers in changed.items():
            only_lines[name] = only_lines[name] & numbers if name in only_lines else numbers
    rows = read_table()
    # A row whose line moved would hide its new line from the draw and offer its old one
    stale = stale_rows(rows, {str(path) for path in pathlib.Path("rtl").glob("tmk_*.sv")
                              if files is None or str(path) in files})
    if stale:
        sys.exit("mutants_draw: rows " + " ".join(row["id"] for row in stale)
                 + " do not read their old text, run --follow over the change that moved them")
    taken = {}
    for row in rows:
        taken.setdefault((row["file"], row["line"]), set()).add(row["new"])

    def faults(file_name, number, text):
        """Faults that a line can still be given, none if a row names it and no retake."""
        drawn = taken.get((file_name, str(number)))
        if drawn is not None and not arguments.retake:
            return []
        return [(name, new) for name, new in operators(text) if new.strip() not in (drawn or ())]

    # Candidate lines with at least one applicable fault
    candidates = {"control": [], "data": []}
    unit_at = {}
    for path in sorted(pathlib.Path("rtl").glob("tmk_*.sv")):
        if files is not None and str(path) not in files:
            continue
        lines = path.read_text().splitlines()
        units_of_lines = line_units(path, lines)
        if not set(units_of_lines) & set(units):
            continue
        verification = verification_lines(lines)
        reads = product_reads(lines, verification)
        package = any(PACKAGE.match(text) for text in lines)
        constant = constant_lines(lines) if package else [False] * len(lines)
        for number, text in enumerate(lines, start=1):
            if units_of_lines[number - 1] not in units or verification[number - 1]:
                continue
            if str(path) in only_lines and number not in only_lines[str(path)]:
                continue
            if not text.strip():
                continue
            # A named constant is offered whole, its localparam line too
            if not constant[number - 1]:
                if SKIP.search(text) or DECLARATION.match(text):
                    continue
                # A line that only feeds verification code cannot be seen by a test
                signals = assigned_signals(lines, number - 1)
                if signals and not signals & reads:
                    continue
            if faults(str(path), number, text):
                kind = "control" if CONTROL_WORDS.search(text) else "data"
                candidates[kind].append(f"{path}:{number}")
                unit_at[f"{path}:{number}"] = units_of_lines[number - 1]

    print(f"mutants_draw: {len(candidates['control'])} control and "
          f"{len(candidates['data'])} data lines offered")
    work = pathlib.Path("build/mutants")
    work.mkdir(parents=True, exist_ok=True)
    control_count = {"both": arguments.count // 2, "control": arguments.count,
                     "data": 0}[arguments.kind]
    if arguments.control is not None:
        control_count = min(arguments.control, arguments.count)
    drawn = [("control", line) for line in
             shuf(candidates["control"], control_count, arguments.seed, work)]
    drawn += [("data", line) for line in
              shuf(candidates["data"], arguments.count - control_count, arguments.seed + 1, work)]
    if len(drawn) < arguments.count:
        print(f"mutants_draw: only {len(drawn)} lines available for {arguments.count} rows")

    # Fault per line, picked with the same seed
    next_id = arguments.first_id or 1 + max([int(row["id"][1:]) for row in rows] or [0])
    used = {row["id"] for row in rows}
    if any(f"m{number:03d}" in used for number in range(next_id, next_id + len(drawn))):
        sys.exit(f"mutants_draw: ids from m{next_id:03d} are already in {TABLE}")
    new_rows = []
    for kind, location in drawn:
        file_name, number = location.rsplit(":", 1)
        text = pathlib.Path(file_name).read_text().splitlines()[int(number) - 1]
        name, mutated = random.Random(f"{arguments.seed}:{location}").choice(
            faults(file_name, number, text))
        unit = unit_at[location]
        new_rows.append({
            "id": f"m{next_id:03d}", "unit": unit, "file": file_name, "line": number,
            "kind": kind, "old": text.strip(), "new": mutated.strip(),
            "test": tests.get(unit, TESTS[unit]), "status": "drawn"})
        next_id += 1

    with TABLE.open("a") as handle:
        for row in new_rows:
            handle.write("\t".join(row[column] for column in COLUMNS) + "\n")
    print(f"mutants_draw: appended {len(new_rows)} rows to {TABLE}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
