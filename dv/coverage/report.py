#!/usr/bin/env python3
"""Line, branch and functional coverage report from merged Verilator coverage data."""

import argparse
import collections
import glob
import os
import re
import sys
import textwrap

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
POINT = re.compile(r"^C '(.*)' (\d+)$")
BRANCH_ARMS = {"if", "else", "cond_then", "cond_else"}
BIN_TOTALS = [0, 0]
UNEXPLAINED = collections.OrderedDict(
    (kind, 0) for kind in ("RTL line groups", "branch arms", "functional bins", "cover properties"))

COUNTING = """\
How it is counted
-----------------
Verilator writes a line point for every block of statements that runs together (an always
body, an if, elsif or else body, a case item) and a branch point for each arm of every if
and ?: (the else arm included even when it is not written). Lines below are the line
points. Branches are the branch points plus the case items, since Verilator gives a case
item a line point only. A point is covered when any instance of its module reached it in
any run, so the instances of a module and the benches are merged. Toggle coverage is off.
Some code has no points and is not in the totals: continuous assignments, the bodies of
package functions, which Verilator inlines into their callers, generate branches that no
bench elaborates and files that no bench instantiates. Nothing is excluded. Every uncovered
group, arm, bin and cover property should carry a reason from dv/coverage/unreached.txt,
which says whether it cannot be reached or is reachable but not tested. Items with a reason
still count as uncovered, and the last line of the report counts those without one.
"""


# DATA

class ReportError(Exception):
    """Data that cannot be read in full, which fails the report rather than shrinking it."""


def read_points(path):
    points = []
    with open(path, encoding="utf-8", errors="replace") as handle:
        for number, line in enumerate(handle, 1):
            text = line.rstrip("\n")
            if not text.strip() or text.startswith("#"):
                continue
            match = POINT.match(text)
            if not match:
                raise ReportError("line %d of %s does not parse: %s" % (number, path, text[:80]))
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                key, _, value = item.partition("\x02")
                fields[key] = value
            fields["page"] = fields.get("page", "").split("/")[0]
            fields["f"] = os.path.normpath(fields.get("f", ""))
            points.append((fields, int(match.group(2))))
    return points


def line_set(text, line):
    """Line numbers of a point's S field ("50-52,57"), or its own line."""
    if not text or text == "None":
        return [line]
    lines = []
    for part in text.split(","):
        first, _, last = part.partition("-")
        lines.extend(range(int(first), int(last or first) + 1))
    return lines


def merge_rtl(points):
    """RTL line and branch points merged over instances: key -> (count, lines, arm)."""
    merged = {}
    for fields, count in points:
        if fields["page"] not in ("v_line", "v_branch") or not fields["f"].startswith("rtl/"):
            continue
        line = int(fields.get("l", 0))
        key = (fields["f"], fields["page"], line, fields.get("n", ""), fields.get("o", ""))
        lines = line_set(fields.get("S"), line)
        old = merged.get(key, (0, lines, fields.get("o", "")))
        merged[key] = (old[0] + count, old[1], old[2])
    return merged


def read_reasons(path):
    """Lines FILE PATTERN REASON; PATTERN is a regular expression on the source line, or *."""
    reasons = []
    if not os.path.exists(path):
        raise ReportError("no reasons file %s" % path)
    with open(path, encoding="utf-8") as handle:
        for text in handle:
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            fields = text.split(None, 2)
            if len(fields) != 3:
                raise ReportError("line of %s does not parse: %s" % (path, text[:80]))
            name, pattern, reason = fields
            reasons.append((name, None if pattern == "*" else re.compile(pattern), reason))
    return reasons


def reason_for(reasons, name, texts):
    for file_pattern, pattern, reason in reasons:
        if not re.fullmatch(file_pattern, name):
            continue
        if pattern is None or any(pattern.search(text) for text in texts):
            return reason
    return ""


def ranges(numbers):
    numbers = sorted(set(numbers))
    groups = []
    for number in numbers:
        if groups and number == groups[-1][1] + 1:
            groups[-1][1] = number
        else:
            groups.append([number, number])
    return groups


def percent(hit, total):
    return "%5.1f %%" % (100.0 * hit / total) if total else "    -  "


# SECTIONS

def run_section(runs_dir, runs):
    lines = ["Runs", "----"]
    for name in runs:
        status = os.path.join(runs_dir, name, "status")
        if os.path.exists(status):
            with open(status, encoding="utf-8") as handle:
                text = handle.read().strip()
        else:
            text = "FAIL no result (build or run did not finish)"
        lines.append("%-16s %s" % (name, text))
    return lines


