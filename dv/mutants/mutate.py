#!/usr/bin/env python3
"""Draw, apply and run one-line RTL mutants (deliberate test bugs) against copies of the tree."""
import argparse
import concurrent.futures
import csv
import os
import random
import re
import shutil
import signal
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, "dv", "mutants", "table.csv")
UNITS = os.path.join(ROOT, "dv", "mutants", "units.txt")
OUT = os.path.join(ROOT, "build", "mutants")
FIELDS = ["id", "file", "line", "kind", "old", "new", "test"]

# Fixed operator list, tried in this order on the drawn line; the first that applies is used.
OPERATORS = [
    ("eq-ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne-eq", r"!=(?!=)", "=="),
    ("and-or", r"&&", "||"),
    ("or-and", r"\|\|", "&&"),
    ("lt-le", r"(?<![<=])<(?![<=])", "<="),
    ("ge-gt", r">=", ">"),
    ("plus-minus", r"(?<![+])\+(?![+:])", "-"),
    ("minus-plus", r"(?<![-])-(?![->:])", "+"),
    ("one-zero", r"1'b1", "1'b0"),
    ("zero-one", r"1'b0", "1'b1"),
    ("not-drop", r"!(?!=)", ""),
    ("bitand-bitor", r"(?<![&])&(?![&])", "|"),
    ("bitor-bitand", r"(?<![|])\|(?![|])", "&"),
    ("if-invert", r"\bif \((.*)\)", r"if (!(\1))"),
]

CONTROL_WORDS = re.compile(r"\b(if|case|valid|hold|flush|state|ready|gnt|req|stall|advance|kill|busy)\w*", re.I)
SKIP = re.compile(r"^\s*(//|`|import|module|endmodule|input|output|parameter|localparam|typedef|function|endfunction|assert|\$|for\s*\()")
# A mutant goes on a statement: an assignment, a return or a condition, not a declaration
STATEMENT = re.compile(r"(?<![<>=!])(<=|=)(?!=)|\breturn\b|\bif\s*\(|\?")
DECLARATION = re.compile(r"^\s*(logic|wire|bit|int|integer|genvar|\w+_[te])\b[^=]*;\s*$")


def candidate_lines(path):
    rows = []
    in_assert = False
    with open(os.path.join(ROOT, path)) as handle:
        for number, text in enumerate(handle, 1):
            stripped = text.strip()
            if "HII_ASSERT" in text or "ifndef SYNTHESIS" in text:
                in_assert = "ifndef SYNTHESIS" in text or in_assert
            if in_assert:
                if "endif" in text:
                    in_assert = False
                continue
            code = text.split("//")[0]
            if not code.strip() or SKIP.match(code) or "HII_ASSERT" in code:
                continue
            if DECLARATION.match(code) or not STATEMENT.search(code):
                continue
            for kind, pattern, repl in OPERATORS:
                if re.search(pattern, code):
                    new = re.sub(pattern, repl, code, count=1) + text[len(code):]
                    rows.append((number, kind, text.rstrip("\n"), new.rstrip("\n"),
                                 bool(CONTROL_WORDS.search(code))))
                    break
    return rows


def load_units():
    units = []
    with open(UNITS) as handle:
        for line in handle:
            line = line.split("#")[0].strip()
            if line:
                path, test = line.split()
                units.append((path, test))
    return units


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as handle:
        return list(csv.DictReader(handle))


def write_table(rows):
    with open(TABLE, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS)
        writer.writeheader()
        writer.writerows(rows)


def shuf(items, count, seed):
    """Pick count items with shuf, fed from a seeded byte stream so the draw can be repeated."""
    source = os.path.join(OUT, "random.bin")
    os.makedirs(os.path.dirname(source), exist_ok=True)
    with open(source, "wb") as handle:
        handle.write(random.Random(seed).randbytes(1 << 16))
    lines = "".join(f"{index}\n" for index in range(len(items)))
    out = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"], input=lines,
                         capture_output=True, text=True, check=True).stdout.split()
    return [items[int(index)] for index in out]


def draw(count, seed, only):
    rows = read_table()
    taken = {(r["file"], int(r["line"])) for r in rows}
    control, datapath = [], []
    for path, test in load_units():
        if only and path not in only:
            continue
        for number, kind, old, new, is_control in candidate_lines(path):
            if (path, number) in taken:
                continue
            item = (path, number, kind, old, new, test)
            (control if is_control else datapath).append(item)
    half = count // 2
    picked = shuf(control, half, seed) + shuf(datapath, count - half, seed + 1)
    next_id = max([int(r["id"]) for r in rows] + [0]) + 1
    for path, number, kind, old, new, test in picked:
        rows.append({"id": next_id, "file": path, "line": number, "kind": kind, "old": old.strip(),
                     "new": new.strip(), "test": test})
        next_id += 1
    write_table(rows)
    print(f"drew {len(picked)} mutants into {os.path.relpath(TABLE, ROOT)}")


