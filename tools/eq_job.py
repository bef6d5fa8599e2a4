#!/usr/bin/env python3
"""Write the eqcheck job that proves a routed block against its RTL reference."""

import argparse
import os
import sys

X_KINDS = {"x", "z", "undriven", "full_case", "parallel_case"}


def finding_kinds(path):
    kinds = set()
    with open(path) as findings:
        for line in findings:
            words = line.split()
            if words:
                kinds.add(words[0])
    return kinds


def quoted(items):
    return "[" + ", ".join(f"'{item}'" for item in items) + "]"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--findings", required=True)
    parser.add_argument("--clock", action="append", default=None)
    parser.add_argument("--budget", type=int, default=1800)
    parser.add_argument("libs", nargs="+")
    args = parser.parse_args()

    folder = os.path.dirname(os.path.abspath(args.out))
    if not os.path.isfile(args.findings):
        sys.exit(f"missing findings file {args.findings}")
    kinds = finding_kinds(args.findings)
    if "stop" in kinds:
        sys.exit("the reference was not written (finding 'stop')")

    golden = ["in/ref.v"]
    if os.path.isfile(os.path.join(folder, "in/ref.v.boxes")):
        golden.append("in/ref.v.boxes")
    candidate = ["in/net.v"] + golden[1:]

    # An x of the reference (an array read past its end, an undriven bit)
    # lets any value pass, as in synthesis.
    x_rule = "dont_care" if kinds & X_KINDS else "free"

    lines = [
        "input_paths:",
        f"  - {quoted(golden)}",
        f"  - {quoted(candidate)}",
        f"verilog_design1_top: '{args.top}'",
        f"verilog_design2_top: '{args.top}'",
        f"liberty_files: {quoted(os.path.abspath(lib) for lib in args.libs)}",
        "mode: replace",
        f"golden_x: {x_rule}",
        "coarse_cells: true",
        f"clock: {quoted(args.clock or ['i_clk'])}",
        "hints: ['in/stages']",
        f"budget_wall_s: {args.budget}",
        "report_json: 'report.json'",
    ]
    with open(args.out, "w") as job:
        job.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
