#!/usr/bin/env python3
"""Prove that a surviving mutant of the table is equivalent to the design.

Usage: prove.py ID. Exits 0 only when the proof succeeds within its time limit.
"""
import csv
import os
import re
import signal
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
HERE = os.path.dirname(os.path.abspath(__file__))
LIMIT = 240  # seconds

SYND_RTL = ["rtl/common/ilc_pkg.sv", "rtl/common/ilc_fifo.sv",
            "rtl/common/ilc_synd_core.sv", "rtl/synd/ilc_synd.sv"]

# id: (method, module, sources)
PROOFS = {
    "27": ("equiv", "ilc_synd", SYND_RTL),
    "16": ("miter", "ilc_synd", SYND_RTL),
}


def table_row(ident):
    with open(os.path.join(ROOT, "dv", "mutants", "table.tsv")) as f:
        for row in csv.DictReader(f, delimiter="\t", quoting=csv.QUOTE_NONE):
            if row["id"] == ident:
                return row
    sys.exit(f"prove: no mutant {ident} in table.tsv")


def make_mutant(row, module, out):
    lines = open(os.path.join(ROOT, row["file"])).read().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        sys.exit(f"prove: {row['file']}:{row['line']} no longer reads '{row['old']}'")
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    text = "\n".join(lines)
    text, count = re.subn(rf"\bmodule\s+{module}\b", f"module {module}_mut", text)
    if count != 1:
        sys.exit(f"prove: no single module {module} in {row['file']}")
    path = os.path.join(out, f"{module}_mut.sv")
    open(path, "w").write(text)
    return path


def run(cmd, cwd, log):
    # Run in its own process group so a time-out also stops the solvers.
    with open(log, "w") as f:
        proc = subprocess.Popen(cmd, cwd=cwd, stdout=f, stderr=subprocess.STDOUT,
                                start_new_session=True)
        try:
            return proc.wait(timeout=LIMIT)
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGKILL)
            proc.wait()
            return None


def prove_equiv(module, sources, mutant, out):
    log = os.path.join(out, "equiv.log")
    read = (f"plugin -i slang; read_slang -DSYNTHESIS --top {module} --top {module}_mut "
            + " ".join(sources + [mutant])
            + f"; script {os.path.join(HERE, 'synd_equiv.ys')}")
    rc = run(["yosys", "-q", "-l", log, "-p", read], out, log + ".out")
    text = open(log).read() if os.path.exists(log) else ""
    cells = re.search(r"Found (\d+) \$equiv cells", text)
    proven = (rc == 0 and cells is not None and int(cells.group(1)) > 0
              and "Equivalence successfully proven!" in text)
    return rc, proven, log


def prove_miter(ident, sources, mutant, out):
    miter = os.path.join(HERE, f"synd_fresh{ident}.sv")
    steps = os.path.join(HERE, f"synd_fresh{ident}.ys")
    files = sources + [mutant, miter, steps]
    names = [os.path.basename(p) for p in sources + [mutant, miter]]
    config = os.path.join(out, "miter.sby")
    with open(config, "w") as f:
        f.write(f"[options]\nmode prove\ndepth 1\ntimeout {LIMIT - 20}\n\n"
                "[engines]\nsmtbmc yices\n\n"
                "[script]\nplugin -i slang\n"
                f"read_slang -DSYNTHESIS --top miter {' '.join(names)}\n"
                f"prep -top miter\nscript {os.path.basename(steps)}\n\n"
                "[files]\n" + "\n".join(files) + "\n")
    log = os.path.join(out, "sby.log")
    rc = run(["sby", "-f", "-d", os.path.join(out, "miter"), config], out, log)
    proven = rc == 0 and "DONE (PASS, rc=0)" in open(log).read()
    return rc, proven, log


def main():
    if len(sys.argv) != 2 or sys.argv[1] not in PROOFS:
        sys.exit(f"usage: prove.py ID, with ID one of {', '.join(sorted(PROOFS))}")
    ident = sys.argv[1]
    method, module, sources = PROOFS[ident]
    out = os.path.join(ROOT, "build", "proofs", f"m{ident}")
    os.makedirs(out, exist_ok=True)
    mutant = make_mutant(table_row(ident), module, out)
    sources = [os.path.join(ROOT, s) for s in sources]

    start = time.time()
    if method == "equiv":
        rc, proven, log = prove_equiv(module, sources, mutant, out)
    else:
        rc, proven, log = prove_miter(ident, sources, mutant, out)
    took = time.time() - start

    if rc is None:
        print(f"mutant {ident}: TIMEOUT after {LIMIT} s, see {log}")
        return 1
    if not proven:
        print(f"mutant {ident}: NOT PROVEN (rc {rc}) in {took:.0f} s, see {log}")
        return 1
    print(f"mutant {ident}: PROVEN equivalent ({method}) in {took:.0f} s")
    return 0


if __name__ == "__main__":
    sys.exit(main())
