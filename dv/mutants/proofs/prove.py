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
LIMIT = 900  # wall seconds, unless the proof names its own; a loaded 2-core machine gives a proof a fraction of a core

SYND_RTL = ["rtl/common/ilc_pkg.sv", "rtl/common/ilc_fifo.sv",
            "rtl/common/ilc_synd_core.sv", "rtl/synd/ilc_synd.sv"]
XOR_RTL = ["rtl/common/ilc_pkg.sv", "rtl/xor/ilc_xor.sv"]
SOFT_RTL = ["rtl/common/ilc_pkg.sv", "rtl/common/ilc_fifo.sv", "rtl/soft/ilc_soft_pkg.sv",
            "rtl/soft/ilc_soft_pick.sv", "rtl/soft/ilc_soft_lane.sv", "rtl/soft/ilc_soft.sv"]

# id: method, mutated module, sources, and optionally a parent (module, file)
# and a time limit. A miter names its file in this folder, and the script of
# the same name runs after elaboration when there is one. With a parent, the
# parent is copied to instantiate the mutant and the two parents are compared,
# so only the unit's own outputs count. A port shell among the sources keeps
# an unchanged module as a black box that both copies share.
PROOFS = {
    "27": dict(method="equiv", module="ilc_synd", sources=SYND_RTL),
    "16": dict(method="miter", module="ilc_synd", sources=SYND_RTL, miter="synd_fresh16"),
    "34": dict(method="equiv", module="ilc_soft_pick", sources=SOFT_RTL, limit=1200),
    "31": dict(method="equiv", module="ilc_soft_lane",
               sources=[s for s in SOFT_RTL if s != "rtl/soft/ilc_soft_pick.sv"]
               + ["dv/mutants/proofs/soft_pick_box.sv"],
               parent=("ilc_soft", "rtl/soft/ilc_soft.sv")),
    "46": dict(method="miter", module="ilc_xor", sources=XOR_RTL, miter="xor_chk46"),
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


def make_parent(module, parent, out):
    name, rel = parent
    text = open(os.path.join(ROOT, rel)).read()
    text, count = re.subn(rf"\bmodule\s+{name}\b", f"module {name}_mut", text)
    text, uses = re.subn(rf"^(\s*){module}(\s)", rf"\g<1>{module}_mut\g<2>", text, flags=re.M)
    if count != 1 or uses == 0:
        sys.exit(f"prove: {rel} does not hold module {name} instantiating {module}")
    path = os.path.join(out, f"{name}_mut.sv")
    open(path, "w").write(text)
    return path


def run(cmd, cwd, log, limit):
    # Run in its own process group so a time-out also stops the solvers.
    with open(log, "w") as f:
        proc = subprocess.Popen(cmd, cwd=cwd, stdout=f, stderr=subprocess.STDOUT,
                                start_new_session=True)
        try:
            return proc.wait(timeout=limit)
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGKILL)
            proc.wait()
            return None


def prove_equiv(module, sources, mutants, out, limit):
    log = os.path.join(out, "equiv.log")
    read = (f"plugin -i slang; read_slang -DSYNTHESIS --top {module} --top {module}_mut "
            + " ".join(sources + mutants)
            + f"; rename {module} gold; rename {module}_mut gate"
            + f"; script {os.path.join(HERE, 'equiv.ys')}")
    rc = run(["yosys", "-q", "-l", log, "-p", read], out, log + ".out", limit)
    text = open(log).read() if os.path.exists(log) else ""
    cells = re.search(r"Found (\d+) \$equiv cells", text)
    proven = (rc == 0 and cells is not None and int(cells.group(1)) > 0
              and "Equivalence successfully proven!" in text)
    return rc, proven, log


def prove_miter(name, sources, mutant, out, limit):
    miter = os.path.join(HERE, f"{name}.sv")
    steps = os.path.join(HERE, f"{name}.ys")
    names = [os.path.basename(p) for p in sources + [mutant, miter]]
    files = sources + [mutant, miter]
    script = "async2sync\n"
    if os.path.exists(steps):
        files.append(steps)
        script = f"script {os.path.basename(steps)}\n"
    config = os.path.join(out, "miter.sby")
    with open(config, "w") as f:
        f.write(f"[options]\nmode prove\ndepth 1\ntimeout {limit - 20}\n\n"
                "[engines]\nsmtbmc yices\n\n"
                "[script]\nplugin -i slang\n"
                f"read_slang -DSYNTHESIS --top miter {' '.join(names)}\n"
                f"prep -top miter\n{script}\n"
                "[files]\n" + "\n".join(files) + "\n")
    log = os.path.join(out, "sby.log")
    rc = run(["sby", "-f", "-d", os.path.join(out, "miter"), config], out, log, limit)
    proven = rc == 0 and "DONE (PASS, rc=0)" in open(log).read()
    return rc, proven, log


def main():
    if len(sys.argv) != 2 or sys.argv[1] not in PROOFS:
        sys.exit(f"usage: prove.py ID, with ID one of {', '.join(sorted(PROOFS))}")
    ident = sys.argv[1]
    proof = PROOFS[ident]
    method, module, sources = proof["method"], proof["module"], proof["sources"]
    parent = proof.get("parent")
    limit = proof.get("limit", LIMIT)
    out = os.path.join(ROOT, "build", "proofs", f"m{ident}")
    os.makedirs(out, exist_ok=True)
    mutant = make_mutant(table_row(ident), module, out)
    sources = [os.path.join(ROOT, s) for s in sources]
    mutants = [mutant]
    top = module
    if parent:
        mutants.append(make_parent(module, parent, out))
        top = parent[0]

    start = time.time()
    if method == "equiv":
        rc, proven, log = prove_equiv(top, sources, mutants, out, limit)
    else:
        rc, proven, log = prove_miter(proof["miter"], sources, mutant, out, limit)
    took = time.time() - start

    if rc is None:
        print(f"mutant {ident}: TIMEOUT after {limit} s, see {log}")
        return 1
    if not proven:
        print(f"mutant {ident}: NOT PROVEN (rc {rc}) in {took:.0f} s, see {log}")
        return 1
    print(f"mutant {ident}: PROVEN equivalent ({method}) in {took:.0f} s")
    return 0


if __name__ == "__main__":
    sys.exit(main())
