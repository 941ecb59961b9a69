#!/usr/bin/env python3
"""Layout results table from the OpenROAD flow's reports."""

import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
# A layout whose rst_n reaches no timed clear reports recovery as none, and fails
SLACKS = ("setup_ws_ps", "hold_ws_ps", "recovery_ws_ps", "removal_ws_ps")
SIGNOFF_LINE = re.compile(
    r"^(design \S+"
    r"|(setup|hold)_(ws|tns)_ps (WC|BC) -?[0-9.]+(e[+-]?[0-9]+)?"
    r"|(recovery|removal)_ws_ps (WC|BC) (none|-?[0-9.]+(e[+-]?[0-9]+)?)"
    r"|signal_nets \d+|unrouted_nets \d+|unrouted_net \S+)$"
)
DRC_LINE = re.compile(r"^\s*(violation type:|srcs:|bbox = |comment:|$)")


class ReportError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text().splitlines()


def read_metrics(path, keys):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    try:
        metrics = json.loads(path.read_text())
    except json.JSONDecodeError as error:
        raise ReportError(f"unparsed report {path}: {error}") from error
    for key in keys:
        if key not in metrics:
            raise ReportError(f"{path} has no {key}")
    return metrics


def read_signoff(path):
    figures = {}
    for number, line in enumerate(read_text(path), 1):
        if not SIGNOFF_LINE.match(line):
            raise ReportError(f"unparsed line {number} of {path}: {line}")
        words = line.split()
        if words[0].endswith("_ps") and words[2] != "none":
            figures[(words[0], words[1])] = float(words[2])
        elif words[0] in ("signal_nets", "unrouted_nets"):
            figures[words[0]] = int(words[1])
    for corner in CORNERS:
        for kind in SLACKS:
            if (kind, corner) not in figures:
                raise ReportError(f"{path} has no {kind} at {corner}")
    if "unrouted_nets" not in figures or "signal_nets" not in figures:
        raise ReportError(f"{path} has no net count")
    return figures


def count_drc(path):
    count = 0
    for number, line in enumerate(read_text(path), 1):
        if not DRC_LINE.match(line):
            raise ReportError(f"unparsed line {number} of {path}: {line}")
        if line.strip().startswith("violation type:"):
            count += 1
    return count


def job_row(build, job):
    design, _, params = job.partition("-")
    area = build / f"pnr-{job}"
    reports = area / "reports" / "asap7" / design / "base"
    logs = area / "logs" / "asap7" / design / "base"

    signoff = read_signoff(reports / "6_signoff.txt")
    drc = count_drc(reports / "5_route_drc.rpt")
    route = read_metrics(logs / "5_2_route.json", ["detailedroute__route__drc_errors"])
    if route["detailedroute__route__drc_errors"] != drc:
        raise ReportError(
            f"{job}: the router counted {route['detailedroute__route__drc_errors']} "
            f"violations and its report lists {drc}")
    finish = read_metrics(logs / "6_report.json", [
        "finish__design__instance__count__stdcell",
        "finish__design__instance__area",
        "finish__design__instance__utilization",
    ])

    slacks = [signoff[(kind, corner)] for corner in CORNERS for kind in SLACKS]
    passed = drc == 0 and signoff["unrouted_nets"] == 0 and min(slacks) >= 0.0
    return [
        design,
        params or "default",
        f"{finish['finish__design__instance__count__stdcell']:,}",
        *[f"{slack:+.1f}" for slack in slacks],
        str(drc),
        f"{signoff['unrouted_nets']} of {signoff['signal_nets']:,}",
        f"{finish['finish__design__instance__area']:,.0f}",
        f"{100.0 * finish['finish__design__instance__utilization']:.0f} %",
        "pass" if passed else "FAIL",
    ], passed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", type=Path, required=True, help="flow work areas")
    parser.add_argument("jobs", nargs="+", help="layout jobs, design[-parameter set]")
    args = parser.parse_args()

    header = ["Unit", "Parameters", "Std cells", "Setup WC", "Hold WC", "Recov WC", "Remov WC",
              "Setup BC", "Hold BC", "Recov BC", "Remov BC", "DRC", "Unrouted", "Area um^2",
              "Util", "Result"]
    rows = []
    failed = 0
    for job in args.jobs:
        print(f"pnr-report: reading {job}", file=sys.stderr)
        try:
            row, passed = job_row(args.build, job)
        except ReportError as error:
            print(f"pnr-report: {error}", file=sys.stderr)
            row, passed = [job] + [""] * (len(header) - 2) + ["FAIL"], False
        rows.append(row)
        failed += not passed

    widths = [max(len(row[column]) for row in rows + [header]) for column in range(len(header))]
    for row in [header] + rows:
        print("  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip())
    print(f"pnr-report: {len(rows) - failed} of {len(rows)} layouts pass")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
