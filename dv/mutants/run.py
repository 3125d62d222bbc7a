#!/usr/bin/env python3

import argparse
import concurrent.futures
import os
import re
import shutil
import signal
import subprocess
import sys
import tempfile
import time

SKIPPED = {".git", "build"}
# A row whose test is "eqy:FILE" is a proof that the fault changes no output. Its
# gold and gate are the RTL before and after the fault, read from copies whose
# concurrent assertions are blanked, in the folders gold/ and gate/ beside FILE.
PROOF_PREFIX = "eqy:"
PROOF_PASS = "DONE (PASS, rc=0)"
# A row whose test is "waived: REASON" runs nothing. It is reported with its reason
# and counts neither way, as long as its old text is still there.
WAIVER_PREFIX = "waived:"
STRIP = "formal/strip_asserts.py"
# Edits above a row's line move it, so the old text is looked for this many lines
# either side of the line it was drawn on.
DRIFT = 20
# Only a check of the test kills: its FAIL line, which the cycle watchdog prints
# too, or a failed assertion after the simulation has started. A build error or a
# time-out is no kill.
RUN_MARK = "RUN "
# A top-level run ends with a FAIL line of its own when the simulator stopped without a
# verdict, which is no check of the test either.
NO_VERDICT = re.compile(r"^FAIL \S+: no result line\b.*$", re.M)
KILL_PATTERNS = [
    re.compile(r"^FAIL\b", re.M),
    re.compile(r"Assertion failed|assertion .*fail|failed assertion", re.I | re.M),
]


def read_table(path):
    rows = []
    for line in open(path):
        if line.startswith("#") or line.startswith("id\t") or not line.strip():
            continue
        fields = line.rstrip("\n").split("\t")
        if len(fields) != 7:
            sys.exit(f"run.py: {path}: a row needs 7 fields: {line!r}")
        rows.append(dict(zip(["id", "unit", "file", "line", "old", "new", "test"], fields)))
    return rows


def read_tests(path):
    tests = {}
    for line in open(path):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        name, command = line.strip().split(None, 1)
        tests[name] = command
    return tests


def apply_fault(tree, row):
    """Puts the row's new text on the line that holds its old text, the drawn line or
    failing that the nearest one within DRIFT lines; returns that line, or None when
    there is none or two lie equally near."""
    path = os.path.join(tree, row["file"])
    lines = open(path).read().split("\n")
    drawn = int(row["line"]) - 1
    holds = [index for index in range(max(0, drawn - DRIFT), min(len(lines), drawn + DRIFT + 1))
             if re.sub(r"//.*", "", lines[index]).strip() == row["old"]]
    if not holds:
        return None
    nearest = min(abs(index - drawn) for index in holds)
    closest = [index for index in holds if abs(index - drawn) == nearest]
    if len(closest) != 1:
        return None
    index = closest[0]
    text = lines[index]
    indent = text[: len(text) - len(text.lstrip())]
    lines[index] = indent + row["new"]
    open(path, "w").write("\n".join(lines))
    return index + 1


def run_row(row, tests, out, timeouts, repo, keep):
    """Returns (killed, how, seconds), and removes the copy unless asked to keep it."""
    tree = os.path.join(out, row["id"])
    start = time.monotonic()
    try:
        return check_row(row, tests, out, timeouts, repo, tree) + (round(time.monotonic() - start),)
    finally:
        if not keep:
            shutil.rmtree(tree, ignore_errors=True)


