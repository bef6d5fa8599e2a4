#!/usr/bin/env python3
"""Table of routed blocks from the layout flow's reports, in RST, and the
checks of every block against the layout rules."""

import argparse
import json
import os
import re
import sys

CORNERS = ("WC", "BC")
SLACK_KEYS = [f"{check}_{corner}" for corner in CORNERS for check in ("setup", "hold")]
COUNT_KEYS = ["cells", "tie_cells", "area", "core_area", "unrouted", "routed", "drc_final", "antennas",
              "constraint_gaps", "exceptions", "clocks", "clock_period"]
DRC_KEY = "detailedroute__route__drc_errors"
DRC_UNCOUNTED_KEY = "detailedroute__route__drc_errors_not_counted"
DEFAULT_SDC = os.path.join(os.path.dirname(os.path.abspath(__file__)), "ilc.sdc")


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
            key, text = words
            # A slack of none means that no path was timed.
            if key in SLACK_KEYS and text == "none":
                values[key] = None
                continue
            try:
                values[key] = float(text)
            except ValueError:
                raise ReportError(f"{path}:{number}: not a number '{text}'")
    missing = [key for key in COUNT_KEYS + SLACK_KEYS if key not in values]
    if missing:
        raise ReportError(f"{path}: no {', '.join(missing)}")
    return values


def read_drc(path):
    if not os.path.isfile(path):
        raise ReportError(f"missing report {path}")
    with open(path) as report:
        try:
            metrics = json.load(report)
        except json.JSONDecodeError as error:
            raise ReportError(f"{path}: {error}")
    if DRC_KEY not in metrics:
        raise ReportError(f"{path}: no {DRC_KEY}")
    return int(metrics[DRC_KEY]), int(metrics.get(DRC_UNCOUNTED_KEY, 0))


def read_word(path):
    if not os.path.isfile(path):
        return None
    with open(path) as word_file:
        return word_file.read().strip()


def sdc_period(path):
    """The period of i_clk as the SDC states it, a number or one variable."""
    with open(path) as sdc:
        text = sdc.read()
    clock = re.search(r"^\s*create_clock\s+.*-name\s+i_clk\b.*-period\s+(\S+)", text, re.M)
    if not clock:
        raise ReportError(f"{path}: no create_clock of i_clk with a period")
    period = clock.group(1)
    if period.startswith("$"):
        setting = re.search(rf"^\s*set\s+{re.escape(period[1:])}\s+(\S+)\s*$", text, re.M)
        if not setting:
            raise ReportError(f"{path}: cannot find the value of {period}")
        period = setting.group(1)
    try:
        return float(period)
    except ValueError:
        raise ReportError(f"{path}: period '{period}' is not a number")


def status_misses(base, row, layout_needed=True):
    misses = []
    if layout_needed:
        layout = read_word(os.path.join(base, "layout.status"))
        if layout != "pass":
            misses.append("layout run failed" if layout else "layout run not recorded")
    row["equal"] = read_word(os.path.join(base, "eq.status")) or "not run"
    if row["equal"] != "pass":
        misses.append(f"equivalence {row['equal']}")
    return misses