def tree_files():
    """Files of the working tree that git tracks or would track, without the build folder."""
    names = subprocess.run(["git", "ls-files", "--cached", "--others", "--exclude-standard"],
                           cwd=ROOT, capture_output=True, text=True, check=True).stdout.split()
    return sorted({name for name in names
                   if not name.startswith("build/") and os.path.isfile(os.path.join(ROOT, name))})


def mutant_line(row, lines):
    """Line number of the mutant's statement: its table line, or the one line elsewhere in the
    file with the same text when edits above it have moved it. None when it is gone."""
    number = int(row["line"])
    if number <= len(lines) and lines[number - 1].strip() == row["old"]:
        return number
    matches = [index + 1 for index, text in enumerate(lines) if text.strip() == row["old"]]
    return matches[0] if len(matches) == 1 else None


def apply_copy(row, work, files):
    if os.path.exists(work):
        shutil.rmtree(work)
    for name in files:
        target = os.path.join(work, name)
        os.makedirs(os.path.dirname(target), exist_ok=True)
        shutil.copy2(os.path.join(ROOT, name), target)
    path = os.path.join(work, row["file"])
    with open(path) as handle:
        lines = handle.readlines()
    number = mutant_line(row, lines)
    if number is None:
        return None
    indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    with open(path, "w") as handle:
        handle.writelines(lines)
    return number


def apply_file(ids, folder):
    """Write each row's file with its fault applied into folder, for an equivalence check."""
    os.makedirs(folder, exist_ok=True)
    for row in read_table():
        if row["id"] not in ids:
            continue
        with open(os.path.join(ROOT, row["file"])) as handle:
            lines = handle.readlines()
        number = mutant_line(row, lines)
        if number is None:
            print(f"mutant {row['id']}: line gone")
            continue
        indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
        lines[number - 1] = indent + row["new"] + "\n"
        target = os.path.join(folder, os.path.basename(row["file"]))
        with open(target, "w") as handle:
            handle.writelines(lines)
        print(f"mutant {row['id']}: {os.path.relpath(target, ROOT)}")


def known_mutants():
    """Mutant ids listed in the known-issues list as mutant-N, with their reasons."""
    known = {}
    path = os.path.join(ROOT, "dv", "known_issues.txt")
    with open(path) as handle:
        for line in handle:
            words = line.split(None, 1)
            if words and words[0].startswith("mutant-"):
                known[words[0][len("mutant-"):]] = words[1].strip() if len(words) > 1 else ""
    return known


# RUNS

def run_one(row, files, timeout, jobs, objects):
    """Apply one mutant to a copy of the tree and run its test there."""
    start = time.monotonic()
    try:
        result = run_mutant(row, files, timeout, jobs, objects)
    except Exception as exc:  # reported as undecided rather than lost
        result = dict(row, result="error", note=repr(exc))
    result["seconds"] = round(time.monotonic() - start)
    return result


def run_mutant(row, files, timeout, jobs, objects):
    work = os.path.join(OUT, f"m{row['id']}")
    result = dict(row)
    number = apply_copy(row, work, files)
    if number is None:
        result["result"] = "line gone"
        return result
    result["note"] = "" if number == int(row["line"]) else f"now at line {number}"
    env = dict(os.environ, CCACHE_DIR=objects, FAIL_FAST="1", RUN_JOBS="1")
    # the test runs in its own process group, so that a time-out stops all of it
    proc = subprocess.Popen(["make", "-s", row["test"], f"VERILATOR_JOBS={jobs}"], cwd=work,
                            stdout=subprocess.PIPE, stderr=subprocess.PIPE, text=True, env=env,
                            start_new_session=True)
    RUNNING.add(proc.pid)
    try:
        stdout, stderr = proc.communicate(timeout=timeout)
        log = stdout + stderr
        for folder, _, names in os.walk(os.path.join(work, "build")):
            for name in names:
                if name.endswith(".log"):
                    with open(os.path.join(folder, name), errors="replace") as handle:
                        log += handle.read()
        if ("Exiting due to" in log or "*** [V" in log or "No rule to make target" in log
                or "No such file or directory" in stderr):
            result["result"] = "no build"
        elif proc.returncode != 0:
            result["result"] = "killed"
        else:
            result["result"] = "survived"
    except subprocess.TimeoutExpired:
        os.killpg(proc.pid, signal.SIGKILL)
        proc.communicate()
        result["result"] = "time-out"
    RUNNING.discard(proc.pid)
    shutil.rmtree(work, ignore_errors=True)
    return result


