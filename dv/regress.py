#!/usr/bin/env python3
"""Run the tests listed in dv/**/tests.txt and report each one.

A tests.txt line is: NAME FILELIST TOP SIMS SEEDS [PLUSARGS...]
SIMS is p (the team's simulator), v (Verilator) or pv. SEEDS is a comma list.
The word @randinit=MODULE starts MODULE from a random state, seeded per run.
The words @ci-p=PLUSARG and @ci-v=PLUSARG shorten a long test in CI: the
simulator's (p) or Verilator's (v) runs take PLUSARG in place of the plusarg
of the same name. With --full (make test-full) they are ignored, and every
run takes the plusargs as listed.
With --init-offset N, Verilator seeds its random start state with the
run's seed plus N, so a second start state runs with the same stimulus.
A test's first seed always runs, and its further seeds run only with
--seeds all (make test-full). --list prints every run left out. With
--seed N only seed N of each test that lists it runs.
With --coverage DIR the Verilator builds count line, branch and covergroup
coverage, and the first-seed run of each test writes DIR/NAME.SEED.dat. The
further seeds write none, so the figures do not depend on the machine.
A failed run that dv/known_failures.txt lists for its simulator and seed,
and whose every error message matches the listed pattern (and, where the
entry gives a bound, carries a figure within it), is reported as a known
failure and does not fail the run. Every other failure of a listed
test fails the run, and so does a listed run that passes. --known-check
runs the listed tests at their listed seeds and prints how each run ended.
The simulator command comes from the environment (SIM_BATCH), which the
Makefile takes from tools/.

Each testbench is built once per simulator, and all of its runs share that
build. The work is started longest first, with the times of dv/run_times.txt
as the estimate. make test writes the times it measured to
build/regress/times.txt, from which that file is updated after a full run.
"""
import argparse
import glob
import os
import re
import shlex
import shutil
import subprocess
import sys
import threading
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
PASS_RE = re.compile(r"^TEST PASSED\b", re.M)
LOG_TAIL = 1 << 20
LOG_KEEP = 64 << 20
TIMES = os.path.join(ROOT, "dv", "run_times.txt")
BUILD_THREADS = 4
# A testbench whose runs take less than this in the simulator is built with
# the C++ compiler's optimization off, because its build would far outlast
# its runs.
QUICK_BENCH_SECONDS = 20.0
OUTPUT_GROUPS = 32
KNOWN = os.path.join(ROOT, "dv", "known_failures.txt")
# Verilator runs of listed tests go on past their first error, to the same
# limit as the simulator's runs, so that every check of the run is judged.
ERROR_LIMIT = 20
KNOWN_RE = re.compile(r'^(\S+)\s+(p|v|pv)\s+(\d+(?:,\d+)*)\s+"(.+?)"(?:\s+([<>=!]\S*)\s+(\S+))?\s+#\s*(\S.*)$')
BOUND_RE = re.compile(r"^\d+(?:\.\d+)?$")
# The only capture groups a bounded pattern may hold, so that every figure
# it captures reads as a number
FIGURE_GROUPS = (r"(\d+)", r"(\d+\.\d+)")
ERROR_RE = re.compile(r"^(?:\[\d+\]\s*)?%?(?:error|fatal)\b[^:]*:\s*(.*)$", re.I)
TOOL_ERROR_RE = re.compile(r"^\S+:\s*(?:error|fatal)\s*:\s*(.*)$", re.I)
WHERE_RE = re.compile(r"^\S+:\d+:\s*(?:Assertion failed in \S+:\s+)?")
STOP_RE = re.compile(r"^Verilog \$stop\b")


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
            for word in words[5:]:
                if word.startswith("@ci-") and (word[4:5] not in ("p", "v") or word[5:6] != "="
                                                 or not word[6:].startswith("+")):
                    sys.exit(f"{path}: cannot parse '{word}' in '{line}'")
            for sim in sims:
                if sim not in "pv":
                    sys.exit(f"{path}: unknown simulator letter in '{line}'")
                for number, seed in enumerate(seeds.split(",")):
                    tests.append(dict(name=name, flist=flist, top=top, sim=sim,
                                      seed=int(seed), first=number == 0, args=words[5:]))
    return tests


