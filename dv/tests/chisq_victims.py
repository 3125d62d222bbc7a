#!/usr/bin/env python3
import sys

from scipy.stats import chisquare

NAME = "chisq_victims"
LEVEL = 0.01  # shared by the slices sampled


def read_victims(path):
    lines = 0
    counts = {}
    with open(path) as victims:
        for number, text in enumerate(victims, 1):
            fields = text.split()
            if number == 1:
                if len(fields) != 2 or fields[0] != "lines" or int(fields[1]) < 2:
                    raise ValueError(f"header of {path} unparsed: {text.strip()!r}")
                lines = int(fields[1])
                continue
            if len(fields) != 2:
                raise ValueError(f"line {number} of {path} unparsed: {text.strip()!r}")
            slice_number, position = int(fields[0]), int(fields[1])
            if not 0 <= position < lines:
                raise ValueError(f"position {position} outside 0..{lines - 1}")
            counts.setdefault(slice_number, [0] * lines)[position] += 1
    return lines, counts


def main():
    global NAME
    if len(sys.argv) not in (2, 3):
        print(f"FAIL {NAME}: usage: chisq_victims.py VICTIMS [NAME]")
        return 1
    path = sys.argv[1]
    if len(sys.argv) == 3:
        NAME = sys.argv[2]
    try:
        lines, counts = read_victims(path)
    except (OSError, ValueError) as error:
        print(f"FAIL {NAME}: {error}")
        return 1
    if lines == 0 or not counts:
        print(f"FAIL {NAME}: {path} holds no victims")
        return 1

    # Each slice is tested on its own at an equal share of the level
    level = LEVEL / len(counts)
    failed = False
    for slice_number in sorted(counts):
        bins = counts[slice_number]
        total = sum(bins)
        if total < 5 * lines:
            print(f"FAIL {NAME}: slice {slice_number} has {total} victims, "
                  f"at least {5 * lines} needed for {lines} bins")
            return 1
        statistic, p_value = chisquare(bins)
        print(f"FIGURE {NAME}: slice {slice_number}: {total} victims in {lines} positions, "
              f"chi-square {statistic:.2f}, p = {p_value:.4f} (reject below {level:.4f})")
        if p_value < level:
            print(f"FAIL {NAME}: uniformity rejected in slice {slice_number} (p = {p_value:.4f})")
            failed = True
    if failed:
        return 1
    print(f"PASS {NAME}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
