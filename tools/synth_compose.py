#!/usr/bin/env python3
import argparse
import hashlib
import re
import sys
from pathlib import Path

MODULE_LINE = re.compile(r"^module (\S+)\(")
PARAM = re.compile(r"\.(\w+)\(([^()]*)\)")
NUMBER = re.compile(r"^\d*'[sS]?([hdbo])([0-9a-fA-F_]+)$")
RADIX = {"h": 16, "d": 10, "b": 2, "o": 8}


def box_pattern(parts):
    names = "|".join(re.escape(part) for part in parts)
    return re.compile(r"^(\s+)(" + names + r")\s+(?:#\((.*)\)\s+)?(\\\S+|\S+)(\s+\()\s*$")


def params_of(text):
    """Parameters of a box instance as the synthesis script takes them."""
    if not text:
        return ""
    return " ".join(f"{name}={value}" for name, value in PARAM.findall(text))


def value_tag(value):
    match = NUMBER.match(value)
    if match:
        return str(int(match.group(2).replace("_", ""), RADIX[match.group(1).lower()]))
    return hashlib.sha1(value.encode()).hexdigest()[:8]


def read_part(folder):
    module = (folder / "module").read_text().strip()
    params = (folder / "params").read_text().strip()
    return module, params, folder / f"{module}.v"


def variant_names(parts):
    """One module name per built parameter set. A module that is built with
    several sets is named by the parameters that differ between them."""
    sets = {}
    for module, params, _ in parts:
        sets.setdefault(module, []).append(params)
    names = {}
    for module, param_sets in sets.items():
        if len(param_sets) == 1:
            names[(module, param_sets[0])] = module
            continue
        values = [dict(item.split("=", 1) for item in params.split()) for params in param_sets]
        keys = sorted(set().union(*values))
        differing = [key for key in keys if len({value.get(key) for value in values}) > 1]
        for params, value in zip(param_sets, values):
            tag = "_".join(f"{key}{value_tag(value.get(key, ''))}" for key in differing)
            names[(module, params)] = f"{module}__{tag}"
    if len(set(names.values())) != len(names):
        sys.exit("synth_compose: two parameter sets of a module get the same name")
    return names


def list_boxes(netlist, parts):
    pattern = box_pattern(parts)
    found = []
    with open(netlist) as lines:
        for line in lines:
            match = pattern.match(line)
            if match:
                entry = (match.group(2), params_of(match.group(3)))
                if entry not in found:
                    found.append(entry)
    for module, params in found:
        print(f"{module}\t{params}")


def compose(output, folders, boxed):
    parts = [read_part(Path(folder)) for folder in folders]
    names = variant_names(parts)
    pattern = box_pattern(boxed)
    with open(output, "w") as out:
        for module, params, netlist in parts:
            with open(netlist) as lines:
                for line in lines:
                    match = MODULE_LINE.match(line)
                    if match:
                        if match.group(1) != module:
                            sys.exit(f"synth_compose: {netlist} defines {match.group(1)}, not {module}")
                        line = f"module {names[(module, params)]}(" + line[match.end():]
                    else:
                        match = pattern.match(line)
                        if match:
                            key = (match.group(2), params_of(match.group(3)))
                            if key not in names:
                                sys.exit(f"synth_compose: no part was built for {key[0]} {key[1]}")
                            line = f"{match.group(1)}{names[key]} {match.group(4)}{match.group(5)}\n"
                    out.write(line)


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)
    boxes = commands.add_parser("boxes")
    boxes.add_argument("netlist")
    boxes.add_argument("parts", nargs="+")
    join = commands.add_parser("compose")
    join.add_argument("--out", required=True)
    join.add_argument("--parts", required=True)
    join.add_argument("folders", nargs="+")
    args = parser.parse_args()
    if args.command == "boxes":
        list_boxes(args.netlist, args.parts)
    else:
        compose(args.out, args.folders, args.parts.split())


if __name__ == "__main__":
    main()
