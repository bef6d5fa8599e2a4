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


def find_proofs(pattern):
    proofs = sorted(glob.glob(os.path.join(HERE, "*", "*.sby")))
    missing = [d for d in sorted(glob.glob(os.path.join(HERE, "*", "")))
               if not glob.glob(os.path.join(d, "*.sby"))]
    if pattern:
        proofs = [p for p in proofs if re.search(pattern, name_of(p))]
    return proofs, missing


def name_of(path):
    return f"{os.path.basename(os.path.dirname(path))}/{os.path.splitext(os.path.basename(path))[0]}"


def run_proof(path, build, limit):
    name = name_of(path)
    work = os.path.join(build, name.replace("/", "."))
    log = work + ".log"
    os.makedirs(build, exist_ok=True)
    start = time.time()
    # sby takes the [files] paths from its working folder, which is the
    # proof's own folder here, and writes its results under the build.
    cmd = ["sby", "-f", "-d", work, os.path.basename(path)]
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
    status = found[-1][0] if found else "NO STATUS"
    if status == "PASS" and proc.returncode != 0:
        status = f"PASS with exit {proc.returncode}"
    return name, status, time.time() - start, log


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--jobs", type=int, default=3)
    ap.add_argument("--limit", type=int, default=240, help="seconds for each proof")
    ap.add_argument("--build", default=os.path.join(ROOT, "build", "formal"))
    ap.add_argument("--filter", default="")
    opts = ap.parse_args()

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
