#!/usr/bin/env python3
"""Read a goals task: the first step of each reach goal, and no property failed.

A goals task keeps the proof's own assertions and one named assertion per
goal (reach_goals.g_goal[N].goal_a), and abc bmc3 -a solves every output to
the task's depth. The task passes when the engine ended normally after every
step of the depth, every goal output was asserted, which gives the first step
at which that goal can hold, and no other output was asserted. The script
prints the goals' steps in goal order, or a reason. sby itself reports such a
run as undecided, because it reads only the first failed output of bmc3.
"""

import json
import pathlib
import re
import sys

GOAL = re.compile(r"\bg_goal\[(\d+)\]\.goal_a$")
ASSERTED = re.compile(r"Output +(\d+) was asserted in frame +(\d+)")
FRAMES = re.compile(r"(?:after|No output asserted in) +(\d+) frames")


def output_names(model):
    witness = json.loads((model / "design_aiger.ywa").read_text())
    names = []
    for path in witness["asserts"]:
        names.append(".".join(part.lstrip("\\") for part in path))
    return names


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: goal_steps.py TASK_DIR")
    task = pathlib.Path(sys.argv[1])
    depth = int(re.search(r"^depth (\d+)$", (task / "config.sby").read_text(), re.M).group(1))
    names = output_names(task / "model")
    log = (task / "engine_0" / "logfile.txt").read_text()
    if "engine_0: finished (returncode=0)" not in (task / "logfile.txt").read_text():
        print("engine did not end normally")
        return 1

    asserted = {}
    frames = 0
    for line in log.splitlines():
        match = ASSERTED.search(line)
        if match:
            asserted[int(match.group(1))] = int(match.group(2))
        match = FRAMES.search(line)
        if match:
            frames = int(match.group(1))

    goals = {}
    for index, name in enumerate(names):
        match = GOAL.search(name)
        if match:
            goals[int(match.group(1))] = index
    if not goals or sorted(goals) != list(range(len(goals))):
        sys.exit(f"goal_steps.py: goal outputs missing in {task}")

    failed = [names[index] for index in asserted if GOAL.search(names[index]) is None]
    if failed:
        print(f"property failed: {', '.join(sorted(failed))}")
        return 1
    if frames < depth:
        print(f"engine ended after {frames} of {depth} steps")
        return 1
    missing = [str(goal + 1) for goal, index in sorted(goals.items()) if index not in asserted]
    if missing:
        print(f"goals {', '.join(missing)} not reached by step {depth - 1}")
        return 1
    print(", ".join(str(asserted[goals[goal]]) for goal in sorted(goals)))
    return 0


if __name__ == "__main__":
    sys.exit(main())
