#!/usr/bin/env python3
"""Table of routed blocks from the layout flow's reports, in RST."""

import argparse
import json
import os
import sys

CORNERS = ("WC", "BC")
SUMMARY_KEYS = ["cells", "area", "core_area", "unrouted"] + [
    f"{check}_{corner}" for corner in CORNERS for check in ("setup", "hold")]
DRC_KEY = "detailedroute__route__drc_errors"


class ReportError(Exception):
    pass


def read_summary(path):
    if not os.path.isfile(path):
        raise ReportError(f"missing report {path}")
    values = {}
    with open(path) as report:
        for number, line in enumerate(report, 1):
            words = line.split()
            if not words:
                continue
            if len(words) != 2:
                raise ReportError(f"{path}:{number}: cannot parse '{line.strip()}'")
            try:
                values[words[0]] = float(words[1])
            except ValueError:
                raise ReportError(f"{path}:{number}: not a number '{words[1]}'")
    missing = [key for key in SUMMARY_KEYS if key not in values]
    if missing:
        raise ReportError(f"{path}: no {', '.join(missing)}")
    return values


def read_drc(path):
    if not os.path.isfile(path):
        raise ReportError(f"missing report {path}")
    with open(path) as report:
        metrics = json.load(report)
    if DRC_KEY not in metrics:
        raise ReportError(f"{path}: no {DRC_KEY}")
    return int(metrics[DRC_KEY])


def block_row(build, block):
    base = os.path.join(build, block)
    # A glue block without cells has nothing to lay out.
    if os.path.isfile(os.path.join(base, "wiring_only.txt")):
        return dict(block=block, size="glue", wiring=True, met=True)
    reports = os.path.join(base, "reports", "asap7", block, "base")
    logs = os.path.join(base, "logs", "asap7", block, "base")
    summary = read_summary(os.path.join(reports, "6_ilc_summary.rpt"))
    drc = read_drc(os.path.join(logs, "5_2_route.json"))
    size_path = os.path.join(base, "size.txt")
    if not os.path.isfile(size_path):
        raise ReportError(f"missing {size_path}")
    with open(size_path) as size_file:
        size = size_file.read().strip()
    if not size:
        raise ReportError(f"{size_path} is empty")
    row = dict(block=block, size=size, drc=drc, **summary)
    row["utilization"] = 100.0 * summary["area"] / summary["core_area"]
    row["met"] = (drc == 0 and summary["unrouted"] == 0
                  and all(summary[f"{check}_{corner}"] >= 0
                          for corner in CORNERS for check in ("setup", "hold")))
    return row


def slack_text(slack):
    # The timer gives a huge slack where no constrained path exists, as in a
    # block whose outputs are tied off.
    return "no path" if slack >= 1e30 else f"{slack:.1f}"


def rst_table(rows):
    header = ["Block", "Size", "Cells", "Area (um2)", "Utilization"]
    for corner in CORNERS:
        header += [f"Setup {corner} (ps)", f"Hold {corner} (ps)"]
    header += ["DRC", "Unrouted", "Met"]
    lines = [".. list-table::", "   :header-rows: 1", ""]
    body = [header]
    for row in rows:
        if row.get("wiring"):
            body.append([f"``{row['block']}``", row["size"], "0"] + ["-"] * (len(header) - 4) + ["wiring only"])
            continue
        cells = [f"``{row['block']}``", row["size"], f"{int(row['cells']):,}", f"{row['area']:,.0f}",
                 f"{row['utilization']:.0f}%"]
        for corner in CORNERS:
            cells += [slack_text(row[f"setup_{corner}"]), slack_text(row[f"hold_{corner}"])]
        cells += [str(row["drc"]), str(int(row["unrouted"])), "yes" if row["met"] else "no"]
        body.append(cells)
    for cells in body:
        lines.append(f"   * - {cells[0]}")
        lines.extend(f"     - {cell}" for cell in cells[1:])
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/pnr")
    parser.add_argument("--allow-missing", action="store_true",
                        help="list blocks without reports instead of failing")
    parser.add_argument("blocks", nargs="+")
    args = parser.parse_args()

    rows = []
    failures = []
    for block in args.blocks:
        try:
            rows.append(block_row(args.build, block))
        except (ReportError, json.JSONDecodeError) as error:
            failures.append(f"{block}: {error}")

    if rows:
        print(rst_table(rows))
    for failure in failures:
        print(failure, file=sys.stderr)
    if failures and not args.allow_missing:
        sys.exit(1)
    if any(not row["met"] for row in rows):
        sys.exit(2)


if __name__ == "__main__":
    main()
