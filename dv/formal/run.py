#!/usr/bin/env python3
"""Run every dv/formal/*/*.sby proof and report PASS or FAIL for each.

A proof passes only when SymbiYosys ends with DONE (PASS) within the time
limit. FAIL, ERROR, UNKNOWN, a time-out or a status line that is missing all
fail the run, and so does a unit folder that holds no .sby file.
"""
import argparse
import concurrent.futures as cf
import glob
import os
import re
import signal
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
HERE = os.path.join(ROOT, "dv", "formal")
DONE_RE = re.compile(r"DONE \((\w+), rc=(\d+)\)")


def tasks_of(path):
    """The task names of a .sby file, or [None] when it has no [tasks] section."""
    tasks, inside = [], False
    for line in open(path):
        line = line.strip()
        if line.startswith("["):
            inside = line == "[tasks]"
        elif inside and line and not line.startswith("#"):
            tasks.append(line.split()[0])
    return tasks or [None]


def find_proofs(pattern):
    files = sorted(glob.glob(os.path.join(HERE, "*", "*.sby")))
    missing = [d for d in sorted(glob.glob(os.path.join(HERE, "*", "")))
               if not glob.glob(os.path.join(d, "*.sby"))]
    proofs = [(path, task) for path in files for task in tasks_of(path)]
    if pattern:
        proofs = [p for p in proofs if re.search(pattern, name_of(*p))]
    return proofs, missing


def name_of(path, task=None):
    name = f"{os.path.basename(os.path.dirname(path))}/{os.path.splitext(os.path.basename(path))[0]}"
    return name + (f":{task}" if task else "")


def run_proof(proof, build, limit):
    path, task = proof
    name = name_of(path, task)
    work = os.path.join(build, re.sub(r"[/:]", ".", name))
    log = work + ".log"
    os.makedirs(build, exist_ok=True)
    start = time.time()
    # sby takes the [files] paths from its working folder, which is the
    # proof's own folder here, and writes its results under the build. Each
    # task of a file runs as a proof of its own.
    cmd = ["sby", "-f", "-d", work, os.path.basename(path)] + ([task] if task else [])
    with open(log, "w") as out:
        proc = subprocess.Popen(cmd, cwd=os.path.dirname(path), stdout=out, stderr=subprocess.STDOUT,
                                start_new_session=True)
        try:
            proc.wait(timeout=limit)
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGTERM)
            try:
                proc.wait(timeout=20)
            except subprocess.TimeoutExpired:
                os.killpg(proc.pid, signal.SIGKILL)
                proc.wait()
            return name, "TIMEOUT", time.time() - start, log
    text = open(log, errors="replace").read()
    found = DONE_RE.findall(text)
    if not found:
        status = "NO STATUS"
    else:
        status = next((f[0] for f in found if f[0] != "PASS"), "PASS")
    if status == "PASS" and proc.returncode != 0:
        status = f"PASS with exit {proc.returncode}"
    return name, status, time.time() - start, log


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--jobs", type=int, default=min(3, len(os.sched_getaffinity(0))))
    ap.add_argument("--limit", type=int, default=900, help="seconds for each proof")
    ap.add_argument("--build", default=os.path.join(ROOT, "build", "formal"))
    ap.add_argument("--filter", default="")
    opts = ap.parse_args()
    # sby runs in each proof's own folder, so a relative build path would
    # land there.
    opts.build = os.path.abspath(opts.build)

    proofs, missing = find_proofs(opts.filter)
    failed = 0
    for folder in missing:
        print(f"FAIL {os.path.basename(os.path.dirname(folder))}: no .sby file in the unit folder")
        failed += 1
    if not proofs:
        print("FAIL no proof found")
        return 1

    passed = 0
    with cf.ThreadPoolExecutor(max_workers=max(1, opts.jobs)) as pool:
        futs = [pool.submit(run_proof, p, opts.build, opts.limit) for p in proofs]
        for fut in cf.as_completed(futs):
            name, status, secs, log = fut.result()
            if status == "PASS":
                passed += 1
                print(f"PASS {name} {secs:.0f}s", flush=True)
            else:
                failed += 1
                print(f"FAIL {name}: {status} after {secs:.0f}s, see {os.path.relpath(log, ROOT)}", flush=True)
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
