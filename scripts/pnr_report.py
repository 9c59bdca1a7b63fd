#!/usr/bin/env python3
"""Layout results of each top from the flow's reports, as a reStructuredText table."""

import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")


class ReportError(Exception):
    pass


def flow_folder(work, kind):
    folders = sorted((work / kind / "asap7").glob("*/base"))
    if len(folders) != 1:
        raise ReportError(f"{work}: expected one design under {kind}/asap7")
    return folders[0]


def metrics(path, keys):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    data = json.loads(path.read_text())
    values = {}
    for key in keys:
        if key not in data:
            raise ReportError(f"{path}: no {key}")
        values[key] = data[key]
    return values


def corner_report(path):
    """Slack by corner and routed nets, written by pnr/corner_report.tcl."""
    if not path.is_file():
        raise ReportError(f"missing {path}")
    slack = {}
    nets = None
    slack_line = re.compile(r"slack (\w+) (setup|hold) worst (-?[\d.]+) total (-?[\d.]+)$")
    nets_line = re.compile(r"nets routed (\d+) unrouted (\d+)$")
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if match := slack_line.match(line):
            corner, check, worst, total = match.groups()
            slack[(corner, check)] = (float(worst), float(total))
        elif match := nets_line.match(line):
            nets = (int(match.group(1)), int(match.group(2)))
        else:
            raise ReportError(f"{path}:{number}: unread line: {line!r}")
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in slack:
                raise ReportError(f"{path}: no {check} slack at {corner}")
    if nets is None:
        raise ReportError(f"{path}: no net count")
    return slack, nets


def route_violations(logs):
    """The router's violation count, which its log and its metrics must agree on."""
    log = logs / "5_2_route.log"
    if not log.is_file():
        raise ReportError(f"missing {log}")
    counts = re.findall(r"Number of violations = (\d+)", log.read_text())
    if not counts:
        raise ReportError(f"{log}: no violation count")
    metric = metrics(logs / "5_2_route.json", ["detailedroute__route__drc_errors"])
    count = int(metric["detailedroute__route__drc_errors"])
    if count != int(counts[-1]):
        raise ReportError(f"{log}: last count {counts[-1]} against {count} in the metrics")
    return count


def top_results(work):
    reports = flow_folder(work, "reports")
    logs = flow_folder(work, "logs")
    top = reports.parent.name
    slack, nets = corner_report(reports / "6_corners.rpt")
    final = metrics(
        logs / "6_report.json",
        [
            "finish__design__instance__count__stdcell",
            "finish__design__instance__count__macros",
            "finish__design__instance__area",
            "finish__design__instance__utilization",
            "finish__design__core__area",
        ],
    )
    return {
        "top": top,
        "slack": slack,
        "routed": nets[0],
        "unrouted": nets[1],
        "violations": route_violations(logs),
        "cells": int(final["finish__design__instance__count__stdcell"]),
        "macros": int(final["finish__design__instance__count__macros"]),
        "area": float(final["finish__design__instance__area"]),
        "core": float(final["finish__design__core__area"]),
        "utilization": float(final["finish__design__instance__utilization"]),
    }


def failures(result):
    found = []
    if result["unrouted"]:
        found.append(f"{result['unrouted']} unrouted nets")
    if result["violations"]:
        found.append(f"{result['violations']} router DRC violations")
    for (corner, check), (worst, _) in sorted(result["slack"].items()):
        if worst < 0:
            found.append(f"{check} slack {worst:.1f} ps at {corner}")
    return found


def table(rows):
    widths = [max(len(row[column]) for row in rows) for column in range(len(rows[0]))]
    rule = " ".join("=" * width for width in widths)
    lines = [rule]
    for index, row in enumerate(rows):
        lines.append(" ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip())
        if index == 0:
            lines.append(rule)
    lines.append(rule)
    return "\n".join(lines)


# Exit 2 on a missing or unread report, 1 where a top fails sign-off
def main(arguments):
    if not arguments:
        print("usage: pnr_report.py WORK_DIR...", file=sys.stderr)
        return 2
    try:
        results = [top_results(Path(argument)) for argument in arguments]
    except (ReportError, ValueError, json.JSONDecodeError) as error:
        print(f"pnr_report: {error}", file=sys.stderr)
        return 2

    rows = [["result"] + [f"``{result['top']}``" for result in results]]
    rows.append(["nets routed"] + [f"{r['routed']:,} of {r['routed'] + r['unrouted']:,}" for r in results])
    rows.append(["router DRC violations"] + [str(r["violations"]) for r in results])
    for corner in CORNERS:
        for check in CHECKS:
            rows.append(
                [f"{check} slack, {corner} (worst, total)"]
                + [
                    "{:+.1f} ps, {:.1f} ps".format(*r["slack"][(corner, check)])
                    for r in results
                ]
            )
    rows.append(["standard cells, taps included"] + [f"{r['cells']:,}" for r in results])
    rows.append(["macros"] + [str(r["macros"]) for r in results])
    rows.append(["cell and macro area"] + [f"{r['area']:,.0f} um^2" for r in results])
    rows.append(["core area"] + [f"{r['core']:,.0f} um^2" for r in results])
    rows.append(["utilization"] + [f"{100 * r['utilization']:.0f} %" for r in results])
    print(table(rows))

    status = 0
    for result in results:
        for failure in failures(result):
            print(f"pnr_report: {result['top']}: {failure}", file=sys.stderr)
            status = 1
    return status


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
