#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the tree and run its unit tests.

A mutant is killed when its tests fail in simulation, by a check, an assertion
or the testbench's cycle watchdog. A build error or a wall-clock time-out is
not a kill. Only rows of the units listed in ci_units.txt run. A survivor
passes only when waivers.txt waives it (two rows at most) or proved.txt names
a proof of its equivalence that succeeds; any other survivor fails the run,
unless known.txt lists it as a known issue still waiting for a test or proof.
With --planted the rows of planted.tsv run instead, and each must be killed.
"""
import argparse
import concurrent.futures as cf
import csv
import os
import re
import shlex
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
HERE = os.path.join(ROOT, "dv", "mutants")


def read_list(name):
    path = os.path.join(HERE, name)
    items = {}
    if os.path.exists(path):
        for line in open(path):
            line = line.split("#", 1)[0].strip()
            if line:
                key, _, reason = line.partition(" ")
                items[key] = reason.strip()
    return items


def run_mutant(row, build, timeout, proof=None):
    out_of_proof = ""
    work = os.path.join(build, f"m{row['id']}")
    shutil.rmtree(work, ignore_errors=True)
    for part in ("rtl", "dv", "tools"):
        shutil.copytree(os.path.join(ROOT, part), os.path.join(work, part),
                        ignore=shutil.ignore_patterns("__pycache__"))
    target = os.path.join(work, row["file"])
    lines = open(target).read().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return row, "line gone", ""
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    open(target, "w").write("\n".join(lines))

    # A mutant that does not build is not counted. The simulator that runs
    # the tests checks the build, in seconds where Verilator takes a minute.
    lint = subprocess.run(shlex.split(os.environ["SIM_LINT"]) + ["-f", "rtl/ilc.f", "--top", "ilc_top"],
                          cwd=work, capture_output=True, text=True)
    if lint.returncode != 0:
        return row, "does not build", (lint.stdout + lint.stderr)[-2000:]

    # An equivalent mutant cannot fail a test, so a row with a proof that
    # succeeds needs no simulation. A failed proof leaves it to the tests.
    if proof:
        done = subprocess.run(shlex.split(proof), cwd=ROOT, capture_output=True, text=True)
        if done.returncode == 0:
            return row, "proved", ""
        out_of_proof = done.stdout[-300:]
    proc = subprocess.run([sys.executable, "dv/regress.py", "--filter", row["test"], "--sims", "p",
                           "--seeds", "all", "--first-fail", "--jobs", "2", "--timeout", str(timeout), "--build", os.path.join(work, "build")],
                          cwd=work, capture_output=True, text=True)
    out = proc.stdout
    # A test that ended with a failed check is a kill even when the runner
    # stopped later, for example killed for memory by a flood of error lines.
    # A simulator ended by a signal (negative exit), or a runner that stopped
    # before its summary line, decides nothing.
    fails = [l for l in out.splitlines() if l.startswith("FAIL ")]
    real = [l for l in fails if "wall-clock time-out" not in l and "build failed" not in l
            and ": exit -" not in l and "no exit status" not in l]
    if real:
        return row, "killed", real[0]
    finished = re.search(r"^\d+ passed, \d+ failed$", out, re.M) is not None
    if proc.returncode not in (0, 1) or not finished:
        return row, "not decided", out[-500:] + proc.stderr[-500:]
    if fails:
        return row, "not decided", fails[0]
    return row, "survived", out_of_proof if proof else out[-500:]


def run_and_clean(row, build, timeout, proof=None):
    """Run one row and drop its copy once decided, to bound the run's disk use."""
    result = run_mutant(row, build, timeout, proof)
    if result[1] != "not decided":
        shutil.rmtree(os.path.join(build, f"m{row['id']}"), ignore_errors=True)
    return result


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--build", default=os.path.join(ROOT, "build", "mutants"))
    ap.add_argument("--timeout", type=int, default=600)
    # Each row runs two simulations at once. The cores are those this process
    # may use, which taskset or a container can hold below the machine's.
    ap.add_argument("--jobs", type=int, default=max(1, len(os.sched_getaffinity(0)) // 2))
    ap.add_argument("--all", action="store_true", help="run every row, not only the CI units")
    ap.add_argument("--id", action="append", default=[], help="run only these rows")
    ap.add_argument("--planted", action="store_true", help="run the planted faults, none of which may survive")
    opts = ap.parse_args()

    table = os.path.join(HERE, "planted.tsv" if opts.planted else "table.tsv")
    if not os.path.exists(table):
        print(f"no table {table}")
        return 1
    rows = list(csv.DictReader((line for line in open(table) if not line.startswith("#")), delimiter="\t"))
    units = read_list("ci_units.txt")
    waived = read_list("waivers.txt")
    proved = read_list("proved.txt")
    known = read_list("known.txt")
    kind = "mutant"
    if opts.planted:
        kind = "planted fault"
        waived, proved, known = {}, {}, {}
    if len(waived) > 2:
        print(f"{len(waived)} waivers: at most two are allowed")
        return 1
    if not all(os.environ.get(name) for name in ("SIM_BATCH", "SIM_LINT")):
        print("SIM_BATCH or SIM_LINT is not set: run through make, which takes them from tools/")
        return 2
    chosen = [r for r in rows if opts.planted or opts.all or opts.id or r["unit"] in units]
    if opts.id:
        chosen = [r for r in chosen if r["id"] in opts.id]
    if not chosen:
        print("no planted fault chosen" if opts.planted else "no mutant row belongs to a unit listed in ci_units.txt")
        return 1

    opts.build = os.path.abspath(opts.build)
    os.makedirs(opts.build, exist_ok=True)
    bad = gone = known_left = 0
    counts = {"killed": 0, "proved": 0, "waived": 0}
    # Rows expected to survive run every test of their unit, so they start
    # first.
    chosen.sort(key=lambda r: r["id"] not in waived and r["id"] not in proved and r["id"] not in known)
    with cf.ThreadPoolExecutor(max_workers=opts.jobs) as pool:
        futs = [pool.submit(run_and_clean, r, opts.build, opts.timeout, proved.get(r["id"])) for r in chosen]
        for fut in cf.as_completed(futs):
            row, verdict, detail = fut.result()
            label = f"{kind} {row['id']} {row['file']}:{row['line']} '{row['old']}' -> '{row['new']}'"
            if verdict == "killed":
                counts["killed"] += 1
                print(f"KILLED {label}\n  {detail.strip()[:200]}")
            elif verdict == "survived" and row["id"] in waived:
                counts["waived"] += 1
                print(f"SURVIVED (waived: {waived[row['id']]}) {label}")
            elif verdict == "proved":
                counts["proved"] += 1
                print(f"PROVED EQUIVALENT ({proved[row['id']]}) {label}")
            elif verdict == "survived" and row["id"] in proved:
                bad += 1
                print(f"SURVIVED, PROOF FAILED ({proved[row['id']]}) {label}\n  {detail.strip()[-300:]}")
            elif verdict == "survived" and row["id"] in known:
                known_left += 1
                print(f"SURVIVED (known issue: {known[row['id']]}) {label}")
            elif verdict in ("line gone", "does not build"):
                # The row must leave the table with a note, or follow its
                # line, so a stale row fails the run until it is handled.
                gone += 1
                print(f"{verdict.upper()}, row to follow its line or leave the table: {label}")
            else:
                bad += 1
                print(f"{verdict.upper()} {label}\n  {detail.strip()[:400]}")
    passed = len(chosen) - bad - gone - known_left
    if known_left:
        print(f"{known_left} survivors listed as known issues in known.txt")
    if gone:
        print(f"{gone} rows whose line is gone or that do not build")
    print(f"{kind}s: {len(chosen)} rows, {counts['killed']} killed, {counts['proved']} proved equivalent, "
          f"{counts['waived']} waived")
    print(f"{kind}s: {passed} passed, {bad + gone} failed")
    return 0 if bad == 0 and gone == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
