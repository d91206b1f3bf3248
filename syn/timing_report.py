#!/usr/bin/env python3
"""Print the worst setup slack of each synthesized unit and its path.

Usage: timing_report.py BUILD_DIR UNIT...

The verdict follows the estimate of the layout, not the ideal-clock report,
whose nets are not yet buffered. A build for speed chooses its own period, so
the margin adds what that period leaves of the clock. A missing or unreadable
report fails like a missed clock.
"""

import re
import sys
from pathlib import Path

ENDPOINT_RE = re.compile(r"^Endpoint (?P<pin>\S+), slack (?P<slack>-?\d+(?:\.\d+)?)\s*$")
STARTPOINT_RE = re.compile(
    r"^Startpoint (?P<pin>\S+), (?P<edge>rising|falling) edge of (?P<clock>\S+)"
)
SLACK_RE = re.compile(r"^\s*(?P<slack>-?\d+(?:\.\d+)?)\s+slack\b")
ESTIMATE_RE = re.compile(
    r"^Path from (?P<start>\S+) to (?P<end>\S+): starts at \S+, arrives at \S+, "
    r"is needed at \S+, slack (?P<slack>-?\d+(?:\.\d+)?)\s*$"
)
PERIOD_RE = re.compile(r"^Module \S+: period (?P<period>\d+(?:\.\d+)?),")
CELLS_RE = re.compile(r"^cells (?P<cells>\d+)\s*$", re.MULTILINE)

# Register cells carry a tag after the bit name, as in q[3]$_DFF_PN0_/D
REGISTER_TAG_RE = re.compile(r"\$_[A-Za-z0-9_]+_/\w+$")


class ReportError(Exception):
    pass


def point_name(pin):
    return REGISTER_TAG_RE.sub("", pin)


def read_worst_path(report):
    lines = report.read_text().splitlines()
    endpoint = None
    for index, line in enumerate(lines):
        endpoint = ENDPOINT_RE.match(line)
        if endpoint:
            break
    if endpoint is None:
        raise ReportError(f"{report}: no endpoint with a slack")

    startpoint = STARTPOINT_RE.match(lines[index + 1]) if index + 1 < len(lines) else None
    if startpoint is None:
        raise ReportError(f"{report}: no startpoint after the first endpoint")

    # The slack at the end of the path must agree with the endpoint line
    path_slack = None
    for line in lines[index + 2:]:
        if line.startswith("Endpoint "):
            break
        match = SLACK_RE.match(line)
        if match:
            path_slack = float(match.group("slack"))
    slack = float(endpoint.group("slack"))
    if path_slack is None or abs(path_slack - slack) > 1e-3:
        raise ReportError(
            f"{report}: path slack {path_slack} does not match endpoint slack {slack}"
        )

    return {
        "slack": slack,
        "start": point_name(startpoint.group("pin")),
        "end": point_name(endpoint.group("pin")),
        "clock": startpoint.group("clock"),
    }


def read_estimate(estimate):
    paths = []
    periods = []
    for line in estimate.read_text().splitlines():
        period = PERIOD_RE.match(line)
        if period:
            periods.append(float(period.group("period")))
        elif line.startswith("Path from "):
            match = ESTIMATE_RE.match(line)
            if match is None:
                raise ReportError(f"{estimate}: unparsed path line: {line}")
            paths.append(
                {
                    "slack": float(match.group("slack")),
                    "start": point_name(match.group("start")),
                    "end": point_name(match.group("end")),
                }
            )
    if not paths:
        raise ReportError(f"{estimate}: no timed path")
    if not periods:
        raise ReportError(f"{estimate}: no period")
    worst = min(paths, key=lambda path: path["slack"])
    worst["period"] = min(periods)
    return worst


def read_clock_period(clocks):
    periods = []
    for line in clocks.read_text().splitlines():
        words = line.split()
        if len(words) != 2:
            raise ReportError(f"{clocks}: unparsed line: {line}")
        try:
            periods.append(float(words[1]))
        except ValueError as error:
            raise ReportError(f"{clocks}: unparsed line: {line}") from error
    if not periods:
        raise ReportError(f"{clocks}: no clock")
    return min(periods)


def read_cells(results):
    match = CELLS_RE.search(results.read_text())
    if match is None:
        raise ReportError(f"{results}: no cell count")
    return int(match.group("cells"))


def main(argv):
    if len(argv) < 3:
        print(__doc__.strip(), file=sys.stderr)
        return 2

    build = Path(argv[1])
    units = argv[2:]
    met = violated = failed = 0

    for unit in units:
        folder = build / unit
        try:
            names = ("estimate.txt", "timing.rpt", "results.txt", "clocks.txt")
            reports = [folder / name for name in names]
            for report in reports:
                if not report.is_file():
                    raise ReportError(f"{report}: missing")
            estimate = read_estimate(reports[0])
            ideal = read_worst_path(reports[1])
            cells = read_cells(reports[2])
            clock_period = read_clock_period(reports[3])
        except (ReportError, OSError, UnicodeDecodeError) as error:
            print(f"{unit}: FAILED: {error}")
            failed += 1
            continue

        margin = estimate["slack"] + clock_period - estimate["period"]
        verdict = "met" if margin >= 0 else "VIOLATED"
        print(
            f"{unit}: {cells} cells, built for {estimate['period']:.3f} ns, "
            f"margin {margin:.3f} ns at {clock_period:.3f} ns, {verdict}"
        )
        for label, path in (("layout estimate", estimate), ("ideal clocks", ideal)):
            print(f"  {label:<16} {path['slack']:8.3f} ns  {path['start']} -> {path['end']}")
        if margin >= 0:
            met += 1
        else:
            violated += 1

    print(f"timing: {met} met, {violated} violated, {failed} without a usable report")
    return 0 if violated == 0 and failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main(sys.argv))
