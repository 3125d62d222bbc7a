#!/usr/bin/env python3
"""Write the package of the narrow proofs: two partitions unless given, 64-bit lines.

Every width of the RTL follows from the package, so the same units elaborate
with fewer partitions and a narrower data path. Each changed line must be
found exactly once, or the script fails.
"""

import pathlib
import sys

CHANGES = {
    "  localparam int unsigned NumParts = 16;\n": "  localparam int unsigned NumParts = {parts};\n",
    "  localparam int unsigned DataW = 512;\n": "  localparam int unsigned DataW = 64;\n",
    "  localparam int unsigned WordsPerLine = 8;  // 64-bit SECDED words\n":
        "  localparam int unsigned WordsPerLine = 1;  // 64-bit SECDED words\n",
}


def main():
    if len(sys.argv) not in (3, 4):
        sys.exit("usage: narrow_pkg.py CB_PKG OUTPUT [PARTITIONS]")
    parts = int(sys.argv[3]) if len(sys.argv) == 4 else 2
    text = pathlib.Path(sys.argv[1]).read_text()
    for old, new in CHANGES.items():
        if text.count(old) != 1:
            sys.exit(f"narrow_pkg.py: expected one line {old.strip()!r}")
        text = text.replace(old, new.replace("{parts}", str(parts)))
    pathlib.Path(sys.argv[2]).write_text(text)


if __name__ == "__main__":
    main()
