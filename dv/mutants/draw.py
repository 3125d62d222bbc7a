#!/usr/bin/env python3

import argparse
import hashlib
import os
import random
import re
import subprocess
import sys
import tempfile

TABLE_HEADER = """\
# Deliberate test bugs. Each row is a one-line fault that the mutant runner applies
# to a copy of the RTL (never to the product) before it runs the named test. The
# test must fail by its own check or its cycle watchdog. A test named eqy:FILE is
# instead a proof that the faulty copy is equivalent to the product, and it must
# pass. A test named "waived: REASON" runs nothing (at most two rows, each with its
# reason). The line is where the row was drawn. When edits above it have moved the
# old text, the runner takes the nearest line within 20 that holds it. Rows are
# drawn by dv/mutants/draw.py and only added to, and a row is removed only when it
# does not build or its line is gone.
id\tunit\tfile\tline\told\tnew\ttest
"""

# Each fault replaces the first match of its pattern on the line.
OPERATORS = [
    ("eq_to_ne", r"==", "!="),
    ("ne_to_eq", r"!=", "=="),
    ("and_to_or", r"&&", "||"),
    ("or_to_and", r"\|\|", "&&"),
    ("lt_to_le", r"(?<=\s)<(?=\s)", "<="),
    ("gt_to_ge", r"(?<=\s)>(?=\s)", ">="),
    ("ge_to_gt", r"(?<=\s)>=(?=\s)", ">"),
    ("drop_not", r"!(?=[A-Za-z_(])", ""),
    ("drop_invert", r"~(?=[A-Za-z_(])", ""),
    ("add_to_sub", r"(?<=\s)\+(?=\s)", "-"),
    ("sub_to_add", r"(?<=\s)-(?=\s)", "+"),
    ("bitand_to_or", r"(?<=\s)&(?=\s)", "|"),
    ("bitor_to_and", r"(?<=\s)\|(?=\s)", "&"),
    ("xor_to_or", r"(?<=\s)\^(?=\s)", "|"),
    ("one_to_zero", r"1'b1", "1'b0"),
    ("zero_to_one", r"1'b0", "1'b1"),
    ("fill_zero_to_ones", r"'0\b", "'1"),
    ("fill_ones_to_zero", r"'1\b", "'0"),
    ("invert_if", r"\bif \((.*)\)(\s*(begin)?\s*)$", r"if (!(\1))\2"),
]

CONTROL = re.compile(
    r"\bif\b|\bcase\b|\?|==|!=|&&|\|\||(?<=\s)[<>]=?(?=\s)|"
    r"\b\w*(valid|ready|state|ptr|count|full|empty|gnt|grant|req|take|pop|push|"
    r"hold|stall|busy|retry|enable|sel|we|re|ce)\w*\s*(<=|=)")

SKIP = re.compile(
    r"^\s*(//|module\b|endmodule\b|import\b|localparam\b|parameter\b|typedef\b|"
    r"function\b|endfunction\b|return\s+[0-9'\"]|input\b|output\b|logic\b|bit\b|"
    r"int\b|genvar\b|end\b|else\b|begin\b|endcase\b|default\s*:|\$|`|[)(]|\.\w+\s*\()")


# A blocking default such as "x = '0;" is mostly overwritten below it, and the reset
# value of a data register is loaded before it is read, so a fill fault on either is
# nearly always an equivalent design. Reset values of control registers stay in.
BLOCKING_FILL = re.compile(r"^\s*[\w.\[\]]+\s*=\s*'[01]\s*;")
RESET_FILL = re.compile(r"^\s*[\w.\[\]]+\s*<=\s*'[01]\s*;")
CONTROL_NAME = re.compile(
    r"^\s*\w*(valid|ready|state|ptr|count|full|empty|busy|active|pending|credit|"
    r"left|head|tail|phase|step|rotation)\w*\s*<=")
FILL_FAULTS = {"fill_zero_to_ones", "fill_ones_to_zero"}


def applicable_faults(code):
    """Operators that change the line."""
    faults = [name for name, pattern, _ in OPERATORS if re.search(pattern, code)]
    if BLOCKING_FILL.match(code) or (RESET_FILL.match(code) and not CONTROL_NAME.match(code)):
        faults = [name for name in faults if name not in FILL_FAULTS]
    return faults


def seed_stream(seed, path):
    """Writes a fixed byte stream for shuf --random-source."""
    with open(path, "wb") as stream:
        block = hashlib.sha256(str(seed).encode()).digest()
        for _ in range(1 << 14):
            stream.write(block)
            block = hashlib.sha256(block).digest()


def constant_function_lines(lines):
    """Line numbers inside functions that only constants call, such as macro tables.

    A fault there changes a parameter rather than logic, which mostly gives a build
    error or an equivalent design.
    """
    bodies = {}
    name = None
    for number, text in enumerate(lines, start=1):
        match = re.match(r"^\s*function\b.*?(\w+)\s*\(", text)
        if match:
            name = match.group(1)
            bodies[name] = [number, number]
        elif name and re.match(r"^\s*endfunction\b", text):
            bodies[name][1] = number
            name = None
    constant = set(bodies)
    changed = True
    while changed:
        changed = False
        for function in sorted(constant):
            for number, text in enumerate(lines, start=1):
                if not re.search(rf"\b{function}\s*\(", text):
                    continue
                if re.match(r"^\s*(localparam|parameter)\b", text):
                    continue
                inside = [other for other, (first, last) in bodies.items() if first <= number <= last]
                if inside and all(other in constant for other in inside):
                    continue
                constant.discard(function)
                changed = True
                break
    return {number for function in constant
            for number in range(bodies[function][0], bodies[function][1] + 1)}