def prove_row(row, out, timeout, repo, tree):
    """Runs the row's equivalence proof on the faulty copy; True only on a proof."""
    script = row["test"][len(PROOF_PREFIX):]
    if not os.path.isfile(os.path.join(repo, script)):
        return False, f"proof {script} not found"
    work = os.path.join(tree, "build", "equiv")
    os.makedirs(work)
    for side, source in (("gold", repo), ("gate", tree)):
        files = [os.path.join(source, path) for path in rtl_files(source)]
        result = subprocess.run([sys.executable, os.path.join(repo, STRIP),
                                 os.path.join(work, side)] + files,
                                stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
        if result.returncode != 0:
            return False, f"assertions not stripped: {result.stdout.strip()[:100]}"
    for name in os.listdir(os.path.dirname(os.path.join(repo, script))):
        shutil.copy2(os.path.join(repo, os.path.dirname(script), name), work)
    env = dict(os.environ, TMPDIR="/tmp")
    log_path = os.path.join(out, f"{row['id']}.log")
    # eqy starts its own solvers, so a time-out ends its whole process group.
    with open(log_path, "w") as log:
        try:
            process = subprocess.Popen(["eqy", "-f", os.path.basename(script)], cwd=work,
                                       env=env, stdout=log, stderr=subprocess.STDOUT,
                                       stdin=subprocess.DEVNULL, start_new_session=True)
        except FileNotFoundError:
            return False, "eqy is not installed"
        try:
            status = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return False, f"proof undecided after {timeout} s"
    text = open(log_path, errors="replace").read()
    if status == 0 and PROOF_PASS in text:
        return True, f"proved equivalent by {script}"
    return False, f"not proved equivalent (eqy exit {status}), see {log_path}"


def rtl_files(root):
    found = []
    for folder, _, names in os.walk(os.path.join(root, "rtl")):
        found += [os.path.relpath(os.path.join(folder, name), root)
                  for name in names if name.endswith(".sv")]
    return sorted(found)


def check_row(row, tests, out, timeouts, repo, tree):
    timeout, proof_timeout = timeouts
    shutil.rmtree(tree, ignore_errors=True)
    os.makedirs(tree)
    for item in sorted(set(os.listdir(repo)) - SKIPPED):
        source = os.path.join(repo, item)
        if os.path.isdir(source):
            shutil.copytree(source, os.path.join(tree, item), symlinks=True)
        elif os.path.exists(source):
            shutil.copy2(source, os.path.join(tree, item))
    proof = row["test"].startswith(PROOF_PREFIX)
    if not proof and row["test"] not in tests:
        return False, f"test {row['test']} is not in the test list"
    if apply_fault(tree, row) is None:
        return False, f"{row['file']}:{row['line']} no longer holds the old text"
    if proof:
        return prove_row(row, out, proof_timeout, repo, tree)

    env = dict(os.environ)
    for name in ("MAKEFLAGS", "MAKELEVEL", "MFLAGS", "RESULTS"):
        env.pop(name, None)
    env["OUT"] = os.path.join(tree, "build")
    env["TEST"] = row["test"]
    env.setdefault("CCACHE_DIR", os.path.join(out, "ccache"))
    log_path = os.path.join(out, f"{row['id']}.log")
    with open(log_path, "w") as log:
        try:
            result = subprocess.run(["bash", "-c", tests[row["test"]]], cwd=tree, env=env,
                                    stdout=log, stderr=subprocess.STDOUT,
                                    stdin=subprocess.DEVNULL, timeout=timeout)
            status = result.returncode
        except subprocess.TimeoutExpired:
            return False, f"time-out after {timeout} s (not a kill)"
    text = open(log_path, errors="replace").read()
    started = re.search(r"^" + RUN_MARK, text, re.M)
    if not started:
        return False, f"does not build (exit {status}), see {log_path}"
    after_start = NO_VERDICT.sub("", text[started.start():])
    for pattern in KILL_PATTERNS:
        match = pattern.search(after_start)
        if match:
            line = after_start[match.start():].split("\n", 1)[0]
            return True, line.strip()[:120]
    if re.search(r"^NOBUILD ", text, re.M):
        return False, f"does not build, see {log_path}"
    if status != 0:
        return False, f"test exited {status} without a check failing, see {log_path}"
    return False, "survived"


def main():
    parser = argparse.ArgumentParser(
        description="Runs each mutant of the named units on a copy of the repository.")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--tests", default="dv/tests/tests.list")
    parser.add_argument("--units", required=True)
    parser.add_argument("--out", default="build/mutants")
    parser.add_argument("--timeout", type=int, default=300)
    parser.add_argument("--proof-timeout", type=int, default=2400)
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--keep", action="store_true", help="keep each mutant's copy")
    parser.add_argument("--defer", default="",
                        help="rows whose proof runs only in make mutants, reported as DEFERRED")
    args = parser.parse_args()

    repo = os.getcwd()
    out = os.path.abspath(args.out)
    os.makedirs(out, exist_ok=True)
    if not os.path.exists(args.table):
        print(f"FAIL mutants: {args.table} not found")
        sys.exit(1)
    units = set(args.units.replace(",", " ").split())
    rows = [row for row in read_table(args.table) if row["unit"] in units]
    waived = [row for row in rows if row["test"].startswith(WAIVER_PREFIX)]
    rows = [row for row in rows if row not in waived]
    deferred = [row for row in rows if row["id"] in args.defer.replace(",", " ").split()
                and row["test"].startswith(PROOF_PREFIX)]
    rows = [row for row in rows if row not in deferred]
    tests = read_tests(args.tests)
    results = os.environ.get("RESULTS")

    killed = survived = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        outcomes = pool.map(
            lambda row: run_row(row, tests, out, (args.timeout, args.proof_timeout), repo, args.keep),
            rows)
        for row, (was_killed, how, seconds) in zip(rows, outcomes):
            if was_killed and row["test"].startswith(PROOF_PREFIX):
                verdict = f"PASS mutant.{row['id']} ({row['unit']}, {how})"
                killed += 1
            elif was_killed:
                verdict = (f"PASS mutant.{row['id']} ({row['unit']}, killed by {row['test']}: "
                           f"{how})")
                killed += 1
            else:
                verdict = f"FAIL mutant.{row['id']}: {row['unit']}, {how}"
                survived += 1
            verdict += f" ({seconds} s)"
            print(verdict, flush=True)
            if results:
                with open(results, "a") as handle:
                    handle.write(verdict + "\n")
    for row in waived:
        reason = row["test"][len(WAIVER_PREFIX):].strip()
        with tempfile.TemporaryDirectory() as tree:
            os.makedirs(os.path.join(tree, os.path.dirname(row["file"])))
            shutil.copy2(os.path.join(repo, row["file"]), os.path.join(tree, row["file"]))
            present = apply_fault(tree, row) is not None
        if present:
            verdict = f"WAIVED mutant.{row['id']} ({row['unit']}): {reason}"
        else:
            verdict = f"FAIL mutant.{row['id']}: {row['unit']}, waived but its old text is gone"
            survived += 1
        print(verdict, flush=True)
        if results:
            with open(results, "a") as handle:
                handle.write(verdict + "\n")
    for row in deferred:
        verdict = (f"DEFERRED mutant.{row['id']} ({row['unit']}): its proof "
                   f"{row['test'][len(PROOF_PREFIX):]} runs only in make mutants")
        print(verdict, flush=True)
        if results:
            with open(results, "a") as handle:
                handle.write(verdict + "\n")
    if not rows and not waived and not deferred:
        verdict = f"FAIL mutants: no rows for {' '.join(sorted(units))}"
        print(verdict)
        if results:
            with open(results, "a") as handle:
                handle.write(verdict + "\n")
    if not results:
        if waived:
            print(f"{len(waived)} waived")
        print(f"{killed} passed, {survived} failed")
    sys.exit(0 if (rows or waived) and survived == 0 else 1)


if __name__ == "__main__":
    main()
