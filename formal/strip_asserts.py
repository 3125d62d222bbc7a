#!/usr/bin/env python3
"""Copy RTL files with their concurrent assertions blanked out.

The Yosys SystemVerilog front end rejects implication and $onehot0 in the
RTL's own assertions, so the proofs read a copy in which every labelled
assert property statement and every deferred assert final statement is
replaced by spaces. Line numbers are kept, and every other line is copied
unchanged.
"""

import pathlib
import re
import sys

STATEMENT = re.compile(r"\b\w+\s*:\s*assert\s+property\s*\(|\bassert\s+final\s*\(")


def blank(text):
    out = list(text)
    position = 0
    while True:
        match = STATEMENT.search(text, position)
        if match is None:
            break
        depth = 0
        index = match.end() - 1
        while index < len(text):
            if text[index] == "(":
                depth += 1
            elif text[index] == ")":
                depth -= 1
                if depth == 0:
                    break
            index += 1
        end = text.index(";", index) + 1
        for at in range(match.start(), end):
            if out[at] != "\n":
                out[at] = " "
        position = end
    return "".join(out)


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: strip_asserts.py OUTDIR FILE...")
    outdir = pathlib.Path(sys.argv[1])
    outdir.mkdir(parents=True, exist_ok=True)
    for name in sys.argv[2:]:
        source = pathlib.Path(name)
        text = source.read_text()
        stripped = blank(text)
        if re.search(r"assert\s+(property|final)", stripped):
            sys.exit(f"strip_asserts.py: {name}: an unlabelled assert property is left")
        (outdir / source.name).write_text(stripped)


if __name__ == "__main__":
    main()
