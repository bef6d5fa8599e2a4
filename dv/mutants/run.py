#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the tree and run its killing test.

A row names the one test that kills it, by its whole name, and only that
test's first seed runs, in the simulator unless the row's sim column says v.
A mutant is killed when that run fails by a check, an assertion or the
testbench's cycle watchdog. A build error or a wall-clock time-out is not a
kill, and a row whose test no longer kills it fails the run. Rows listed in
waivers.txt (two at most), proved.txt or known.txt are expected to survive.
Their test column is a pattern, and a proved row runs it only when its proof
fails. Only rows of the units listed in ci_units.txt run. With --planted the
rows of planted.tsv run instead, and each must be killed.

With --measure the chosen rows run their unit's tests one at a time, first
seeds in the simulator, cheapest first by dv/run_times.txt, until one kills
the mutant, and the top-level tests after them with --top. The killing test
and the seconds of its run are printed, and written to the table with
--write.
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


def regress(work, pattern, sim, seeds, timeout, times=None):
    """Run the tests matching pattern in the copy, one at a time, cheapest
    first, up to the first failed run."""
    cmd = [sys.executable, "dv/regress.py", "--filter", pattern, "--sims", sim, "--seeds", seeds,
           "--first-fail", "--jobs", "1", "--timeout", str(timeout), "--build", os.path.join(work, "build")]
    if times:
        cmd += ["--times", times]
    return subprocess.run(cmd, cwd=work, capture_output=True, text=True)


def judge(proc):
    """Verdict of a regression of the copy and the line that decides it."""
    out = proc.stdout
    # A test that ended with a failed check is a kill even when the runner
    # stopped later, for example killed for memory by a flood of error lines.
    # A simulator ended by a signal (negative exit), or a runner that stopped
    # before its summary line, decides nothing.
    fails = [l for l in out.splitlines() if l.startswith("FAIL ")]
    real = [l for l in fails if "wall-clock time-out" not in l and "build failed" not in l
            and ": exit -" not in l and "no exit status" not in l]
    if real:
        return "killed", real[0]
    finished = re.search(r"^\d+ passed, \d+ failed$", out, re.M) is not None
    if proc.returncode not in (0, 1) or not finished:
        return "not decided", out[-500:] + proc.stderr[-500:]
    if fails:
        return "not decided", fails[0]
    if re.search(r"^0 passed, 0 failed$", out, re.M):
        return "not decided", "no test ran"
    return "survived", out[-500:]


def apply_mutant(row, build):
    """Copy the tree, change the row's line and check that the copy builds.
    Returns the copy's folder, or None with the verdict and its detail."""
    work = os.path.join(build, f"m{row['id']}")
    shutil.rmtree(work, ignore_errors=True)
    for part in ("rtl", "dv", "tools"):
        shutil.copytree(os.path.join(ROOT, part), os.path.join(work, part),
                        ignore=shutil.ignore_patterns("__pycache__"))
    target = os.path.join(work, row["file"])
    lines = open(target).read().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return None, "line gone", ""
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    open(target, "w").write("\n".join(lines))

    # A mutant that does not build is not counted. The simulator that runs
    # the tests checks the build, in seconds where Verilator takes a minute.
    lint = subprocess.run(shlex.split(os.environ["SIM_LINT"]) + ["-f", "rtl/ilc.f", "--top", "ilc_top"],
                          cwd=work, capture_output=True, text=True)
    if lint.returncode != 0:
        return None, "does not build", (lint.stdout + lint.stderr)[-2000:]
    return work, "", ""


def run_mutant(row, build, timeout, survivor, proof=None):
    out_of_proof = ""
    work, verdict, detail = apply_mutant(row, build)
    if work is None:
        return row, verdict, detail

    # An equivalent mutant cannot fail a test, so a row with a proof that
    # succeeds needs no simulation. A failed proof leaves it to the tests.
    if proof:
        done = subprocess.run(shlex.split(proof), cwd=ROOT, capture_output=True, text=True)
        if done.returncode == 0:
            return row, "proved", ""
        out_of_proof = done.stdout[-300:]
    if survivor:
        proc = regress(work, row["test"], "p", "all", timeout)
    else:
        if not row["test"] or row["test"] == "-":
            return row, "no test", ""
        proc = regress(work, "^" + re.escape(row["test"]) + "$", row.get("sim") or "p", "first", timeout)
    verdict, detail = judge(proc)
    if verdict == "survived" and proof:
        detail = out_of_proof
    return row, verdict, detail


