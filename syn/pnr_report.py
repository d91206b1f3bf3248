#!/usr/bin/env python3

import json
import re
import sys
from pathlib import Path

CORNERS = ("slow", "fast")
CHECKS = ("setup", "hold")

NUMBER = r"-?\d+(?:\.\d+)?(?:[eE][-+]?\d+)?"
SUMMARY_LINES = {
    "slack": re.compile(
        rf"^slack (?P<corner>\w+) (?P<check>setup|hold) worst (?P<worst>{NUMBER}) "
        rf"total (?P<total>{NUMBER})$"
    ),
    "cells": re.compile(r"^cells standard (?P<standard>\d+) macros (?P<macros>\d+) fill (?P<fill>\d+)$"),
    "area": re.compile(
        rf"^area core (?P<core>{NUMBER}) standard (?P<standard>{NUMBER}) macros (?P<macros>{NUMBER})$"
    ),
    "utilization": re.compile(rf"^utilization (?P<percent>{NUMBER})$"),
    "nets": re.compile(r"^nets signal (?P<signal>\d+) unrouted (?P<unrouted>\d+)$"),
}

# Metrics of the detailed route that the flow writes beside its log
ROUTE_METRICS = {
    "drc": "detailedroute__route__drc_errors",
    "antenna": "detailedroute__antenna__violating__nets",
}


class ReportError(Exception):
    pass


def read_summary(path):
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    figures = {"slack": {}}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip():
            continue
        for name, pattern in SUMMARY_LINES.items():
            match = pattern.match(line.strip())
            if match:
                break
        else:
            raise ReportError(f"{path}:{number}: cannot read '{line}'")
        values = match.groupdict()
        if name == "slack":
            key = (values["corner"], values["check"])
            figures["slack"][key] = (float(values["worst"]), float(values["total"]))
        else:
            figures[name] = {key: float(value) for key, value in values.items()}
    for section in SUMMARY_LINES:
        if section != "slack" and section not in figures:
            raise ReportError(f"{path}: no {section} line")
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in figures["slack"]:
                raise ReportError(f"{path}: no {check} slack at the {corner} corner")
    return figures


def read_route_metrics(path):
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    try:
        metrics = json.loads(path.read_text())
    except json.JSONDecodeError as error:
        raise ReportError(f"{path}: cannot read: {error}") from error
    counts = {}
    for name, key in ROUTE_METRICS.items():
        value = metrics.get(key)
        if not isinstance(value, (int, float)) or value < 0:
            raise ReportError(f"{path}: no count under {key}")
        counts[name] = int(value)
    return counts


def main(argv):
    if len(argv) != 3:
        print("usage: pnr_report.py REPORTS_DIR LOGS_DIR", file=sys.stderr)
        return 2
    reports = Path(argv[1])
    logs = Path(argv[2])
    try:
        figures = read_summary(reports / "6_summary.rpt")
        route = read_route_metrics(logs / "5_2_route.json")
    except ReportError as error:
        print(f"pnr_report: {error}", file=sys.stderr)
        return 1

    misses = []
    print(f"{'Corner':8} {'Check':6} {'Worst (ns)':>11} {'Total (ns)':>11}")
    for corner in CORNERS:
        for check in CHECKS:
            worst, total = figures["slack"][(corner, check)]
            print(f"{corner:8} {check:6} {worst:11.3f} {total:11.3f}")
            if worst < 0:
                misses.append(f"{check} slack {worst:.3f} ns at the {corner} corner")

    area = figures["area"]
    cells = figures["cells"]
    nets = figures["nets"]
    print(f"core area {area['core'] / 1e6:.3f} mm2, standard cells {area['standard'] / 1e6:.3f} mm2, "
          f"macros {area['macros'] / 1e6:.3f} mm2")
    print(f"utilization {figures['utilization']['percent']:.1f} % of the core outside the macros")
    print(f"cells {int(cells['standard'])}, macros {int(cells['macros'])}, "
          f"fill and tap cells {int(cells['fill'])}")
    print(f"signal nets {int(nets['signal'])}, unrouted {int(nets['unrouted'])}")
    print(f"router DRC violations {route['drc']}, antenna violating nets {route['antenna']}")

    if nets["unrouted"] > 0:
        misses.append(f"{int(nets['unrouted'])} unrouted nets")
    if route["drc"] > 0:
        misses.append(f"{route['drc']} router DRC violations")
    if misses:
        print("pnr: FAILED: " + "; ".join(misses), file=sys.stderr)
        return 1
    print("pnr: met")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
