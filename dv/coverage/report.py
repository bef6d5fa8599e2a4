#!/usr/bin/env python3
"""Merge the Verilator coverage of the regression and check it against the targets.

The first-seed Verilator run of every test of dv/**/tests.txt must have left
DIR/NAME.SEED.dat, newer than the RTL and testbench sources. Further seeds are
not merged, so the figures are the same on every machine. The merged data goes to OUT/merged.dat and
OUT/merged.info, the figures per file to OUT/files.tsv and OUT/files.rst, and
every point left uncovered to OUT/uncovered.txt.
"""
import argparse
import collections
import fnmatch
import glob
import importlib.util
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
RECORD_RE = re.compile(r"^C '((?:\x01[^\x01\x02]+\x02[^\x01]*)+)' (\d+)$")
FIELD_RE = re.compile(r"\x01([^\x01\x02]+)\x02([^\x01]*)")
RETURN_RE = re.compile(r"\breturn\b")
SOURCE_SUFFIXES = (".sv", ".svh", ".v", ".f", ".vlt", ".c", ".h")


def load_regress():
    spec = importlib.util.spec_from_file_location("regress", os.path.join(ROOT, "dv", "regress.py"))
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def newest_source():
    newest, name = 0.0, ""
    for top in ("rtl", "dv"):
        for path in glob.glob(os.path.join(ROOT, top, "**", "*"), recursive=True):
            base = os.path.basename(path)
            if base.endswith(SOURCE_SUFFIXES) or base == "tests.txt":
                mtime = os.path.getmtime(path)
                if mtime > newest:
                    newest, name = mtime, os.path.relpath(path, ROOT)
    return newest, name


