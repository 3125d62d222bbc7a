#!/usr/bin/env python3
import sys

from scipy.stats import chisquare

NAME = "chisq_victims"


def main():
    global NAME
    if len(sys.argv) not in (2, 3):
        print(f"FAIL {NAME}: usage: chisq_victims.py VICTIMS [NAME]")
        return 1
    path = sys.argv[1]
    if len(sys.argv) == 3:
        NAME = sys.argv[2]
    lines = 0
    counts = []
    try:
        with open(path) as victims:
            for number, text in enumerate(victims, 1):
                fields = text.split()
                if number == 1:
                    if len(fields) != 2 or fields[0] != "lines" or int(fields[1]) < 2:
                        print(f"FAIL {NAME}: header of {path} unparsed: {text.strip()!r}")
                        return 1
                    lines = int(fields[1])
                    counts = [0] * lines
                    continue
                if len(fields) != 2:
                    print(f"FAIL {NAME}: line {number} of {path} unparsed: {text.strip()!r}")
                    return 1
                position = int(fields[1])
                if not 0 <= position < lines:
                    print(f"FAIL {NAME}: position {position} outside 0..{lines - 1}")
                    return 1
                counts[position] += 1
    except OSError as error:
        print(f"FAIL {NAME}: {error}")
        return 1
    if lines == 0:
        print(f"FAIL {NAME}: {path} is empty")
        return 1
    total = sum(counts)
    if total < 5 * lines:
        print(f"FAIL {NAME}: {total} victims, at least {5 * lines} needed for {lines} bins")
        return 1
    statistic, p_value = chisquare(counts)
    print(f"FIGURE {NAME}: {total} victims in {lines} positions, "
          f"chi-square {statistic:.2f}, p = {p_value:.4f} (reject below 0.01)")
    if p_value < 0.01:
        print(f"FAIL {NAME}: uniformity rejected at the 1% level (p = {p_value:.4f})")
        return 1
    print(f"PASS {NAME}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
