#!/usr/bin/env python3
"""Print the first step at which each reach goal holds in a trace.

The trace is the counterexample of a cover task, whose only assertion is that
not every goal is seen. Steps count clock cycles from the first state, and
the goals are the bits of the kept goal vector (goal) in the reach_goals
instance. Where the
trace leaves a goal undefined in every step in which it could have held, the
goal is printed as held by the last step, which the engine's result shows.
The script fails when the trace or a goal is missing, or a goal is 0 in every
step.
"""

import re
import sys


def read_vcd(path):
    scopes = []
    signals = {}
    changes = []
    time = 0
    with open(path) as vcd:
        for line in vcd:
            words = line.split()
            if not words:
                continue
            if words[0] == "$scope":
                scopes.append(words[2])
            elif words[0] == "$upscope":
                scopes.pop()
            elif words[0] == "$var":
                width, code, name = int(words[2]), words[3], words[4]
                signals.setdefault(code, []).append((".".join(scopes + [name]), width))
            elif words[0].startswith("#"):
                time = int(words[0][1:])
            elif words[0][0] in "01xz" and len(words) == 1:
                changes.append((time, words[0][1:], words[0][0]))
            elif words[0][0] == "b" and len(words) == 2:
                changes.append((time, words[1], words[0][1:]))
    return signals, changes


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: cover_steps.py TRACE_VCD")
    signals, changes = read_vcd(sys.argv[1])

    def find(pattern):
        for code, names in signals.items():
            for name, width in names:
                if re.search(pattern, name):
                    return code, width
        sys.exit(f"cover_steps.py: no signal {pattern} in {sys.argv[1]}")

    goal_code, goals = find(r"u_reach\.goal$")
    reset_code, _ = find(r"^[^.]+\.rst_ni$")
    clock_code, _ = find(r"^[^.]+\.clk_i$")

    # A step is sampled at each rising clock edge, with the values just before it
    values = {goal_code: "0" * goals, reset_code: "0", clock_code: "0"}
    first = [None] * goals
    unknown = [False] * goals
    step = -1
    times = sorted({time for time, _, _ in changes})
    by_time = {}
    for time, code, value in changes:
        by_time.setdefault(time, []).append((code, value))
    for time in times:
        rising = False
        for code, value in by_time[time]:
            if code == clock_code and value == "1" and values[clock_code] != "1":
                rising = True
        if rising and time > 0:
            step += 1
            if values[reset_code] == "1":
                bits = values[goal_code].rjust(goals, "0")
                for index in range(goals):
                    if bits[goals - 1 - index] == "1" and first[index] is None:
                        first[index] = step
                    elif bits[goals - 1 - index] != "0":
                        unknown[index] = True
        for code, value in by_time[time]:
            if code in values:
                values[code] = value
    step += 1
    if values[reset_code] == "1":
        bits = values[goal_code].rjust(goals, "0")
        for index in range(goals):
            if bits[goals - 1 - index] == "1" and first[index] is None:
                first[index] = step
            elif bits[goals - 1 - index] != "0":
                unknown[index] = True
    missing = [index for index in range(goals) if first[index] is None and not unknown[index]]
    if missing:
        sys.exit(f"cover_steps.py: goals {missing} never hold")
    print(" ".join(f"{index}:{first[index]}" if first[index] is not None else f"{index}:<={step}"
                   for index in range(goals)))


if __name__ == "__main__":
    main()
