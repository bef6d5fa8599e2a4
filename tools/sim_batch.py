#!/usr/bin/env python3
"""Run many runs of one testbench from one Poppy build (poppy batch --plain).

Rows file: one run a line, SEED then the run's words (plusargs, and
@randinit=MODULE for a random start state of MODULE). Results go to
OUT/results.tsv as ROW STATUS SECONDS, where STATUS is the exit code,
"timeout" or "unknown", and each row's output to OUT/ROW.log.
"""
import argparse
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import time

RECORD_RE = re.compile(r"^(\d+) V (.*)$")
ERROR_LIMIT = 20
EXIT_RE = re.compile(r"^EXIT status=(\d+)$")


def lane_words(seed, words):
    lane = [f"--seed={seed}", f"+seed={seed}"]
    for word in words:
        if word.startswith("@randinit="):
            # Each such row gets a build of its own from the simulator.
            lane += [f"--two-state=random:{seed}", "--two-state-module", word.split("=", 1)[1]]
        else:
            lane.append(word)
    return lane


def failed_row(records):
    """Whether a finished row of the batch so far exited nonzero."""
    if not os.path.exists(records):
        return False
    for line in open(records, errors="replace"):
        found = RECORD_RE.match(line.strip())
        code = EXIT_RE.match(found.group(2)) if found else None
        if code and code.group(1) != "0":
            return True
    return False


def row_seconds(paths):
    """Wall seconds of each row, from its output file's birth and last write."""
    proc = subprocess.run(["stat", "-c", "%.3W %.3Y"] + paths, capture_output=True, text=True)
    times = []
    for line in proc.stdout.splitlines():
        born, written = (float(x) for x in line.split())
        times.append(written - born if born > 0 else -1.0)
    return times if len(times) == len(paths) else [-1.0] * len(paths)


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--flist", required=True)
    ap.add_argument("--top", required=True)
    ap.add_argument("--rows", required=True)
    ap.add_argument("--out", required=True)
    ap.add_argument("--lanes", type=int, default=1)
    ap.add_argument("--timeout", type=int, default=2400, help="seconds a row")
    ap.add_argument("--stop-on-fail", action="store_true",
                    help="end the batch once a row has exited with a nonzero status")
    opts = ap.parse_args()

    rows = []
    for line in open(opts.rows):
        words = shlex.split(line)
        if words:
            rows.append(lane_words(int(words[0]), words[1:]))
    work = os.path.join(opts.out, "batch")
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(opts.out, exist_ok=True)
    lanes = os.path.join(opts.out, "lanes.txt")
    open(lanes, "w").write("".join(shlex.join(r) + "\n" for r in rows))

    # The file list must be passed with -f: a C file named on the command
    # line makes the simulator build every row anew.
    # A failing run stops at its 20th error, because a fault that fires an
    # assertion every cycle otherwise writes hundreds of megabytes a row.
    cmd = ["poppy", "batch", "--plain", "-f", opts.flist, "--top", opts.top,
           "--lanes", lanes, "--out", work, "-j", str(max(1, opts.lanes)),
           "--timeout", str(opts.timeout), "--stop-after-errors", str(ERROR_LIMIT)]
    waves = -(-len(rows) // max(1, opts.lanes))
    with open(os.path.join(opts.out, "batch.log"), "w") as log:
        log.write(shlex.join(cmd) + "\n")
        log.flush()
        proc = subprocess.Popen(cmd, stdout=log, stderr=subprocess.STDOUT, start_new_session=True)
        deadline = time.time() + opts.timeout * (waves + 1)
        records = os.path.join(work, "records.txt")
        while proc.poll() is None:
            if time.time() > deadline or (opts.stop_on_fail and failed_row(records)):
                os.killpg(proc.pid, signal.SIGKILL)
                proc.wait()
                break
            time.sleep(1.0)

    status = {}
    records = os.path.join(work, "records.txt")
    if os.path.exists(records):
        for line in open(records):
            found = RECORD_RE.match(line.strip())
            if not found:
                continue
            code = EXIT_RE.match(found.group(2))
            if code:
                status[int(found.group(1))] = code.group(1)
            elif found.group(2) == "NONE timeout":
                status[int(found.group(1))] = "timeout"

    outputs = []
    for index, lane in enumerate(rows):
        folder = os.path.join(work, "rows", str(index))
        with open(os.path.join(opts.out, f"{index}.log"), "w") as log:
            log.write(shlex.join(cmd[:7]) + " " + shlex.join(lane) + "\n")
            for part in ("stdout", "stderr"):
                path = os.path.join(folder, part)
                if os.path.exists(path):
                    with open(path, errors="replace") as inp:
                        shutil.copyfileobj(inp, log)
        outputs.append(os.path.join(folder, "stdout"))
    present = [p for p in outputs if os.path.exists(p)]
    seconds = dict(zip(present, row_seconds(present))) if present else {}
    with open(os.path.join(opts.out, "results.tsv"), "w") as out:
        for index in range(len(rows)):
            out.write(f"{index}\t{status.get(index, 'unknown')}\t{seconds.get(outputs[index], -1.0):.1f}\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