def line_section(merged, reasons, annotated):
    per_file = collections.defaultdict(lambda: [0, 0, 0, 0])
    for (name, page, _, _, comment), (count, _, _) in merged.items():
        counts = per_file[name]
        if page == "v_line":
            counts[0] += count > 0
            counts[1] += 1
        if page == "v_branch" or (page == "v_line" and comment == "case"):
            counts[2] += count > 0
            counts[3] += 1

    lines = ["Line and branch coverage of the RTL", "-----------------------------------",
             "%-28s %17s %9s %17s %9s" % ("file", "lines hit/points", "", "branches hit/points", "")]
    totals = [0, 0, 0, 0]
    for name in sorted(per_file):
        counts = per_file[name]
        totals = [a + b for a, b in zip(totals, counts)]
        lines.append("%-28s %8d/%-8d %9s %8d/%-8d %9s" % (
            name, counts[0], counts[1], percent(counts[0], counts[1]),
            counts[2], counts[3], percent(counts[2], counts[3])))
    lines.append("%-28s %8d/%-8d %9s %8d/%-8d %9s" % (
        "all RTL", totals[0], totals[1], percent(totals[0], totals[1]),
        totals[2], totals[3], percent(totals[2], totals[3])))

    sources = sorted(glob.glob(os.path.join(ROOT, "rtl", "*.sv")))
    missing = [os.path.relpath(path, ROOT) for path in sources
               if os.path.relpath(path, ROOT) not in per_file]
    if missing:
        lines += [""] + textwrap.wrap("RTL files without points: " + ", ".join(missing), 96)

    # uncovered lines and arms, file by file
    lines += ["", "Uncovered RTL lines", "-------------------",
              "Annotated sources: %s (lines marked %%000000 were never reached)." % annotated]
    by_file = collections.defaultdict(lambda: ([], []))
    for (name, page, line, _, comment), (count, point_lines, arm) in merged.items():
        if count:
            continue
        if page == "v_line":
            by_file[name][0].extend(point_lines)
        elif arm in BRANCH_ARMS:
            by_file[name][1].append((line, arm))
    for name in sorted(by_file):
        with open(os.path.join(ROOT, name), encoding="utf-8", errors="replace") as handle:
            source = handle.read().split("\n")
        uncovered, arms = by_file[name]
        lines.append("")
        lines.append("%s: %d uncovered lines, %d branch arms never taken" % (
            name, len(set(uncovered)), len(arms)))
        for first, last in ranges(uncovered):
            texts = [source[number - 1] for number in range(first, last + 1)
                     if number <= len(source)]
            span = "%d" % first if first == last else "%d-%d" % (first, last)
            text = texts[0].strip() if texts else ""
            reason = reason_for(reasons, name, texts)
            lines.append("  %-11s %s" % (span, text[:76]))
            if reason:
                lines.append("  %-11s reason: %s" % ("", reason))
            else:
                UNEXPLAINED["RTL line groups"] += 1
        taken = collections.defaultdict(list)
        for line, arm in sorted(arms):
            taken[line].append(arm)
        for line in sorted(taken):
            text = source[line - 1].strip() if line <= len(source) else ""
            reason = reason_for(reasons, name, [text])
            lines.append("  %-11s arm never taken: %s: %s" % (
                "%d" % line, "/".join(taken[line]), text[:56]))
            if reason:
                lines.append("  %-11s reason: %s" % ("", reason))
            else:
                UNEXPLAINED["branch arms"] += 1
    return lines, totals


def cover_section(points, reasons):
    bins = collections.OrderedDict()
    for fields, count in sorted(points, key=lambda item: item[0].get("h", "")):
        if fields["page"] != "v_covergroup" or fields.get("bin_type") in ("ignore", "illegal"):
            continue
        name = fields.get("h", "")
        bins[name] = bins.get(name, 0) + count
    groups = collections.OrderedDict()
    for name, count in bins.items():
        group = name.rsplit(".", 1)[0]
        groups.setdefault(group, []).append((name.rsplit(".", 1)[1], count))

    lines = ["Functional coverage (dv/tb/tb_cover.sv)", "---------------------------------------"]
    hit_all = total_all = 0
    for group, entries in groups.items():
        hit = sum(1 for _, count in entries if count)
        hit_all += hit
        total_all += len(entries)
        lines.append("%-40s %4d/%-4d bins %s" % (group, hit, len(entries),
                                                 percent(hit, len(entries))))
        for bin_name, count in entries:
            if not count:
                reason = reason_for(reasons, "cover", ["%s.%s" % (group, bin_name)])
                lines.append("    not hit: %s" % bin_name)
                if reason:
                    lines.append("        reason: %s" % reason)
                else:
                    UNEXPLAINED["functional bins"] += 1
    lines.append("%-40s %4d/%-4d bins %s" % ("all covergroups", hit_all, total_all,
                                             percent(hit_all, total_all)))
    BIN_TOTALS[:] = [hit_all, total_all]

    properties = collections.OrderedDict()
    for fields, count in points:
        if fields["page"] != "v_user" or not fields["f"].startswith("rtl/"):
            continue
        key = "%s:%s %s" % (fields["f"], fields.get("l", ""), fields.get("o", ""))
        properties[key] = properties.get(key, 0) + count
    lines += ["", "Cover properties of the RTL", "---------------------------"]
    for key in sorted(properties):
        lines.append("%-60s %s" % (key, "hit %d times" % properties[key] if properties[key]
                                   else "NOT HIT"))
        if not properties[key]:
            reason = reason_for(reasons, "property", [key])
            if reason:
                lines.append("    reason: %s" % reason)
            else:
                UNEXPLAINED["cover properties"] += 1
    return lines


