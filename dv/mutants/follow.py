#!/usr/bin/env python3
"""Move each mutant row whose text has left its line to the same statement's new line.

For a stale row, the newest commit whose copy of the file holds the row's text
at the row's line is taken as the row's origin. That copy is compared with the
file in the work tree (git's histogram diff), and the row follows its line only
where the diff keeps that line unchanged. A line that the diff removes or
rewrites is printed as gone or ambiguous, with the places where equal text now
stands, and its row is left for a decision. Every move is printed. Without
--write the table is not changed.
"""
import argparse
import csv
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLES = ("table.tsv", "planted.tsv")
HUNK = re.compile(r"^@@ -(\d+)(?:,(\d+))? \+(\d+)(?:,(\d+))? @@")
CONTEXT = 3


def git(*args, check=True):
    return subprocess.run(["git", *args], cwd=ROOT, capture_output=True, text=True, check=check).stdout


def file_lines(text):
    return text.split("\n")


def holds(lines, line, old):
    return 0 < line <= len(lines) and lines[line - 1].strip() == old


def origin(path, line, old):
    """Newest commit of HEAD's history whose copy of path has old at line."""
    for commit in git("log", "--format=%H", "HEAD", "--", path).split():
        text = subprocess.run(["git", "show", f"{commit}:{path}"], cwd=ROOT, capture_output=True, text=True)
        if text.returncode == 0 and holds(file_lines(text.stdout), line, old):
            return commit
    return None


def line_map(commit, path):
    """Old line number to new line number for every line the diff keeps."""
    diff = git("diff", "--histogram", "-U0", commit, "--", path)
    hunks = []
    for text in diff.splitlines():
        found = HUNK.match(text)
        if found:
            old_start, old_len, new_start, new_len = (int(g) if g is not None else 1 for g in found.groups())
            hunks.append((old_start, old_len, new_start, new_len))

    def new_line(old):
        shift = 0
        for hunk in hunks:
            old_start, old_len, new_start, new_len = hunk
            # A hunk that removes nothing inserts after its start line.
            if old_len == 0 and old <= old_start:
                break
            if old_len and old < old_start:
                break
            if old_len and old < old_start + old_len:
                return None, hunk
            shift += new_len - old_len
        return old + shift, None

    return new_line


def follow(row, write_rows):
    path = os.path.join(ROOT, row["file"])
    if not os.path.exists(path):
        print(f"GONE      row {row['id']}: {row['file']} no longer exists")
        return False
    lines = file_lines(open(path).read())
    line = int(row["line"])
    if holds(lines, line, row["old"]):
        return True
    equal = [n for n, text in enumerate(lines, start=1) if text.strip() == row["old"]]
    commit = origin(row["file"], line, row["old"])
    if commit is None:
        print(f"AMBIGUOUS row {row['id']}: no commit holds '{row['old']}' at {row['file']}:{line}; "
              f"equal text now at {equal or 'no line'}")
        return False
    new_line = line_map(commit, row["file"])
    moved, hunk = new_line(line)
    short = commit[:8]
    if moved is None:
        old_start, old_len, new_start, new_len = hunk
        if new_len == 0:
            print(f"GONE      row {row['id']}: {row['file']}:{line} (at {short}) was removed with "
                  f"lines {old_start}-{old_start + old_len - 1}; equal text in the file at {equal or 'no line'}")
            return False
        inside = [n for n in equal if new_start <= n < new_start + new_len]
        print(f"AMBIGUOUS row {row['id']}: {row['file']}:{line} (at {short}) lies in a changed block, "
              f"old {old_start}-{old_start + old_len - 1}, new {new_start}-{new_start + new_len - 1}; "
              f"equal text in that block at {inside or 'no line'}, in the file at {equal or 'no line'}")
        return False
    if not holds(lines, moved, row["old"]):
        print(f"AMBIGUOUS row {row['id']}: {row['file']}:{line} (at {short}) maps to {moved}, "
              f"which does not hold the row's text")
        return False

    # A line kept alone in rewritten code may be another statement with equal
    # text, so the kept lines around it are counted too.
    around = [n for n in range(line - CONTEXT, line + CONTEXT + 1) if n != line and n > 0]
    kept = sum(1 for n in around if new_line(n)[0] is not None)
    weak = "" if kept == len(around) else f" (only {kept} of {len(around)} neighbouring lines kept: check it)"
    print(f"MOVED     row {row['id']}: {row['file']}:{line} -> {moved} (from {short}){weak}")
    write_rows[row["id"]] = str(moved)
    return True


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--write", action="store_true", help="write the moves into the tables")
    opts = ap.parse_args()

    unsettled = 0
    for name in TABLES:
        path = os.path.join(ROOT, "dv", "mutants", name)
        raw = open(path, newline="").read()
        ending = "\r\n" if "\r\n" in raw else "\n"
        text = raw.replace("\r\n", "\n").split("\n")
        comments = [t for t in text if t.startswith("#")]
        body = [t for t in text if t and not t.startswith("#")]
        reader = csv.DictReader(body, delimiter="\t")
        rows = list(reader)
        moves = {}
        print(f"{name}: {len(rows)} rows")
        for row in rows:
            if not follow(row, moves):
                unsettled += 1
        if moves and opts.write:
            for row in rows:
                row["line"] = moves.get(row["id"], row["line"])
            with open(path, "w", newline="") as out:
                for comment in comments:
                    out.write(comment + ending)
                writer = csv.DictWriter(out, fieldnames=reader.fieldnames, delimiter="\t", lineterminator=ending)
                writer.writeheader()
                writer.writerows(rows)
        if moves:
            print(f"{name}: {len(moves)} rows moved" + ("" if opts.write else " (not written, use --write)"))
    if unsettled:
        print(f"{unsettled} rows left for a decision")
    return 1 if unsettled else 0


if __name__ == "__main__":
    sys.exit(main())
