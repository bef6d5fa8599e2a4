#!/usr/bin/env python3
"""Run a command and print the CPU seconds of it and of every process it started.

Usage: dv/cpu_total.py COMMAND [ARGS...]. Exits with the command's status.
"""
import ctypes
import os
import resource
import subprocess
import sys
import time

PR_SET_CHILD_SUBREAPER = 36


def main():
    if len(sys.argv) < 2:
        sys.exit(__doc__.strip())
    # Orphaned processes (a killed runner's simulators) are handed to this
    # process instead of init, so their CPU time is counted too.
    libc = ctypes.CDLL(None, use_errno=True)
    if libc.prctl(PR_SET_CHILD_SUBREAPER, 1, 0, 0, 0) != 0:
        sys.exit("cpu_total: prctl(PR_SET_CHILD_SUBREAPER) failed")
    start = time.time()
    proc = subprocess.Popen(sys.argv[1:])
    code = None
    while True:
        try:
            pid, status = os.waitpid(-1, 0)
        except ChildProcessError:
            break
        if pid == proc.pid:
            code = os.waitstatus_to_exitcode(status)
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    cpu = usage.ru_utime + usage.ru_stime
    print(f"CPU TOTAL {cpu:.0f} s ({cpu / 60:.1f} min) user {usage.ru_utime:.0f} s system "
          f"{usage.ru_stime:.0f} s, wall {time.time() - start:.0f} s, exit {code}", file=sys.stderr)
    return code


if __name__ == "__main__":
    sys.exit(main())
