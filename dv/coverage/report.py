#!/usr/bin/env python3

import argparse
import os
import re
import sys

# A point of Verilator's database is one line of the form C '<fields>' <count>, with
# the fields separated by \x01 and each name from its value by \x02.
POINT = re.compile(r"^C '(.*)' (\d+)$")
PRAGMA_OFF = re.compile(r"//\s*verilator\s+coverage_off")
PRAGMA_ON = re.compile(r"//\s*verilator\s+coverage_on")
FUNCTION = re.compile(r"\b(?:function|task)\s+(?:automatic\s+|static\s+)?(?:.*?\s)?(\w+)\s*\(")


def fail(problems, text):
    problems.append(text)


def read_exclusions(path, problems):
    regions = {}
    points = {}
    if not os.path.isfile(path):
        fail(problems, f"exclusion file {path} is missing")
        return regions, points
    for number, line in enumerate(open(path), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.rstrip("\n").split("\t")
        if len(fields) != 3 or not fields[2].strip():
            fail(problems, f"{path}:{number}: needs kind, name and reason, separated by tabs")
            continue
        kind, name, reason = fields
        if kind == "region":
            regions[name] = reason.strip()
        elif kind == "point":
            points[name] = reason.strip()
        else:
            fail(problems, f"{path}:{number}: unknown kind {kind}")
    return regions, points


def pragma_regions(root, problems):
    """Names each coverage_off region of rtl/ as file:first-function."""
    found = []
    for folder, _, names in os.walk(os.path.join(root, "rtl")):
        for name in sorted(names):
            if not name.endswith(".sv"):
                continue
            path = os.path.join(folder, name)
            relative = os.path.relpath(path, root)
            inside = None
            for number, line in enumerate(open(path, errors="replace"), 1):
                if PRAGMA_OFF.search(line):
                    inside = []
                elif PRAGMA_ON.search(line) and inside is not None:
                    functions = FUNCTION.findall("\n".join(inside))
                    if not functions:
                        fail(problems, f"{relative}:{number}: excluded region holds no function")
                    else:
                        found.append(f"{relative}:{functions[0]}")
                    inside = None
                elif inside is not None:
                    inside.append(re.sub(r"//.*", "", line))
            if inside is not None:
                fail(problems, f"{relative}: coverage_off without coverage_on")
    return found


def span_lines(span, first):
    lines = set()
    for part in (span or str(first)).split(","):
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


def read_points(paths, root, problems):
    """Sums every point over tests and instances, keyed by its place in the source."""
    code = {}
    covers = {}
    for path in paths:
        base = os.path.dirname(os.path.abspath(path))
        with open(path, errors="replace") as handle:
            header = handle.readline()
            if not header.startswith("# SystemC::Coverage"):
                fail(problems, f"{path}: not a coverage database")
                continue
            for number, line in enumerate(handle, 2):
                match = POINT.match(line.rstrip("\n"))
                if not match:
                    fail(problems, f"{path}:{number}: line not read")
                    continue
                fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")[1:])
                count = int(match.group(2))
                kind = fields.get("t")
                if kind == "user":
                    name = re.sub(r"__BRA__(.*?)__KET__", r"[\1]", fields["h"]).replace("__DOT__", ".")
                    covers[name] = covers.get(name, 0) + count
                    continue
                source = fields["f"]
                if not os.path.isabs(source):
                    source = os.path.join(root if os.path.exists(os.path.join(root, source)) else base,
                                          source)
                source = os.path.relpath(os.path.realpath(source), root)
                if not source.startswith("rtl" + os.sep) or kind not in ("line", "branch"):
                    continue
                key = (source, kind, int(fields["l"]), fields.get("n", ""), fields.get("o", ""),
                       fields.get("S", ""))
                code[key] = code.get(key, 0) + count
    return code, covers


def main():
    parser = argparse.ArgumentParser(
        description="Sums the line and branch coverage of rtl/ and the cover points.")
    parser.add_argument("--root", default=".")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.txt")
    parser.add_argument("--minimum", type=float, default=90.0)
    parser.add_argument("--summary", required=True)
    parser.add_argument("data", nargs="*")
    args = parser.parse_args()
    root = os.path.realpath(args.root)
    problems = []

    # EXCLUSIONS
    regions, waived_points = read_exclusions(args.exclusions, problems)
    found = pragma_regions(root, problems)
    for region in found:
        if region not in regions:
            fail(problems, f"excluded region {region} has no reason in {args.exclusions}")
    for region in regions:
        if region not in found:
            fail(problems, f"{args.exclusions} names {region}, which is not excluded in rtl/")

    # POINTS
    if not args.data:
        fail(problems, "no coverage data")
    code, covers = read_points(args.data, root, problems)
    lines = {}
    branches = {}
    for (source, kind, line, column, comment, span), count in code.items():
        for number in span_lines(span, line):
            lines[(source, number)] = lines.get((source, number), 0) + count
        if kind == "branch":
            key = (source, line, column, comment)
            branches[key] = branches.get(key, 0) + count
    if not lines or not branches:
        fail(problems, "no line or branch of rtl/ in the coverage data")

    # SUMMARY
    report = []
    figures = []
    for label, table in (("lines", lines), ("branches", branches)):
        hit = sum(1 for count in table.values() if count)
        share = 100.0 * hit / len(table) if table else 0.0
        figures.append((label, share))
        report.append(f"{label:<9} {hit:>7} of {len(table):>7}  {share:6.2f}%")
        if share < args.minimum:
            fail(problems, f"{label} {share:.2f}% is under {args.minimum:g}%")
    files = sorted({source for source, _ in lines})
    report.append(f"files     {len(files):>7}")
    report.append("")
    report.append("Unhit lines by file")
    for source in files:
        missed = sorted(number for (name, number), count in lines.items()
                        if name == source and not count)
        if missed:
            report.append(f"  {source}: {len(missed)}")
    report.append("")
    report.append("Files of rtl/ without a line or branch point")
    for folder, _, names in sorted(os.walk(os.path.join(root, "rtl"))):
        for name in sorted(names):
            source = os.path.relpath(os.path.join(folder, name), root)
            if name.endswith(".sv") and source not in files:
                report.append(f"  {source}")
    report.append("")
    report.append("Cover points")
    if not covers:
        fail(problems, "no cover point in the coverage data")
    for name in sorted(covers):
        count = covers[name]
        note = ""
        if not count and name in waived_points:
            note = f"  never hit, waived: {waived_points[name]}"
        elif not count:
            note = "  never hit"
            fail(problems, f"cover point {name} was never hit")
        report.append(f"  {name:<60} {count:>10}{note}")
    for name in waived_points:
        if name not in covers:
            fail(problems, f"{args.exclusions} waives {name}, which is not a cover point")
    report.append("")
    report.append("Exclusions")
    for region in found:
        report.append(f"  {region}: {regions.get(region, 'no reason given')}")

    with open(args.summary, "w") as handle:
        handle.write("\n".join(report) + "\n")
    print("\n".join(report))
    for problem in problems:
        print(f"FAIL coverage: {problem}")
    if problems:
        sys.exit(1)
    hit_points = sum(1 for count in covers.values() if count)
    print(f"PASS coverage: {figures[0][1]:.2f}% of lines and {figures[1][1]:.2f}% of branches "
          f"of rtl/, {hit_points} of {len(covers)} cover points hit")


if __name__ == "__main__":
    main()
