#!/usr/bin/env python3
"""Run the tests listed in dv/**/tests.txt and report each one.

A tests.txt line is: NAME FILELIST TOP SIMS SEEDS [PLUSARGS...]
SIMS is p (the team's simulator), v (Verilator) or pv. SEEDS is a comma list.
The word @randinit=MODULE starts MODULE from a random state, seeded per run.
With --coverage DIR the Verilator builds count line, branch and covergroup
coverage, and each Verilator run writes DIR/NAME.SEED.dat.
Tests named in dv/known_failures.txt are reported but do not fail the run.
The simulator commands come from the environment (SIM_CMD and friends), which
the Makefile takes from tools/.
"""
import argparse
import concurrent.futures as cf
import glob
import os
import re
import shlex
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
PASS_RE = re.compile(r"^TEST PASSED\b", re.M)
LOG_TAIL = 1 << 20


def load_tests(pattern):
    tests = []
    for path in sorted(glob.glob(os.path.join(ROOT, "dv", "**", "tests.txt"), recursive=True)):
        for line in open(path):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            words = shlex.split(line)
            if len(words) < 5:
                sys.exit(f"{path}: cannot parse '{line}'")
            name, flist, top, sims, seeds = words[:5]
            if pattern and not re.search(pattern, name):
                continue
            for sim in sims:
                if sim not in "pv":
                    sys.exit(f"{path}: unknown simulator letter in '{line}'")
                for seed in seeds.split(","):
                    tests.append(dict(name=name, flist=flist, top=top, sim=sim,
                                      seed=int(seed), args=words[5:]))
    return tests


def known_failures():
    path = os.path.join(ROOT, "dv", "known_failures.txt")
    names = set()
    if os.path.exists(path):
        for line in open(path):
            line = line.split("#", 1)[0].strip()
            if line:
                names.add(line.split()[0])
    return names


def build_key(flist, top):
    """Name of the Verilator build of one testbench: its file list and top."""
    return re.sub(r"[^A-Za-z0-9]+", "_", os.path.splitext(flist)[0]) + "_" + top


def coverage_file(cov_dir, test):
    return os.path.join(cov_dir, f"{test['name']}.{test['seed']}.dat")


def build_verilator(flist, top, build, coverage=False):
    out = os.path.join(build, "simv")
    os.makedirs(build, exist_ok=True)
    cmd = ["verilator", "--binary", "--assert", "--timing", "-j", "4",
           "-Wno-fatal", "-Wno-lint", "-Wno-style", "--x-assign", "unique",
           "--x-initial", "unique", "-O2", "-CFLAGS", "-O1",
           "-f", os.path.join(ROOT, flist), "--top-module", top,
           "-Mdir", build, "-o", "simv"]
    if coverage:
        # The configuration file goes ahead of the sources it applies to. The
        # function that registers the coverage points is split, because the
        # compiler takes many minutes over it whole in the top-level build.
        at = cmd.index("-f")
        cmd[at:at] = ["--coverage-line", "--coverage-user", "--output-split-cfuncs", "2000",
                      os.path.join(ROOT, "dv", "coverage", "verilator.vlt")]
    proc = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True)
    # Verilator's parallel make can compile a class file while its
    # precompiled header is still being written. A second make finishes such
    # a build, and a real error fails again.
    if proc.returncode != 0 and "PCH" in proc.stdout + proc.stderr:
        proc = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True)
    if proc.returncode != 0:
        return None, proc.stdout + proc.stderr
    return out, ""