def check(results, name, ok, text):
    results.append(ok)
    return "%-44s %s" % (name, ("PASS " if ok else "FAIL ") + text)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--data", required=True, help="merged coverage data")
    parser.add_argument("--status", required=True, help="folder with a status folder per run")
    parser.add_argument("--annotated", required=True, help="annotated source folder")
    parser.add_argument("--reasons", default=os.path.join(ROOT, "dv", "coverage", "unreached.txt"))
    parser.add_argument("--out", required=True)
    parser.add_argument("--min-lines", type=float, default=90.0, help="percent of line points")
    parser.add_argument("--min-branches", type=float, default=90.0, help="percent of branches")
    parser.add_argument("runs", nargs="+")
    args = parser.parse_args()

    try:
        points = read_points(args.data)
        reasons = read_reasons(args.reasons)
    except (OSError, ReportError) as error:
        print("error: %s" % error, file=sys.stderr)
        print("0 passed, 1 failed")
        return 1
    merged = merge_rtl(points)
    lines_text, totals = line_section(merged, reasons, args.annotated)
    cover_text = cover_section(points, reasons)
    text = ["Coverage of the RTL and of the top-level functional points", ""]
    text += run_section(args.status, args.runs) + [""]
    text += COUNTING.splitlines() + [""]
    text += lines_text + [""]
    text += cover_text
    missing = ", ".join("%d %s" % (count, kind) for kind, count in UNEXPLAINED.items() if count)
    text += ["", "Uncovered items without a reason in %s: %s" % (
        os.path.relpath(args.reasons, ROOT), missing or "none")]

    # A section without points is a failed check, never an empty pass
    results = []
    rtl_properties = sum(1 for fields, _ in points
                         if fields["page"] == "v_user" and fields["f"].startswith("rtl/"))
    rtl_pages = collections.Counter(page for (_, page, _, _, _) in merged)
    checks = [
        check(results, "RTL line points present", rtl_pages["v_line"] > 0,
              "%d points" % rtl_pages["v_line"]),
        check(results, "RTL branch points present", rtl_pages["v_branch"] > 0,
              "%d points" % rtl_pages["v_branch"]),
        check(results, "functional bins present", BIN_TOTALS[1] > 0, "%d bins" % BIN_TOTALS[1]),
        check(results, "RTL cover properties present", rtl_properties > 0,
              "%d points" % rtl_properties),
        check(results, "lines at least %g %%" % args.min_lines,
              totals[1] > 0 and 100.0 * totals[0] / totals[1] >= args.min_lines,
              "%d of %d, %s" % (totals[0], totals[1], percent(totals[0], totals[1]).strip())),
        check(results, "branches at least %g %%" % args.min_branches,
              totals[3] > 0 and 100.0 * totals[2] / totals[3] >= args.min_branches,
              "%d of %d, %s" % (totals[2], totals[3], percent(totals[2], totals[3]).strip())),
        check(results, "every uncovered item has a reason", not missing, missing or "none left"),
    ]
    text += ["", "Checks", "------"] + checks
    passed = sum(results)
    text += ["%d passed, %d failed" % (passed, len(results) - passed)]
    with open(args.out, "w", encoding="utf-8") as handle:
        handle.write("\n".join(text) + "\n")
    print("coverage: lines %d/%d (%s), branches %d/%d (%s), bins %d/%d (%s), report in %s" % (
        totals[0], totals[1], percent(totals[0], totals[1]).strip(),
        totals[2], totals[3], percent(totals[2], totals[3]).strip(),
        BIN_TOTALS[0], BIN_TOTALS[1], percent(*BIN_TOTALS).strip(), args.out))
    for line in checks:
        print(line)
    print("%d passed, %d failed" % (passed, len(results) - passed))
    return 0 if all(results) else 1


if __name__ == "__main__":
    sys.exit(main())