# Tests on the top-level benches, whose mutants take longest and start first, the two-core
# bench ahead of the others because it takes longest to verilate
TOP_BENCH_TESTS = {"test-top-cluster": 0, "test-top": 1, "test-penalty": 1, "test-kernels": 1,
                   "test-latency": 1, "test-cycles": 1, "test-jtag-boot": 1, "test-top-small": 1,
                   "test-top-large": 1}
RUNNING = set()  # process groups of the tests in flight


def recorded_seconds(test):
    """Seconds that the last make test or make ci recorded for a test, 0 when it has no result.
    A unit test's time covers the build of its bench and its run."""
    path = os.path.join(ROOT, "build", test[len("test-"):], "status")
    if not os.path.exists(path):
        return 0
    with open(path) as handle:
        found = re.search(r", (\d+) s(;|$)", handle.read().strip())
    return int(found.group(1)) if found else 0


def start_order(row):
    """Top-level bench rows first, then the others by the time of their test, longest first."""
    return (TOP_BENCH_TESTS.get(row["test"], 2), -recorded_seconds(row["test"]), int(row["id"]))


def stop(signum, frame):
    """Stop the tests in flight with the run."""
    for group in list(RUNNING):
        try:
            os.killpg(group, signal.SIGKILL)
        except OSError:
            pass
    raise SystemExit(128 + signum)


def run(ids, timeout, workers, jobs, objects):
    """Run the mutants in parallel on the compiler cache of the test builds, which make test
    fills. With an empty cache every mutant compiles its whole bench."""
    rows = [r for r in read_table() if not ids or r["id"] in ids]
    rows.sort(key=start_order)
    known = known_mutants()
    files = tree_files()
    signal.signal(signal.SIGTERM, stop)
    signal.signal(signal.SIGINT, stop)
    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        results = list(pool.map(lambda row: run_one(row, files, timeout, jobs, objects), rows))
    results.sort(key=lambda r: int(r["id"]))
    kills = sum(1 for r in results if r["result"] == "killed")
    survivors = sum(1 for r in results if r["result"] == "survived")
    other = len(results) - kills - survivors
    for row in results:
        note = f" ({row['note']})" if row.get("note") else ""
        print(f"mutant {row['id']} {row['file']}:{row['line']} {row['kind']}: {row['result']}{note}, "
              f"{row['seconds']} s")
    os.makedirs(OUT, exist_ok=True)
    with open(os.path.join(OUT, "results.csv"), "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS + ["result", "note", "seconds"])
        writer.writeheader()
        writer.writerows(results)
    # a waiver covers a survivor; a mutant that did not run is undecided whatever the list says
    listed = sum(1 for r in results if r["result"] == "survived" and r["id"] in known)
    for row in results:
        if row["result"] == "survived" and row["id"] in known:
            print(f"mutant {row['id']}: KNOWN, {known[row['id']]}")
    print(f"mutants: {kills} killed, {survivors} survived, {other} not decided, {listed} of them known")
    print(f"{kills} passed, {survivors + other - listed} failed")
    return survivors + other - listed == 0


def main():
    global OUT
    cores = os.cpu_count() or 2
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default=OUT, help="folder for the tree copies and results")
    sub = parser.add_subparsers(dest="cmd", required=True)
    d = sub.add_parser("draw")
    d.add_argument("--count", type=int, default=30)
    d.add_argument("--seed", type=int, required=True)
    d.add_argument("--file", action="append", default=[],
                   help="draw only from these files of units.txt (a new unit's share)")
    r = sub.add_parser("run")
    r.add_argument("ids", nargs="*")
    # A mutant on a top-level bench verilates the whole bench and compiles its changed files
    # before the test's runs
    r.add_argument("--timeout", type=int, default=1800)
    r.add_argument("--workers", type=int, default=cores, help="mutants run at a time")
    r.add_argument("--jobs", type=int, default=2, help="compile jobs of each mutant's build")
    r.add_argument("--objects", default=os.environ.get("CCACHE_DIR", ""),
                   help="ccache folder shared with the test builds")
    a = sub.add_parser("apply", help="write the mutated files of some rows into a folder")
    a.add_argument("ids", nargs="+")
    a.add_argument("--dir", required=True)
    args = parser.parse_args()
    OUT = os.path.abspath(args.out)
    if args.cmd == "draw":
        draw(args.count, args.seed, args.file)
        return 0
    if args.cmd == "apply":
        apply_file(args.ids, os.path.abspath(args.dir))
        return 0
    objects = os.path.abspath(args.objects or os.path.join(OUT, "ccache"))
    return 0 if run(args.ids, args.timeout, args.workers, args.jobs, objects) else 1


if __name__ == "__main__":
    sys.exit(main())