def block_row(build, block, period, with_status):
    base = os.path.join(build, block)

    # A glue block without cells has nothing to lay out, and only its
    # equivalence is checked.
    if os.path.isfile(os.path.join(base, "wiring_only.txt")):
        row = dict(block=block, size="glue", wiring=True, misses=[])
        if with_status:
            row["misses"] = status_misses(base, row)
        return row

    reports = os.path.join(base, "reports", "asap7", block, "base")
    logs = os.path.join(base, "logs", "asap7", block, "base")
    summary = read_summary(os.path.join(reports, "6_ilc_summary.rpt"))
    drc, uncounted = read_drc(os.path.join(logs, "5_2_route.json"))
    size = read_word(os.path.join(base, "size.txt"))
    if not size:
        raise ReportError(f"missing or empty {os.path.join(base, 'size.txt')}")

    row = dict(block=block, size=size, drc=drc, **summary)
    row["utilization"] = 100.0 * summary["area"] / summary["core_area"]

    misses = []
    # A block of tie cells alone, such as a glue block that drives constant
    # outputs, has no path to time. A routed block without any cell is not
    # such a block.
    constants_only = 0 < summary["cells"] == summary["tie_cells"]
    for key in SLACK_KEYS:
        slack = summary[key]
        if slack is None:
            if not constants_only:
                misses.append(f"no timed path for {key.replace('_', ' ')}")
        elif slack < 0:
            misses.append(f"{key.replace('_', ' ')} slack {slack:.1f} ps")
    if summary["clocks"] != 1:
        misses.append(f"{int(summary['clocks'])} clocks, not 1")
    if summary["clock_period"] != period:
        misses.append(f"i_clk timed at {summary['clock_period']:.1f} ps, the SDC states {period:.1f} ps")
    if summary["constraint_gaps"]:
        misses.append(f"{int(summary['constraint_gaps'])} constraint gaps (6_ilc_constraints.rpt)")
    if summary["exceptions"]:
        misses.append(f"{int(summary['exceptions'])} exceptions or other constraints beyond the clock "
                      f"and port delays (6_ilc_constraints.sdc)")
    if summary["unrouted"] or not summary["routed"]:
        misses.append(f"not routed ({int(summary['unrouted'])} nets without wire)")
    if drc:
        misses.append(f"{drc} router DRC violations")
    if uncounted:
        misses.append(f"{uncounted} router DRC violations not counted")
    if summary["drc_final"]:
        misses.append(f"{int(summary['drc_final'])} DRC violations in the final layout (6_ilc_drc.rpt)")
    if summary["antennas"]:
        misses.append(f"{int(summary['antennas'])} antenna violations (6_ilc_antennas.rpt)")

    if with_status:
        misses += status_misses(base, row)

    row["misses"] = misses
    return row


def slack_text(value):
    return "no path" if value is None else f"{value:.1f}"


def rst_table(rows, with_status):
    header = ["Block", "Size", "Cells", "Area (um2)", "Utilization"]
    for corner in CORNERS:
        header += [f"Setup {corner} (ps)", f"Hold {corner} (ps)"]
    header += ["DRC", "Unrouted"]
    if with_status:
        header.append("Equal")
    header.append("Met")
    lines = [".. list-table::", "   :header-rows: 1", ""]
    body = [header]
    for row in rows:
        if row.get("wiring"):
            cells = [f"``{row['block']}``", row["size"], "0"] + ["-"] * (len(header) - 4)
            if with_status:
                cells[-1] = "yes" if row["equal"] == "pass" else row["equal"]
            body.append(cells + ["wiring only" if not row["misses"] else "no"])
            continue
        cells = [f"``{row['block']}``", row["size"], f"{int(row['cells']):,}", f"{row['area']:,.0f}",
                 f"{row['utilization']:.0f}%"]
        for corner in CORNERS:
            cells += [slack_text(row[f"setup_{corner}"]), slack_text(row[f"hold_{corner}"])]
        cells += [str(row["drc"]), str(int(row["unrouted"]))]
        if with_status:
            cells.append("yes" if row["equal"] == "pass" else row["equal"])
        cells.append("no" if row["misses"] else "yes")
        body.append(cells)
    for cells in body:
        lines.append(f"   * - {cells[0]}")
        lines.extend(f"     - {cell}" for cell in cells[1:])
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/pnr")
    parser.add_argument("--sdc", default=DEFAULT_SDC, help="SDC that states the clock period")
    parser.add_argument("--status", action="store_true",
                        help="also require a passed layout run and equivalence check")
    parser.add_argument("blocks", nargs="+")
    args = parser.parse_args()

    try:
        period = sdc_period(args.sdc)
    except (OSError, ReportError) as error:
        sys.exit(f"cannot read the clock period: {error}")

    rows = []
    failures = []
    for block in args.blocks:
        try:
            rows.append(block_row(args.build, block, period, args.status))
        except ReportError as error:
            failures.append(f"{block}: {error}")

    if rows:
        print(rst_table(rows, args.status))
    missed = [row for row in rows if row["misses"]]
    if missed:
        print()
    for row in missed:
        print(f"{row['block']} missed: {'; '.join(row['misses'])}")
    for failure in failures:
        print(failure, file=sys.stderr)
    if failures:
        sys.exit(1)
    if missed:
        sys.exit(2)


if __name__ == "__main__":
    main()
