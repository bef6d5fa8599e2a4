#!/usr/bin/env python3
"""Draw mutant lines with shuf and pick a fault for each from a fixed list.

The table is drawn once. A later call adds rows only for units given with
--add, and never redraws an existing row. A new row names no test until
run.py --measure finds the cheapest test that kills it.
"""
import argparse
import csv
import glob
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, "dv", "mutants", "table.tsv")
FIELDS = ["id", "unit", "file", "line", "class", "old", "new", "test", "sim", "seconds", "note"]

# Fixed operator list, tried in this order on the drawn line.
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (">=", ">"),
    (" > ", " >= "),
    (" < ", " <= "),
    (" + ", " - "),
    (" - ", " + "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" ^ ", " | "),
    (" & ", " | "),
    (" | ", " & "),
    ("!", ""),
    ("~", ""),
]

CONTROL_WORDS = re.compile(r"valid|ready|state|req|grant|ack|full|empty|count|ptr|busy|idle|done|credit|deficit|head|tail|start|last|first|pop|push|take|free|park|abort|halt|timeout|enable")


def candidate_lines(path):
    """Lines of logic that an operator can change, outside assertions."""
    lines = open(path).read().split("\n")
    out = []
    in_assert = False
    in_ports = False
    for number, text in enumerate(lines, start=1):
        code = text.split("//", 1)[0]
        stripped = code.strip()
        if stripped.startswith("`ifndef SYNTHESIS"):
            in_assert = True
        if in_assert:
            if stripped.startswith("`endif"):
                in_assert = False
            continue
        if re.match(r"\s*module\b", code):
            in_ports = True
        if in_ports:
            if ");" in code:
                in_ports = False
            continue
        if not stripped or re.match(r"(input|output|logic|localparam|parameter|typedef|import|function|endfunction|return\b)", stripped):
            continue
        if re.search(r"\b(for|genvar)\b", stripped):
            continue
        if any(op in code for op, _ in OPERATORS):
            out.append((number, text))
    return out


def pick_fault(text):
    code, _, comment = text.partition("//")
    for old, new in OPERATORS:
        if old == "<" and "<=" in code:
            continue
        idx = code.find(old)
        if old == "!" and idx >= 0 and code[idx:idx + 2] == "!=":
            continue
        if idx >= 0:
            mutated = code[:idx] + new + code[idx + len(old):]
            return text, mutated + (("//" + comment) if comment else "")
    return None


def shuf(items, count, seed):
    """Draw count items with coreutils shuf and a fixed random source."""
    if not items:
        return []
    source = os.path.join(ROOT, "build", "mutants", f"random_{seed}")
    os.makedirs(os.path.dirname(source), exist_ok=True)
    with open(source, "wb") as handle:
        handle.write((str(seed) * 4096).encode())
    proc = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                          input="\n".join(str(i) for i in range(len(items))) + "\n",
                          capture_output=True, text=True, check=True)
    return [items[int(i)] for i in proc.stdout.split()]


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--units", required=True, help="comma list of units for the first draw")
    ap.add_argument("--count", type=int, default=30)
    ap.add_argument("--seed", type=int, default=1)
    ap.add_argument("--add", action="store_true", help="add rows for units not yet in the table")
    opts = ap.parse_args()

    rows = []
    if os.path.exists(TABLE):
        if not opts.add:
            sys.exit("the table exists; it is drawn once (use --add for new units)")
        rows = list(csv.DictReader(open(TABLE), delimiter="\t"))
    drawn_files = {row["file"] for row in rows}
    units = opts.units.split(",")

    control, data = [], []
    for unit in units:
        for path in sorted(glob.glob(os.path.join(ROOT, "rtl", unit, "*.sv"))):
            rel = os.path.relpath(path, ROOT)
            if rel in drawn_files:
                continue
            for number, text in candidate_lines(path):
                target = control if CONTROL_WORDS.search(text) else data
                target.append((unit, rel, number, text))

    picks = shuf(control, opts.count // 2, opts.seed) + shuf(data, opts.count - opts.count // 2, opts.seed + 1)
    next_id = 1 + max([int(r["id"]) for r in rows] or [0])
    for unit, rel, number, text in picks:
        fault = pick_fault(text)
        if fault is None:
            continue
        old, new = fault
        tested = os.path.basename(rel)[len("ilc_"):-len(".sv")].split("_")[0]
        rows.append(dict(id=next_id, unit=tested, file=rel, line=number,
                         cls="control" if (unit, rel, number, text) in control else "data",
                         old=old.strip(), new=new.strip(), test="", sim="p", seconds="", note=""))
        next_id += 1

    with open(TABLE, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t")
        writer.writeheader()
        for row in rows:
            row = dict(row)
            if "cls" in row:
                row["class"] = row.pop("cls")
            writer.writerow({k: row.get(k, "") for k in FIELDS})
    print(f"{len(rows)} rows in {os.path.relpath(TABLE, ROOT)}")


if __name__ == "__main__":
    main()