def candidate_lines(path):
    """Lines of one file that can take a fault, each with its class."""
    lines = open(path).read().split("\n")
    skipped = constant_function_lines(lines)
    found = []
    in_header = False
    simulation_only = False
    for number, text in enumerate(lines, start=1):
        stripped = text.strip()
        # Code that synthesis never sees is no product logic.
        if re.match(r"^\s*`ifndef\s+SYNTHESIS\b", text):
            simulation_only = True
        if simulation_only:
            if re.match(r"^\s*`endif\b", text):
                simulation_only = False
            continue
        if number in skipped or re.search(r"\bgenvar\b|^\s*for\s*\(", text):
            continue
        if re.match(r"^\s*module\b", text):
            in_header = True
        if in_header:
            if re.match(r"^\s*\);", text):
                in_header = False
            continue
        if re.match(r"^\s*// ASSERTIONS", text):
            break
        if not stripped or SKIP.match(text):
            continue
        code = re.sub(r"//.*", "", text).rstrip()
        faults = applicable_faults(code)
        if not faults:
            continue
        kind = "control" if CONTROL.search(code) else "data"
        found.append((path, number, kind))
    return found


def mutate(text, operator):
    """The line with the operator's fault applied to its first match."""
    _, pattern, replacement = next(op for op in OPERATORS if op[0] == operator)
    code, comment = (text.split("//", 1) + [None])[:2]
    code = re.sub(pattern, replacement, code.rstrip(), count=1)
    return code.strip()


def shuffle(items, count, source):
    """Draws count items with shuf."""
    if count <= 0 or not items:
        return []
    result = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source}"],
        input="\n".join(items) + "\n", capture_output=True, text=True, check=True)
    return [line for line in result.stdout.split("\n") if line]


def read_units(path):
    units = {}
    for line in open(path):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.rstrip("\n").split("\t")
        if len(fields) < 3:
            sys.exit(f"draw.py: {path}: unit row needs unit, test and files: {line!r}")
        units[fields[0]] = (fields[1], fields[2].split())
    return units


def read_table(path):
    rows = []
    if os.path.exists(path):
        for line in open(path):
            if line.startswith("#") or line.startswith("id\t") or not line.strip():
                continue
            rows.append(line.rstrip("\n").split("\t"))
    return rows


def main():
    parser = argparse.ArgumentParser(
        description="Appends one-line faults on lines drawn with shuf, half in control logic.")
    parser.add_argument("--units", required=True, help="units to draw from, by name")
    parser.add_argument("--unit-table", default="dv/mutants/units.tsv")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    units = read_units(args.unit_table)
    wanted = args.units.replace(",", " ").split()
    missing = [unit for unit in wanted if unit not in units]
    if missing:
        sys.exit(f"draw.py: units not in {args.unit_table}: {' '.join(missing)}")

    rows = read_table(args.table)
    taken = {(row[2], row[3]) for row in rows}
    owner = {}
    pools = {"control": [], "data": []}
    for unit in wanted:
        for path in units[unit][1]:
            if not os.path.exists(path):
                sys.exit(f"draw.py: {path} of {unit} not found")
            for file, number, kind in candidate_lines(path):
                if (file, str(number)) in taken:
                    continue
                owner[f"{file}:{number}"] = unit
                pools[kind].append(f"{file}:{number}")

    with tempfile.TemporaryDirectory() as scratch:
        source = os.path.join(scratch, "random")
        seed_stream(args.seed, source)
        control_count = min(args.count // 2, len(pools["control"]))
        drawn = shuffle(pools["control"], control_count, source)
        drawn += shuffle(pools["data"], args.count - len(drawn), source)
        # A unit with too few data lines takes the rest from its control lines.
        if len(drawn) < args.count:
            left = [place for place in pools["control"] if place not in drawn]
            drawn += shuffle(left, args.count - len(drawn), source)

    next_id = 1 + max([int(row[0][1:]) for row in rows] or [0])
    new_rows = []
    for place in drawn:
        file, number = place.rsplit(":", 1)
        text = open(file).read().split("\n")[int(number) - 1]
        code = re.sub(r"//.*", "", text).rstrip()
        faults = applicable_faults(code)
        operator = random.Random(f"{args.seed}:{place}").choice(faults)
        unit = owner[place]
        new_rows.append([f"M{next_id:03d}", unit, file, number, code.strip(),
                         mutate(text, operator), units[unit][0]])
        next_id += 1

    exists = os.path.exists(args.table)
    with open(args.table, "a") as table:
        if not exists:
            table.write(TABLE_HEADER)
        for row in new_rows:
            table.write("\t".join(row) + "\n")
    kinds = sum(1 for place in drawn if place in pools["control"])
    print(f"drew {len(new_rows)} rows ({kinds} in control logic) into {args.table}")


if __name__ == "__main__":
    main()