def measure(row, build, timeout, top):
    """The cheapest test that kills the row, and the seconds of its run."""
    work, verdict, detail = apply_mutant(row, build)
    if work is None:
        return row, verdict, detail, None, None
    patterns = [r"^unit\." + re.escape(row["unit"]) + r"\."] + ([r"^top\."] if top else [])
    for pattern in patterns:
        times = os.path.join(work, "times.txt")
        verdict, detail = judge(regress(work, pattern, "p", "first", timeout, times))
        if verdict != "killed":
            continue
        name = re.match(r"FAIL (\S+) seed", detail).group(1)
        seconds = None
        for line in open(times):
            words = line.split()
            if len(words) == 4 and words[0] == "p" and words[1] == name:
                seconds = float(words[3])
        return row, verdict, detail, name, seconds
    return row, verdict, detail, None, None


def run_and_clean(action, row, build, *args):
    """Run one row and drop its copy once decided, to bound the run's disk use."""
    result = action(row, build, *args)
    if result[1] != "not decided":
        shutil.rmtree(os.path.join(build, f"m{row['id']}"), ignore_errors=True)
    return result


def write_table(path, rows, found):
    """Write the measured killing tests into the table."""
    raw = open(path, newline="").read()
    ending = "\r\n" if "\r\n" in raw else "\n"
    text = raw.replace("\r\n", "\n").split("\n")
    comments = [t for t in text if t.startswith("#")]
    fields = list(csv.DictReader([t for t in text if t and not t.startswith("#")], delimiter="\t").fieldnames)
    for row in rows:
        if row["id"] in found:
            row["test"], row["sim"], row["seconds"] = found[row["id"]]
    with open(path, "w", newline="") as out:
        for comment in comments:
            out.write(comment + ending)
        writer = csv.DictWriter(out, fieldnames=fields, delimiter="\t", lineterminator=ending)
        writer.writeheader()
        writer.writerows(rows)


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--build", default=os.path.join(ROOT, "build", "mutants"))
    ap.add_argument("--timeout", type=int, default=600)
    # Each row runs one simulation at a time. The cores are those this
    # process may use, which taskset or a container can hold below the
    # machine's.
    ap.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    ap.add_argument("--all", action="store_true", help="run every row, not only the CI units")
    ap.add_argument("--id", action="append", default=[], help="run only these rows")
    ap.add_argument("--planted", action="store_true", help="run the planted faults, none of which may survive")
    ap.add_argument("--measure", action="store_true", help="find the cheapest killing test of each chosen row")
    ap.add_argument("--top", action="store_true", help="with --measure, try the top-level tests after the unit's")
    ap.add_argument("--write", action="store_true", help="with --measure, write the killing tests into the table")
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

    if opts.measure:
        found = {}
        with cf.ThreadPoolExecutor(max_workers=opts.jobs) as pool:
            futs = [pool.submit(run_and_clean, measure, r, opts.build, opts.timeout, opts.top) for r in chosen]
            for fut in cf.as_completed(futs):
                row, verdict, detail, name, seconds = fut.result()
                label = f"{kind} {row['id']} {row['file']}:{row['line']}"
                if name:
                    found[row["id"]] = (name, "p", f"{seconds:.1f}" if seconds is not None else "")
                    print(f"KILLED BY {name} in {seconds} s: {label}", flush=True)
                else:
                    print(f"{verdict.upper()} {label}\n  {detail.strip()[-400:]}", flush=True)
        if opts.write and found:
            write_table(table, rows, found)
        print(f"{len(found)} of {len(chosen)} rows have a killing test")
        return 0 if len(found) == len(chosen) else 1

    bad = gone = known_left = 0
    counts = {"killed": 0, "proved": 0, "waived": 0}
    expected = set(waived) | set(proved) | set(known)
    # Rows expected to survive run several tests, so they start first, and
    # the others follow longest first.
    chosen.sort(key=lambda r: (r["id"] not in expected, -float(r.get("seconds") or 0)))
    with cf.ThreadPoolExecutor(max_workers=opts.jobs) as pool:
        futs = [pool.submit(run_and_clean, run_mutant, r, opts.build, opts.timeout, r["id"] in expected,
                            proved.get(r["id"])) for r in chosen]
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
            elif verdict == "survived":
                bad += 1
                print(f"NOT KILLED BY ITS TEST {row['test']}: {label}\n  {detail.strip()[-300:]}")
            elif verdict == "no test":
                bad += 1
                print(f"NO KILLING TEST, measure one with --measure --id {row['id']}: {label}")
            elif verdict in ("line gone", "does not build"):
                # The row must leave the table with a note, or follow its
                # line (follow.py), so a stale row fails the run until it is
                # handled.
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