def parse_ranges(text):
    lines = set()
    for part in text.split(","):
        if not part:
            continue
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def load_exclusions(path):
    rules = []
    for number, raw in enumerate(open(path), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        words = line.split(None, 1)
        if len(words) < 2 or len(words[1].split()) < 3:
            sys.exit(f"{path}:{number}: an exclusion needs a reason of a few words: '{line}'")
        pattern, reason = words
        match = re.match(r"^([^:]+)(?::(\d+)(?:-(\d+))?)?$", pattern)
        if not match:
            sys.exit(f"{path}:{number}: cannot parse '{pattern}'")
        first = int(match.group(2)) if match.group(2) else None
        last = int(match.group(3)) if match.group(3) else first
        rules.append(dict(glob=match.group(1), first=first, last=last, reason=reason,
                          where=f"{os.path.basename(path)}:{number}", used=0))
    return rules


def excluded(rules, path, line):
    for rule in rules:
        if fnmatch.fnmatch(path, rule["glob"]) and (rule["first"] is None or rule["first"] <= line <= rule["last"]):
            rule["used"] += 1
            return True
    return False


def read_points(path):
    """Records of a merged .dat, each a dict of its fields and its count."""
    points = []
    with open(path, errors="replace") as inp:
        for number, raw in enumerate(inp, 1):
            line = raw.rstrip("\n")
            if number == 1 and line.startswith("# SystemC::Coverage"):
                continue
            match = RECORD_RE.match(line)
            if not match:
                sys.exit(f"{path}:{number}: unparsed coverage record: {line[:200]!r}")
            fields = dict(FIELD_RE.findall(match.group(1)))
            for key in ("f", "l", "t"):
                if key not in fields:
                    sys.exit(f"{path}:{number}: coverage record without '{key}': {line[:200]!r}")
            fields["count"] = int(match.group(2))
            points.append(fields)
    return points


def relative(path):
    return os.path.relpath(path, ROOT) if os.path.isabs(path) else os.path.normpath(path)


def ranges(numbers):
    out, numbers = [], sorted(numbers)
    while numbers:
        first = last = numbers.pop(0)
        while numbers and numbers[0] == last + 1:
            last = numbers.pop(0)
        out.append(f"{first}" if first == last else f"{first}-{last}")
    return ",".join(out)


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--dat-dir", required=True)
    ap.add_argument("--out", required=True)
    ap.add_argument("--exclusions", default=os.path.join(ROOT, "dv", "coverage", "exclusions.txt"))
    ap.add_argument("--line-target", type=float, default=90.0)
    ap.add_argument("--branch-target", type=float, default=90.0)
    ap.add_argument("--filter", default="", help="only the runs whose name matches (not for sign-off)")
    opts = ap.parse_args()
    os.makedirs(opts.out, exist_ok=True)

    # EXPECTED DATA
    regress = load_regress()
    runs = [t for t in regress.load_tests(opts.filter) if t["sim"] == "v" and t["first"]]
    if not runs:
        print("FAIL no Verilator run in the test lists")
        return 1
    newest, newest_name = newest_source()
    known = regress.known_failures()
    missing, stale, dats = [], [], []
    for run in runs:
        dat = regress.coverage_file(os.path.abspath(opts.dat_dir), run)
        if not os.path.exists(dat) or os.path.getsize(dat) == 0:
            # A run that stops on an error writes no data, so a known
            # failure only adds what it wrote when it passes.
            if run["name"] in known:
                print(f"NO DATA from {run['name']} seed {run['seed']}, a known failure")
                continue
            missing.append(f"{run['name']} seed {run['seed']}")
        elif os.path.getmtime(dat) < newest:
            stale.append(f"{run['name']} seed {run['seed']}")
        else:
            dats.append(dat)
    for name in missing:
        print(f"MISSING coverage data of {name}")
    for name in stale:
        print(f"STALE coverage data of {name} (older than {newest_name})")
    if missing or stale:
        print(f"FAIL {len(missing)} runs without data and {len(stale)} with stale data of {len(runs)};"
              " run make test COVERAGE=1 or make coverage")
        return 1

    # MERGE
    merged = os.path.join(opts.out, "merged.dat")
    info = os.path.join(opts.out, "merged.info")
    for path in (merged, info):
        if os.path.exists(path):
            os.remove(path)
    list_file = os.path.join(opts.out, "dat_files.txt")
    open(list_file, "w").write("\n".join(dats) + "\n")
    for flag, target in (("--write", merged), ("--write-info", info)):
        proc = subprocess.run(["verilator_coverage", flag, target] + dats, cwd=ROOT,
                              capture_output=True, text=True)
        if proc.returncode != 0 or not os.path.exists(target):
            print(proc.stdout + proc.stderr)
            print(f"FAIL verilator_coverage {flag} exited {proc.returncode}")
            return 1

    # COUNT
    rules = load_exclusions(opts.exclusions)
    line_hit = collections.defaultdict(bool)
    branch_hit = collections.defaultdict(int)
    arm_lines = collections.defaultdict(set)
    others = collections.Counter()
    for point in read_points(merged):
        path = relative(point["f"])
        if not path.startswith("rtl/"):
            continue
        kind = point["t"]
        if kind == "line":
            # An else with no statements of its own has no source lines.
            for number in parse_ranges(point.get("S", "")):
                if not excluded(rules, path, number):
                    line_hit[(path, number)] |= point["count"] > 0
            is_branch = point.get("o") == "case"
        elif kind == "branch":
            is_branch = True
        else:
            others[kind] += 1
            continue
        # Instances of one arm are merged: the arm is covered when any
        # instance took it.
        if is_branch and not excluded(rules, path, int(point["l"])):
            key = (path, int(point["l"]), point.get("n", ""), point.get("o", ""))
            branch_hit[key] += point["count"]
            arm_lines[key] |= parse_ranges(point.get("S", "")) | {int(point["l"])}
    if not line_hit or not branch_hit:
        print("FAIL no line or branch point of rtl/ in the merged data")
        return 1
    unused = [rule for rule in rules if not rule["used"]]
    for rule in unused:
        print(f"UNUSED exclusion {rule['where']}: {rule['glob']} matches no point")
    if unused and not opts.filter:
        print("FAIL every exclusion must match a point of the data")
        return 1

    # Verilator 5.052 counts an arm after its last statement, so an arm that
    # leaves its function by return is never counted. Such holes are marked,
    # not excluded.
    sources = {}

    def returns(path, numbers):
        if path not in sources:
            sources[path] = open(os.path.join(ROOT, path), errors="replace").read().split("\n")
        text = sources[path]
        return any(0 < n <= len(text) and RETURN_RE.search(text[n - 1]) for n in numbers)

    # PER FILE
    table = collections.defaultdict(lambda: [0, 0, 0, 0])
    holes = collections.defaultdict(lambda: ([], []))
    marked = [0, 0]
    for (path, number), hit in line_hit.items():
        table[path][0] += 1
        table[path][1] += hit
        if not hit:
            holes[path][0].append(number)
            marked[0] += returns(path, [number])
    for key, count in branch_hit.items():
        path, number, column, comment = key
        table[path][2] += 1
        table[path][3] += count > 0
        if not count:
            flag = returns(path, arm_lines[key])
            marked[1] += flag
            holes[path][1].append((number, comment + (" (return)" if flag else "")))

    def pct(hit, total):
        return 100.0 * hit / total if total else 100.0

    with open(os.path.join(opts.out, "files.tsv"), "w") as out:
        out.write("file\tlines\tlines_hit\tline_pct\tbranches\tbranches_hit\tbranch_pct\n")
        for path in sorted(table):
            lines, lhit, branches, bhit = table[path]
            out.write(f"{path}\t{lines}\t{lhit}\t{pct(lhit, lines):.1f}\t{branches}\t{bhit}\t{pct(bhit, branches):.1f}\n")
    with open(os.path.join(opts.out, "files.rst"), "w") as out:
        out.write(".. list-table::\n   :header-rows: 1\n\n   * - File\n     - Lines\n     - Branches\n")
        for path in sorted(table):
            lines, lhit, branches, bhit = table[path]
            out.write(f"   * - ``{path}``\n     - {lhit}/{lines} ({pct(lhit, lines):.1f}%)\n"
                      f"     - {bhit}/{branches} ({pct(bhit, branches):.1f}%)\n")
    with open(os.path.join(opts.out, "uncovered.txt"), "w") as out:
        for path in sorted(holes, key=lambda p: -(len(holes[p][0]) + len(holes[p][1]))):
            lines, arms = holes[path]
            out.write(f"{path}: {len(lines)} lines, {len(arms)} branches\n")
            if lines:
                out.write(f"  lines {ranges(lines)}\n")
            for number, comment in sorted(arms):
                out.write(f"  branch {path}:{number} {comment}\n")

    # FIGURES
    lines = sum(row[0] for row in table.values())
    lhit = sum(row[1] for row in table.values())
    branches = sum(row[2] for row in table.values())
    bhit = sum(row[3] for row in table.values())
    line_pct, branch_pct = pct(lhit, lines), pct(bhit, branches)
    print(f"{len(dats)} runs merged into {os.path.relpath(merged, ROOT)}")
    print(f"{sum(1 for r in rules if r['used'])} exclusions applied from {os.path.relpath(opts.exclusions, ROOT)}")
    if others:
        print("other points, left to the cover point check: "
              + ", ".join(f"{count} {kind}" for kind, count in sorted(others.items())))
    if marked[0] or marked[1]:
        print(f"{marked[0]} uncovered lines and {marked[1]} uncovered branches hold a return,"
              " which Verilator 5.052 does not count (marked in uncovered.txt)")
    line_ok = line_pct >= opts.line_target
    branch_ok = branch_pct >= opts.branch_target
    print(f"TARGET line_coverage_pct {line_pct:.1f} {opts.line_target:g} {'MET' if line_ok else 'MISSED'}"
          f" ({lhit}/{lines} lines)")
    print(f"TARGET branch_coverage_pct {branch_pct:.1f} {opts.branch_target:g} {'MET' if branch_ok else 'MISSED'}"
          f" ({bhit}/{branches} branches)")
    print(f"per-file table in {os.path.relpath(os.path.join(opts.out, 'files.rst'), ROOT)},"
          f" holes in {os.path.relpath(os.path.join(opts.out, 'uncovered.txt'), ROOT)}")
    return 0 if line_ok and branch_ok else 1


if __name__ == "__main__":
    sys.exit(main())