def plusargs(test, full):
    """The words a run passes: its plusargs, with the CI values of its own
    simulator in place unless the full length is asked for."""
    words = [w for w in test["args"] if not w.startswith("@ci-")]
    if full:
        return words
    for word in test["args"]:
        if not word.startswith(f"@ci-{test['sim']}="):
            continue
        value = word.split("=", 1)[1]
        name = value.split("=", 1)[0]
        words = [w for w in words if w.split("=", 1)[0] != name] + [value]
    return words


# KNOWN FAILURES

def read_known(tests):
    """The entries of dv/known_failures.txt by (name, simulator, seed). Any
    line that does not parse, or names a run that no test list holds, stops
    the runner."""
    entries = {}
    if not os.path.exists(KNOWN):
        return entries
    runs = {(t["name"], t["sim"], t["seed"]) for t in tests}
    for number, line in enumerate(open(KNOWN), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        where = f"{os.path.relpath(KNOWN, ROOT)}:{number}"
        found = KNOWN_RE.match(line)
        if not found:
            sys.exit(f"{where}: cannot parse '{line}'")
        name, sims, seeds, pattern, compare, limit, reason = found.groups()
        try:
            regex = re.compile(pattern)
        except re.error as err:
            sys.exit(f"{where}: bad pattern '{pattern}': {err}")
        bound = None
        if compare is not None:
            if compare not in (">=", "<=") or not BOUND_RE.match(limit):
                sys.exit(f"{where}: bad bound '{compare} {limit}', not >= or <= and a number")
            if regex.groups != 1 or sum(pattern.count(g) for g in FIGURE_GROUPS) != 1:
                sys.exit(f"{where}: a bound needs exactly one capture group, {' or '.join(FIGURE_GROUPS)}, "
                         f"in '{pattern}'")
            bound = (compare, float(limit))
        elif regex.groups:
            sys.exit(f"{where}: pattern '{pattern}' has a capture group but no bound")
        # A pattern that matches an empty or one-character message matches
        # almost any message, so it would excuse any failure.
        if any(regex.search(probe) for probe in ("", "x", "0", " ")):
            sys.exit(f"{where}: pattern '{pattern}' matches any message")
        for sim in sims:
            for seed in [int(x) for x in seeds.split(",")]:
                key = (name, sim, seed)
                if key not in runs:
                    sys.exit(f"{where}: no test list has {name} in {sim} with seed {seed}")
                if key in entries:
                    sys.exit(f"{where}: {name} {sim} seed {seed} is listed twice")
                entries[key] = dict(pattern=regex, bound=bound, reason=reason)
    return entries


def known_failures():
    """Names of the tests with an entry in dv/known_failures.txt."""
    return {key[0] for key in read_known(load_tests(""))}


def error_messages(log):
    """The error and fatal messages of a run's log, without their place."""
    messages = []
    if not os.path.exists(log):
        return messages
    for line in open(log, errors="replace"):
        line = line.rstrip()
        found = ERROR_RE.match(line) or TOOL_ERROR_RE.match(line)
        if not found:
            continue
        text = WHERE_RE.sub("", found.group(1), count=1)
        if not STOP_RE.match(text):
            messages.append(text)
    return messages


def matches(entry, message):
    """Whether a message matches the entry: its pattern, and its bound on
    the figure that the pattern captures."""
    found = entry["pattern"].search(message)
    if not found or entry["bound"] is None:
        return found is not None
    # A group left out of the match by an alternative carries no figure.
    if found.group(1) is None:
        return False
    compare, limit = entry["bound"]
    figure = float(found.group(1))
    return figure >= limit if compare == ">=" else figure <= limit


def judge_known(entry, ok, why, ordinary, log):
    """How a listed run ended: passed, as listed or otherwise, with the
    messages of its failure. A run that did not end by its own exit status
    (build failure, signal, time-out) is as listed only if the pattern also
    matches that end."""
    if ok:
        return "passed", []
    messages = error_messages(log) + ([] if ordinary else [why])
    if entry and messages and all(matches(entry, m) for m in messages):
        return "as listed", messages
    return "otherwise", messages


def usable_cores():
    return len(os.sched_getaffinity(0))


def select_seeds(tests, mode, seed=None):
    """Split the runs into those to start and those left out, with the reason."""
    if seed is not None:
        return [t for t in tests if t["seed"] == seed], []
    if mode == "all":
        return tests, []
    why = "further seeds run in make test-full only"
    return [t for t in tests if t["first"]], [(t, why) for t in tests if not t["first"]]


def label(test):
    return f"{test['name']} seed {test['seed']} [{'sim' if test['sim'] == 'p' else 'verilator'}]"


def build_key(flist, top):
    """Name of the build of one testbench: its file list and top."""
    return re.sub(r"[^A-Za-z0-9]+", "_", os.path.splitext(flist)[0]) + "_" + top


def coverage_file(cov_dir, test):
    return os.path.join(cov_dir, f"{test['name']}.{test['seed']}.dat")


def log_file(build_root, test):
    return os.path.join(build_root, "logs", f"{test['name']}.{test['sim']}.{test['seed']}.log")


def run_timed(cmd, out, timeout, cwd=ROOT):
    """Run cmd with its output to the file out; return the exit code (None
    after a time-out) and the CPU seconds of the process and its children."""
    proc = subprocess.Popen(cmd, cwd=cwd, stdout=out, stderr=subprocess.STDOUT)
    deadline = time.time() + timeout if timeout else None
    while True:
        pid, status, usage = os.wait4(proc.pid, os.WNOHANG)
        if pid:
            proc.returncode = os.waitstatus_to_exitcode(status)
            return proc.returncode, usage.ru_utime + usage.ru_stime
        if deadline and time.time() > deadline:
            proc.kill()
            pid, status, usage = os.wait4(proc.pid, 0)
            proc.returncode = os.waitstatus_to_exitcode(status)
            return None, usage.ru_utime + usage.ru_stime
        time.sleep(0.2)


# ESTIMATES

class Estimates:
    """Seconds of each run and build, from dv/run_times.txt where it has them."""

    def __init__(self, path):
        self.known = {}
        if os.path.exists(path):
            for line in open(path):
                words = line.split("#", 1)[0].split()
                if len(words) == 4:
                    self.known[tuple(words[:3])] = float(words[3])

    def run(self, test):
        key = (test["sim"], test["name"], str(test["seed"]))
        if key in self.known:
            return self.known[key]
        # Another seed of the same test, then the other simulator's run.
        for sim in (test["sim"], "v" if test["sim"] == "p" else "p"):
            seeds = [v for k, v in self.known.items() if k[0] == sim and k[1] == test["name"]]
            if seeds:
                return max(seeds)
        # Top-level runs take minutes and their watchdog limit scales with
        # their length. Unit runs take seconds.
        if not test["flist"].startswith("dv/top/"):
            return 10.0
        cycles = [int(a.split("=", 1)[1]) for a in test["args"] if a.startswith("+max_cycles=")]
        return 120.0 + (cycles[0] / 10000.0 if cycles else 0.0)

    def build(self, sim, key):
        if sim == "p":
            return 60.0 if "top" in key else 10.0
        return self.known.get(("vbuild", key, "0"), 600.0 if "top" in key else 60.0)


# SCHEDULER

class Task:
    def __init__(self, name, weight, estimate, action, after=None, flexible=False):
        self.name, self.weight, self.estimate = name, weight, estimate
        self.action, self.after, self.flexible = action, after, flexible
        self.priority = estimate
        self.done = threading.Event()
        self.result = None
        self.skip = False


class Scheduler:
    """Greedy list scheduling on a number of slots, highest priority first.

    A task takes weight slots while it runs. A flexible task (a build) takes
    the free slots up to its weight when it starts, and its action reads the
    weight it got. A task that waits for another starts only after it, and
    its priority is its own estimate, while the task it waits for carries the
    longest chain behind it.
    """

    def __init__(self, slots):
        self.slots = slots
        self.free = slots
        self.lock = threading.Condition()
        self.tasks = []

    def add(self, task):
        task.weight = max(1, min(task.weight, self.slots))
        self.tasks.append(task)
        return task

    def _run(self, task):
        try:
            task.result = task.action() if not task.skip else None
        finally:
            with self.lock:
                self.free += task.weight
                task.done.set()
                self.lock.notify_all()

    def run(self, on_done):
        for task in self.tasks:
            if task.after is not None:
                task.after.priority = max(task.after.priority, task.after.estimate + task.priority)
        waiting = list(self.tasks)
        running = []
        while waiting or running:
            with self.lock:
                for task in [t for t in running if t.done.is_set()]:
                    running.remove(task)
                    on_done(task)
                ready = [t for t in waiting if t.after is None or t.after.done.is_set()]
                ready.sort(key=lambda t: -t.priority)
                for task in ready:
                    if self.free == 0:
                        break
                    if task.flexible:
                        task.weight = min(task.weight, self.free)
                    # A batch of the simulator that does not fit holds the
                    # slots it needs, so that it is not starved by runs.
                    if task.weight > self.free:
                        break
                    self.free -= task.weight
                    waiting.remove(task)
                    running.append(task)
                    threading.Thread(target=self._run, args=(task,), daemon=True).start()
                if waiting or running:
                    self.lock.wait(timeout=1.0)


# VERILATOR

def build_verilator(flist, top, build, coverage=False, threads=BUILD_THREADS, optimize=True):
    out = os.path.join(build, "simv")
    os.makedirs(build, exist_ok=True)
    # Verilator joins its C++ files into as many groups as build threads by
    # default, which left the top-level build with one compile of most of
    # its code. Smaller groups spread the build over the threads. Code that
    # runs once (constructors, the registration of coverage points) is
    # compiled without optimization, which takes the compiler far less time.
    opt_fast = "-O2" if optimize else "-O0"
    cmd = ["verilator", "--binary", "--assert", "--timing", "-j", str(threads),
           "--output-groups", str(OUTPUT_GROUPS), "-Wno-fatal", "-Wno-lint", "-Wno-style", "--x-assign", "unique",
           "--x-initial", "unique", "-O2",
           "-MAKEFLAGS", f"OPT_FAST={opt_fast} OPT_SLOW=-O0 OPT_GLOBAL=-O1",
           "-f", os.path.join(ROOT, flist), "--top-module", top,
           "-Mdir", build, "-o", "simv"]
    if coverage:
        # The configuration file goes ahead of the sources it applies to. The
        # function that registers the coverage points is split, because the
        # compiler takes many minutes over it whole in the top-level build.
        at = cmd.index("-f")
        cmd[at:at] = ["--coverage-line", "--coverage-user", "--output-split-cfuncs", "2000",
                      os.path.join(ROOT, "dv", "coverage", "verilator.vlt")]
    log = os.path.join(build, "build.log")
    cpu = 0.0
    for attempt in range(2):
        with open(log, "w") as out_file:
            code, used = run_timed(cmd, out_file, None)
        cpu += used
        text = open(log, errors="replace").read()
        # Verilator's parallel make can compile a class file while its
        # precompiled header is still being written. A second make finishes
        # such a build, and a real error fails again.
        if code == 0 or "PCH" not in text:
            break
    if code != 0:
        return None, text, cpu
    return out, "", cpu


def run_verilator(test, build_root, timeout, build_task, cov_dir, init_offset=0):
    log = log_file(build_root, test)
    exe, text, _ = build_task.result or (None, "build did not run", 0.0)
    if exe is None:
        open(log, "w").write(text)
        return [(test, False, "build failed", False, 0.0, 0.0)]
    # Verilator always starts from a random state here.
    cmd = [exe, f"+verilator+seed+{test['seed'] + init_offset}", "+verilator+rand+reset+2", f"+seed={test['seed']}"]
    cmd += [a for a in test["args"] if not a.startswith("@randinit=")]
    if test.get("listed"):
        cmd.append(f"+verilator+error+limit+{ERROR_LIMIT}")
    # A coverage build always writes its data at the end, so a further seed
    # writes to the null device rather than to the working folder.
    if cov_dir:
        cmd.append("+verilator+coverage+file+" + (coverage_file(cov_dir, test) if test["first"] else os.devnull))
    # Output goes straight to the log, because a broken design can print
    # gigabytes of errors. The pass line is looked for in the log's end.
    start = time.time()
    with open(log, "w") as out:
        out.write(" ".join(cmd) + "\n")
        out.flush()
        code, cpu = run_timed(cmd, out, timeout)
    result = verdict(log, code, timeout)
    # A listed run that fails writes no coverage, as a run stopped by its
    # first error would not.
    if cov_dir and test["first"] and test.get("listed") and not result[0]:
        if os.path.exists(coverage_file(cov_dir, test)):
            os.remove(coverage_file(cov_dir, test))
    return [(test, *result, time.time() - start, cpu)]


def verdict(log, code, timeout):
    with open(log, "rb") as inp:
        inp.seek(max(0, os.path.getsize(log) - LOG_TAIL))
        tail = inp.read().decode(errors="replace")
    passed = PASS_RE.search(tail) is not None
    if code is None:
        return False, f"wall-clock time-out after {timeout} s", False
    if code == "unknown":
        return False, "no exit status from the simulator", False
    ok = code == 0 and passed
    # Exit status 0 or 1 is the testbench's own end, and any other is a
    # crash or a signal.
    return ok, "" if ok else f"exit {code}" + ("" if passed else ", no pass line"), code in (0, 1)


# THE TEAM'S SIMULATOR

def run_batch(tests, lanes, build_root, folder, timeout, stop, first_fail=False):
    """Run tests of one testbench from one build of the simulator."""
    if stop.is_set():
        return []
    shutil.rmtree(folder, ignore_errors=True)
    os.makedirs(folder)
    rows = os.path.join(folder, "rows.txt")
    open(rows, "w").write("".join(shlex.join([str(t["seed"])] + t["args"]) + "\n" for t in tests))
    cmd = shlex.split(os.environ["SIM_BATCH"]) + [
        "--flist", tests[0]["flist"], "--top", tests[0]["top"], "--rows", rows,
        "--out", folder, "--lanes", str(lanes), "--timeout", str(timeout)] + (["--stop-on-fail"] if first_fail else [])
    with open(os.path.join(folder, "runner.log"), "w") as out:
        code, cpu = run_timed(cmd, out, None)
    status = {}
    results = os.path.join(folder, "results.tsv")
    if code == 0 and os.path.exists(results):
        for line in open(results):
            index, state, seconds = line.split("\t")
            status[int(index)] = (state, float(seconds))
    done = []
    for index, test in enumerate(tests):
        log = log_file(build_root, test)
        source = os.path.join(folder, f"{index}.log")
        state, seconds = status.get(index, ("unknown", -1.0))
        if os.path.exists(source) and os.path.getsize(source) <= LOG_KEEP:
            os.replace(source, log)
        elif os.path.exists(source):
            # Keep the first line and the end of a flooded log.
            with open(source, "rb") as inp, open(log, "wb") as out:
                out.write(inp.readline())
                inp.seek(os.path.getsize(source) - LOG_TAIL)
                out.write(inp.read())
        else:
            open(log, "w").write(f"no output from the simulator's runner (exit {code})\n")
        code_of_row = None if state == "timeout" else ("unknown" if state == "unknown" else int(state))
        done.append((test, *verdict(log, code_of_row, timeout), seconds, seconds))
    # The runner's CPU time covers the build and every row.
    return done + [("cpu", cpu)]


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--filter", default="")
    ap.add_argument("--jobs", type=int, default=usable_cores())
    ap.add_argument("--build", default=os.path.join(ROOT, "build", "regress"))
    ap.add_argument("--timeout", type=int, default=2400)
    ap.add_argument("--sims", default="pv")
    ap.add_argument("--first-fail", action="store_true",
                    help="start no further run after the first failure that is not a known one")
    ap.add_argument("--coverage", metavar="DIR", default="",
                    help="build Verilator with coverage and write one .dat per run to DIR")
    ap.add_argument("--times", metavar="FILE", default="",
                    help="write the measured seconds of each run and build to FILE")
    ap.add_argument("--seeds", choices=("first", "all"), default="first",
                    help="the first seed of each test, or every seed")
    ap.add_argument("--seed", type=int, default=None,
                    help="run only this seed of each test that lists it")
    ap.add_argument("--list", action="store_true", help="print the runs and those left out, run nothing")
    ap.add_argument("--full", action="store_true",
                    help="run every test at its listed length, without the shorter CI values of @ci-p and @ci-v")
    ap.add_argument("--init-offset", type=int, default=0,
                    help="add N to Verilator's seed of the random start state, the test's own seed unchanged")
    ap.add_argument("--build-only", action="store_true", help="make the Verilator builds of the runs, run nothing")
    ap.add_argument("--known-check", action="store_true",
                    help="run the tests of dv/known_failures.txt at their listed seeds in each of their "
                         "simulators, and print how each run ended")
    opts = ap.parse_args()
    cov_dir = os.path.abspath(opts.coverage) if opts.coverage else None
    build_root = os.path.abspath(opts.build)
    known = read_known(load_tests(""))

    tests = [t for t in load_tests(opts.filter) if t["sim"] in opts.sims]
    for t in tests:
        words = plusargs(t, opts.full)
        t["short"] = words != [w for w in t["args"] if not w.startswith("@ci-")]
        t["args"] = words
        t["listed"] = (t["name"], t["sim"], t["seed"]) in known
    if opts.known_check:
        # Every simulator of a listed test runs at the listed seeds, so that
        # a failure in a simulator not yet listed shows too.
        seeds = {(name, seed) for name, sim, seed in known}
        tests = [t for t in tests if (t["name"], t["seed"]) in seeds
                 and (opts.seed is None or t["seed"] == opts.seed)]
        left_out = []
    else:
        tests, left_out = select_seeds(tests, opts.seeds, opts.seed)
    if opts.list:
        for t in tests:
            print(f"run {label(t)}" + (" (shorter in CI)" if t["short"] else ""))
    for t, why in left_out if opts.list else []:
        print(f"{why}: {label(t)}", flush=True)
    if opts.list:
        print(f"{len(tests)} runs, {len(left_out)} left out, {usable_cores()} cores, {opts.jobs} jobs")
        return 0 if tests else 1
    if any(t["sim"] == "p" for t in tests) and not os.environ.get("SIM_BATCH"):
        print("SIM_BATCH is not set: run through make, which takes it from tools/")
        return 2
    if not tests:
        print("no test matched")
        return 1
    estimates = Estimates(TIMES)
    os.makedirs(os.path.join(build_root, "logs"), exist_ok=True)

    # A run's old data is removed first, so a run that dies leaves none.
    if cov_dir and not opts.build_only:
        os.makedirs(cov_dir, exist_ok=True)
        for t in tests:
            if t["sim"] == "v" and t["first"] and os.path.exists(coverage_file(cov_dir, t)):
                os.remove(coverage_file(cov_dir, t))

    sched = Scheduler(opts.jobs)
    stop = threading.Event()
    groups = {}
    for t in tests:
        groups.setdefault((t["sim"], build_key(t["flist"], t["top"])), []).append(t)

    # Builds with coverage have a folder of their own, so that switching
    # between the two does not recompile every testbench.
    vdir = os.path.join(build_root, "verilator-cov" if cov_dir else "verilator")
    total = sum(estimates.run(t) for t in tests)
    # Simulator seconds of every run of each testbench, whatever the filter,
    # so that a build is the same in a full and in a filtered regression
    sim_seconds = {}
    for t in load_tests(""):
        if t["sim"] == "p":
            key = build_key(t["flist"], t["top"])
            sim_seconds[key] = sim_seconds.get(key, 0.0) + estimates.run(t)
    # The longest Verilator build, the top level's, gates the most work and
    # may take every slot.
    longest = max((estimates.build("v", key) for sim, key in groups if sim == "v"), default=0.0)
    for (sim, key), runs in sorted(groups.items()):
        if sim == "v":
            flist, top = runs[0]["flist"], runs[0]["top"]
            optimize = sim_seconds.get(key, QUICK_BENCH_SECONDS) >= QUICK_BENCH_SECONDS
            threads = opts.jobs if estimates.build("v", key) >= longest else BUILD_THREADS
            build = sched.add(Task(("vbuild", key), threads, estimates.build("v", key), None,
                                   flexible=True))
            build.action = (lambda f=flist, t=top, k=key, b=build, o=optimize:
                            build_verilator(f, t, os.path.join(vdir, k), bool(cov_dir), b.weight, o))
            if opts.build_only:
                continue
            for t in runs:
                sched.add(Task(("v", t), 1, estimates.run(t),
                               lambda t=t, b=build: run_verilator(t, build_root, opts.timeout, b, cov_dir, opts.init_offset),
                               after=build))
            continue
        if opts.build_only:
            continue
        # The simulator's runs of a testbench share one build and go longest
        # first, as many at once as the testbench's share of the whole work
        # gives it slots. With --first-fail the batch ends at its first
        # failed run, and the shortest runs go first, so that a fault that
        # any run would show costs one short run.
        # Runs listed at 0.0 s make a work of zero, which takes one slot.
        work = sum(estimates.run(t) for t in runs)
        lanes = max(1, min(len(runs), opts.jobs, round(opts.jobs * work / total) if total > 0 else 1))
        if opts.first_fail:
            ordered = sorted(runs, key=lambda t: estimates.run(t))
        else:
            ordered = sorted(runs, key=lambda t: -estimates.run(t))
        est = estimates.build("p", key) + max(work / lanes, estimates.run(ordered[0]))
        folder = os.path.join(build_root, "batch", f"{key}.0")
        sched.add(Task(("p", key, 0), lanes, est,
                       lambda w=ordered, n=lanes, d=folder:
                       run_batch(w, n, build_root, d, opts.timeout, stop, opts.first_fail)))

    passed = failed = known_failed = 0
    measured = {}
    logs = []
    reported = set()
    checked = []

    def report(task):
        nonlocal passed, failed, known_failed
        kind = task.name[0]
        if kind == "vbuild":
            exe, text, cpu = task.result or (None, "the build step stopped with an error", 0.0)
            measured[("vbuild", task.name[1], "0")] = cpu
            if exe is None and task.name[1] not in reported:
                reported.add(task.name[1])
                print(f"BUILD FAILED verilator {task.name[1]}\n{text[-3000:]}", flush=True)
            return
        if task.result is None:
            return
        for item in task.result:
            if item[0] == "cpu":
                continue
            test, ok, why, ordinary, secs, cpu = item
            measured[(test["sim"], test["name"], str(test["seed"]))] = cpu
            log = log_file(build_root, test)
            logs.append(log)
            run = label(test)
            entry = known.get((test["name"], test["sim"], test["seed"]))
            state, messages = judge_known(entry, ok, why, ordinary, log) if entry or opts.known_check else ("", [])
            checked.append((test, state, messages, entry))
            if ok and not entry:
                passed += 1
                print(f"PASS {run} {max(secs, 0.0):.0f}s", flush=True)
                continue
            if state == "as listed":
                known_failed += 1
                print(f"KNOWN FAILURE {run}: {why}, as listed: {entry['reason']}", flush=True)
                continue
            failed += 1
            if ok:
                print(f"FAIL {run} {max(secs, 0.0):.0f}s: known failure no longer occurs: remove it from the list",
                      flush=True)
            elif entry:
                odd = [m for m in messages if not matches(entry, m)]
                note = f"not the listed one: {odd[0][:200]}" if odd else "no error message in its log"
                print(f"FAIL {run}: {why}; a listed test, but {note}", flush=True)
            else:
                print(f"FAIL {run}: {why}", flush=True)
            # Time-outs, build failures and signals decide nothing, so
            # the run goes on after them.
            decided = not any(w in why for w in ("wall-clock", "build failed", "exit -", "no exit status"))
            if opts.first_fail and decided and not stop.is_set():
                stop.set()
                for other in sched.tasks:
                    if not other.done.is_set() and other.name[0] == "v":
                        other.skip = True
        cpu = [item[1] for item in task.result if item[0] == "cpu"]
        if cpu:
            measured[("pbatch", task.name[1], str(task.name[2]))] = cpu[0]

    sched.run(report)
    if opts.build_only:
        built = [t for t in sched.tasks if t.result and t.result[0]]
        print(f"{len(built)} of {len(sched.tasks)} Verilator builds made")
        return 0 if len(built) == len(sched.tasks) else 1
    not_run = len(tests) - passed - failed - known_failed
    if not_run and stop.is_set():
        print(f"{not_run} runs not started after the first failure", flush=True)

    # Target lines printed by the tests themselves.
    for log in sorted(logs):
        if not os.path.exists(log):
            continue
        for line in open(log, errors="replace"):
            if line.startswith("TARGET "):
                print(f"{os.path.basename(log)[:-4]}: {line.rstrip()}")

    if opts.times:
        with open(opts.times, "w") as out:
            out.write("# Seconds of each run and build, written by dv/regress.py --times: CPU\n"
                      "# seconds of the Verilator builds and runs, wall seconds of the simulator's\n"
                      "# runs, CPU seconds of each of its batches (build and runs).\n")
            for key in sorted(measured):
                out.write(f"{key[0]} {key[1]} {key[2]} {measured[key]:.1f}\n")

    if opts.known_check:
        print("Runs of the listed tests:")
        for test, state, messages, entry in sorted(checked, key=lambda c: label(c[0])):
            if entry:
                text = {"passed": "passed, remove it from the list", "as listed": "failed as listed",
                        "otherwise": "failed otherwise"}[state]
            else:
                text = {"passed": "passed, not listed", "otherwise": "failed, not listed"}[state]
            print(f"  {label(test)}: {text}")
            # Each distinct message once, to write a new pattern from
            if state != "as listed":
                for message in list(dict.fromkeys(messages))[:5]:
                    print(f"    {message[:300]}")
    if known_failed:
        print(f"{known_failed} known failures, listed in the README's known issues")
    if left_out:
        print(f"{len(left_out)} runs of further seeds left out, which make test-full runs "
              "(make test-list lists them)")
    print(f"{passed} passed, {failed} failed")
    if not_run and not stop.is_set():
        print(f"FAIL {not_run} runs gave no result")
        return 1
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