def run_one(test, build_root, timeout, build=None, cov_dir=None):
    name, sim, seed = test["name"], test["sim"], test["seed"]
    log_dir = os.path.join(build_root, "logs")
    os.makedirs(log_dir, exist_ok=True)
    log = os.path.join(log_dir, f"{name}.{sim}.{seed}.log")
    start = time.time()
    if sim == "p":
        cmd = shlex.split(os.environ["SIM_CMD"])
        cmd += ["-f", os.path.join(ROOT, test["flist"]),
                os.environ.get("SIM_TOP", "--top"), test["top"],
                os.environ.get("SIM_SEED", "--seed"), str(seed)]
        cmd += [f"+seed={seed}"]
        for arg in test["args"]:
            if arg.startswith("@randinit="):
                # Random initial state of the named module, seeded per run.
                template = os.environ.get("SIM_RANDINIT", "")
                if not template:
                    return test, False, "no random-initial-state command in SIM_RANDINIT", 0.0
                cmd += shlex.split(template.format(seed=seed, module=arg.split("=", 1)[1]))
            else:
                cmd.append(arg)
        text = ""
    else:
        # The testbench's one build, shared by its runs.
        exe, text = build.result()
        if exe is None:
            open(log, "w").write(text)
            return test, False, "build failed", time.time() - start
        # Verilator always starts from a random state here.
        cmd = [exe, f"+verilator+seed+{seed}", "+verilator+rand+reset+2", f"+seed={seed}"]
        cmd += [a for a in test["args"] if not a.startswith("@randinit=")]
        if cov_dir:
            cmd.append("+verilator+coverage+file+" + coverage_file(cov_dir, test))
    # Output goes straight to the log, because a broken design can print
    # gigabytes of errors. The pass line is looked for in the log's end.
    with open(log, "w") as out:
        out.write(" ".join(cmd) + "\n" + text)
        out.flush()
        try:
            proc = subprocess.run(cmd, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT, timeout=timeout)
            code = proc.returncode
        except subprocess.TimeoutExpired:
            code = None
    with open(log, "rb") as inp:
        inp.seek(max(0, os.path.getsize(log) - LOG_TAIL))
        tail = inp.read().decode(errors="replace")
    passed = PASS_RE.search(tail) is not None
    if code is None:
        ok, why = False, f"wall-clock time-out after {timeout} s"
    else:
        ok = code == 0 and passed
        why = "" if ok else f"exit {code}" + ("" if passed else ", no pass line")
    return test, ok, why, time.time() - start


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--filter", default="")
    ap.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    ap.add_argument("--build", default=os.path.join(ROOT, "build", "regress"))
    ap.add_argument("--timeout", type=int, default=2400)
    ap.add_argument("--sims", default="pv")
    ap.add_argument("--first-fail", action="store_true",
                    help="start no further run after the first failure that is not a known one")
    ap.add_argument("--coverage", metavar="DIR", default="",
                    help="build Verilator with coverage and write one .dat per run to DIR")
    opts = ap.parse_args()
    cov_dir = os.path.abspath(opts.coverage) if opts.coverage else None

    tests = [t for t in load_tests(opts.filter) if t["sim"] in opts.sims]
    if any(t["sim"] == "p" for t in tests) and not os.environ.get("SIM_CMD"):
        print("SIM_CMD is not set: run through make, which takes it from tools/")
        return 2
    if not tests:
        print("no test matched")
        return 1
    known = known_failures()

    # A run's old data is removed first, so a run that dies leaves none.
    if cov_dir:
        os.makedirs(cov_dir, exist_ok=True)
        for t in tests:
            if t["sim"] == "v" and os.path.exists(coverage_file(cov_dir, t)):
                os.remove(coverage_file(cov_dir, t))

    # One Verilator build per testbench. The builds are queued first, the
    # simulator runs start beside them, and each Verilator run waits for its
    # own build.
    keys = {}
    for t in tests:
        if t["sim"] == "v":
            keys.setdefault(build_key(t["flist"], t["top"]), (t["flist"], t["top"]))

    passed = failed = known_failed = 0
    logs = []
    reported = set()
    # Each build compiles with -j 4, so half as many builds as jobs run at once.
    with cf.ThreadPoolExecutor(max_workers=max(1, opts.jobs // 2)) as build_pool, \
         cf.ThreadPoolExecutor(max_workers=opts.jobs) as pool:
        # Builds with coverage have a folder of their own, so that switching
        # between the two does not recompile every testbench.
        vdir = os.path.join(opts.build, "verilator-cov" if cov_dir else "verilator")
        builds = {key: build_pool.submit(build_verilator, fl, top, os.path.join(vdir, key), bool(cov_dir))
                  for key, (fl, top) in keys.items()}
        order = sorted(tests, key=lambda t: t["sim"] == "v")
        futs = [pool.submit(run_one, t, opts.build, opts.timeout,
                            builds.get(build_key(t["flist"], t["top"])) if t["sim"] == "v" else None,
                            cov_dir if t["sim"] == "v" else None)
                for t in order]
        for fut in cf.as_completed(futs):
            if fut.cancelled():
                continue
            test, ok, why, secs = fut.result()
            key = build_key(test["flist"], test["top"])
            if test["sim"] == "v" and key not in reported:
                reported.add(key)
                exe, text = builds[key].result()
                if exe is None:
                    print(f"BUILD FAILED verilator {key}\n{text[-3000:]}")
            logs.append(os.path.join(opts.build, "logs", f"{test['name']}.{test['sim']}.{test['seed']}.log"))
            label = f"{test['name']} [{'sim' if test['sim'] == 'p' else 'verilator'} seed {test['seed']}]"
            if ok:
                passed += 1
                note = "  (listed as a known failure: remove it from the list)" if test["name"] in known else ""
                print(f"PASS {label} {secs:.0f}s{note}", flush=True)
            elif test["name"] in known:
                known_failed += 1
                print(f"KNOWN FAILURE {label}: {why}", flush=True)
            else:
                failed += 1
                print(f"FAIL {label}: {why}", flush=True)
                # Time-outs, build failures and signals decide nothing, so
                # the run goes on after them.
                decided = not any(w in why for w in ("wall-clock", "build failed", "exit -"))
                if opts.first_fail and decided:
                    skipped = sum(f.cancel() for f in futs)
                    if skipped:
                        print(f"{skipped} runs not started after the first failure", flush=True)

    # Target lines printed by the tests themselves.
    for log in sorted(logs):
        if not os.path.exists(log):
            continue
        for line in open(log, errors="replace"):
            if line.startswith("TARGET "):
                print(f"{os.path.basename(log)[:-4]}: {line.rstrip()}")

    if known_failed:
        print(f"{known_failed} known failures, listed in the README's known issues")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
