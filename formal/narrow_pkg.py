#!/usr/bin/env python3
"""Write the package of the narrow proofs: two partitions unless given, 64-bit lines.

Every width of the RTL follows from the package, so the same units elaborate
with fewer partitions and a narrower data path. With --line-bytes 8 the line
shrinks to one 8-byte beat as well, for the port proof, whose byte lanes
follow the line. With --addr-width the physical address narrows, for the
whole-slice proofs, whose harnesses keep every line address within a few low
bits and the top bit. Each changed line must be found exactly once, or the
script fails.
"""

import argparse
import pathlib
import sys

CHANGES = {
    "  localparam int unsigned NumParts = 16;\n": "  localparam int unsigned NumParts = {parts};\n",
    "  localparam int unsigned DataW = 512;\n": "  localparam int unsigned DataW = 64;\n",
    "  localparam int unsigned WordsPerLine = 8;  // 64-bit SECDED words\n":
        "  localparam int unsigned WordsPerLine = 1;  // 64-bit SECDED words\n",
}

LINE_OFFSET = {
    "  localparam int unsigned LineOffW = 6;\n": "  localparam int unsigned LineOffW = 3;\n",
}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("package")
    parser.add_argument("output")
    parser.add_argument("parts", nargs="?", type=int, default=2)
    parser.add_argument("--line-bytes", type=int, choices=(8, 64), default=64)
    parser.add_argument("--addr-width", type=int, choices=range(38, 49), default=48)
    args = parser.parse_args()
    changes = dict(CHANGES)
    if args.line_bytes == 8:
        changes.update(LINE_OFFSET)
    if args.addr_width != 48:
        changes["  localparam int unsigned AddrW = 48;\n"] = f"  localparam int unsigned AddrW = {args.addr_width};\n"
    text = pathlib.Path(args.package).read_text()
    for old, new in changes.items():
        if text.count(old) != 1:
            sys.exit(f"narrow_pkg.py: expected one line {old.strip()!r}")
        text = text.replace(old, new.replace("{parts}", str(args.parts)))
    pathlib.Path(args.output).write_text(text)


if __name__ == "__main__":
    main()
