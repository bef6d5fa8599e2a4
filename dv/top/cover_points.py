#!/usr/bin/env python3
"""List the covergroup bins of a merged Verilator coverage file with their hits.

Fails when a bin has no hits and is not in the misses list, when the list names
a bin that is missing from the file, or on a line it cannot parse. A listed bin
that was hit is reported, so that the list can follow the tests.
"""
import argparse
import re
import sys

LINE_RE = re.compile(r"^C '(?P<key>[^']*)' (?P<count>\d+)$")
ANON_PREFIX = "__vlAnonCG_"


def parse_key(key):
    fields = {}
    for item in key.split("\x01"):
        if not item:
            continue
        if "\x02" not in item:
            return None
        name, value = item.split("\x02", 1)
        fields[name] = value
    return fields


def read_dat(path):
    bins = {}
    other = 0
    problems = []
    with open(path, encoding="utf-8", errors="replace") as dat:
        for number, line in enumerate(dat, 1):
            line = line.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            match = LINE_RE.match(line)
            fields = parse_key(match.group("key")) if match else None
            if fields is None or "t" not in fields:
                problems.append(f"{path}:{number}: cannot parse: {line[:120]!r}")
                continue
            if fields["t"] != "covergroup":
                other += 1
                continue
            if "h" not in fields:
                problems.append(f"{path}:{number}: covergroup point without a name")
                continue
            name = fields["h"]
            if name.startswith(ANON_PREFIX):
                name = name[len(ANON_PREFIX):]
            bins[name] = bins.get(name, 0) + int(match.group("count"))
    return bins, other, problems


def read_misses(path):
    misses = {}
    problems = []
    with open(path, encoding="utf-8") as text:
        for number, line in enumerate(text, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            words = line.split(None, 1)
            if len(words) < 2:
                problems.append(f"{path}:{number}: '{words[0]}' has no reason")
                continue
            if words[0] in misses:
                problems.append(f"{path}:{number}: '{words[0]}' listed twice")
            misses[words[0]] = words[1]
    return misses, problems


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--dat", required=True, help="merged coverage file of verilator_coverage --write")
    ap.add_argument("--misses", required=True, help="bins expected to stay at zero, with reasons")
    opts = ap.parse_args()

    bins, other, problems = read_dat(opts.dat)
    misses, miss_problems = read_misses(opts.misses)
    problems += miss_problems
    if not bins:
        problems.append(f"{opts.dat}: no covergroup bins (built without --coverage-user?)")

    width = max([len(name) for name in bins] + [10])
    for name in sorted(bins):
        note = ""
        if bins[name] == 0:
            note = "  listed miss" if name in misses else "  HOLE"
        print(f"{name:<{width}} {bins[name]:>10}{note}")

    holes = [name for name in sorted(bins) if bins[name] == 0 and name not in misses]
    stale = [name for name in sorted(misses) if name not in bins]
    hit_listed = [name for name in sorted(misses) if bins.get(name, 0) > 0]
    for name in holes:
        problems.append(f"bin {name} has no hits and is not in {opts.misses}")
    for name in stale:
        problems.append(f"{opts.misses} lists {name}, which is not a bin of {opts.dat}")
    for name in hit_listed:
        print(f"NOTE: {opts.misses} lists {name}, which was hit {bins[name]} times: take it off the list")

    hit = sum(1 for count in bins.values() if count > 0)
    print(f"\n{hit} of {len(bins)} bins hit, {len(bins) - hit} at zero "
          f"({len(bins) - hit - len(holes)} listed), {other} other coverage points ignored")
    for problem in problems:
        print(f"ERROR: {problem}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
