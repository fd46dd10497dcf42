#!/usr/bin/env python3
"""Layout results of every listed top."""

import os
import sys

FIELDS = ["cells", "macros", "area", "utilization", "unrouted",
          "setup_WC", "hold_WC", "setup_BC", "hold_BC"]
HEADER = ["Top", "Cells", "Macros", "Area um^2", "Util %", "Setup WC",
          "Hold WC", "Setup BC", "Hold BC", "DRC", "Unrouted", "Result"]


def read_tops(path):
    tops = []
    with open(path) as table:
        for line in table:
            words = line.split()
            if words and not words[0].startswith("#"):
                tops.append(words[0])
    return tops


def read_signoff(path):
    figures = {}
    with open(path) as report:
        for line in report:
            words = line.split()
            if len(words) != 2 or words[0] not in FIELDS:
                raise ValueError(f"unparsed line '{line.strip()}'")
            figures[words[0]] = float(words[1])
    missing = [field for field in FIELDS if field not in figures]
    if missing:
        raise ValueError("no " + ", ".join(missing))
    return figures


def count_drc(path):
    # The router writes one block per violation, each opened by its type
    with open(path) as report:
        return sum(1 for line in report if line.startswith("violation type"))


def judge(top, build):
    reports = os.path.join(build, top, "reports", "asap7", top, "base")
    logs = os.path.join(build, top, "logs", "asap7", top, "base")
    if not os.path.isdir(logs):
        return None, "not run"
    signoff = os.path.join(reports, "hf_signoff.rpt")
    drc = os.path.join(reports, "5_route_drc.rpt")
    for path in (drc, signoff):
        if not os.path.isfile(path):
            return None, f"missing {os.path.basename(path)}"
    try:
        figures = read_signoff(signoff)
    except ValueError as error:
        return None, f"hf_signoff.rpt: {error}"
    figures["drc"] = count_drc(drc)
    slacks = [figures[field] for field in FIELDS[5:]]
    clean = (figures["drc"] == 0 and figures["unrouted"] == 0
             and min(slacks) >= 0)
    return figures, "pass" if clean else "FAIL"


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: pnr_report.py BUILD_DIR TOPS_FILE")
    build, tops_file = sys.argv[1], sys.argv[2]
    rows = [HEADER]
    failed = []
    not_run = []
    for top in read_tops(tops_file):
        print(f"pnr-report: reading {top}", file=sys.stderr)
        figures, result = judge(top, build)
        if result == "not run":
            not_run.append(top)
        elif result != "pass":
            failed.append(top)
        if figures is None:
            rows.append([top] + ["-"] * 10 + [result])
            continue
        rows.append([top, f"{figures['cells']:,.0f}", f"{figures['macros']:.0f}",
                     f"{figures['area']:,.1f}", f"{figures['utilization']:.1f}"]
                    + [f"{figures[field]:+.1f}" for field in FIELDS[5:]]
                    + [f"{figures['drc']}", f"{figures['unrouted']:.0f}", result])
    widths = [max(len(row[column]) for row in rows) for column in range(len(HEADER))]
    for row in rows:
        print("  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip())
    total = len(rows) - 1
    print(f"pnr-report: {total - len(failed) - len(not_run)} of {total} tops pass")
    if failed:
        print(f"pnr-report: {len(failed)} failed or incomplete: {' '.join(failed)}")
    if not_run:
        print(f"pnr-report: {len(not_run)} not run in {build}: {' '.join(not_run)}")
    sys.exit(1 if failed or not_run else 0)


if __name__ == "__main__":
    main()
