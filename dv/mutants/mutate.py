#!/usr/bin/env python3
"""Draw, apply and run one-line RTL mutants (deliberate test bugs) against copies of the tree."""
import argparse
import concurrent.futures
import csv
import os
import random
import re
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, "dv", "mutants", "table.csv")
UNITS = os.path.join(ROOT, "dv", "mutants", "units.txt")
RESULTS = os.path.join(ROOT, "build", "mutants", "results.csv")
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
    source = os.path.join(ROOT, "build", "mutants", "random.bin")
    os.makedirs(os.path.dirname(source), exist_ok=True)
    with open(source, "wb") as handle:
        handle.write(random.Random(seed).randbytes(1 << 16))
    lines = "".join(f"{index}\n" for index in range(len(items)))
    out = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"], input=lines,
                         capture_output=True, text=True, check=True).stdout.split()
    return [items[int(index)] for index in out]


def draw(count, seed):
    rows = read_table()
    taken = {(r["file"], int(r["line"])) for r in rows}
    control, datapath = [], []
    for path, test in load_units():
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


def apply_copy(row, work):
    if os.path.exists(work):
        shutil.rmtree(work)
    files = subprocess.run(["git", "ls-files"], cwd=ROOT, capture_output=True, text=True,
                           check=True).stdout.split()
    for name in files:
        if name.startswith("build/"):
            continue
        target = os.path.join(work, name)
        os.makedirs(os.path.dirname(target), exist_ok=True)
        shutil.copy2(os.path.join(ROOT, name), target)
    path = os.path.join(work, row["file"])
    with open(path) as handle:
        lines = handle.readlines()
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        return False
    indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    with open(path, "w") as handle:
        handle.writelines(lines)
    return True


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


def run_one(row, timeout, jobs):
    """Apply one mutant to a copy of the tree and run its test there."""
    work = os.path.join(ROOT, "build", "mutants", f"m{row['id']}")
    result = dict(row)
    if not apply_copy(row, work):
        result["result"] = "line gone"
        return result
    try:
        proc = subprocess.run(["make", "-s", row["test"], f"VERILATOR_JOBS={jobs}"], cwd=work,
                              capture_output=True, text=True, timeout=timeout)
        log = proc.stdout + proc.stderr
        for folder, _, names in os.walk(os.path.join(work, "build")):
            for name in names:
                if name.endswith(".log"):
                    with open(os.path.join(folder, name), errors="replace") as handle:
                        log += handle.read()
        if ("Exiting due to" in log or "*** [V" in log or "No rule to make target" in log
                or "No such file or directory" in proc.stderr):
            result["result"] = "no build"
        elif proc.returncode != 0:
            result["result"] = "killed"
        else:
            result["result"] = "survived"
    except subprocess.TimeoutExpired:
        result["result"] = "time-out"
    shutil.rmtree(work, ignore_errors=True)
    return result


def run(ids, timeout, workers):
    rows = [r for r in read_table() if not ids or r["id"] in ids]
    known = known_mutants()
    jobs = max(1, (os.cpu_count() or 2) // workers)
    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        results = list(pool.map(lambda row: run_one(row, timeout, jobs), rows))
    kills = sum(1 for r in results if r["result"] == "killed")
    survivors = sum(1 for r in results if r["result"] == "survived")
    other = len(results) - kills - survivors
    for row in results:
        print(f"mutant {row['id']} {row['file']}:{row['line']} {row['kind']}: {row['result']}")
    os.makedirs(os.path.dirname(RESULTS), exist_ok=True)
    with open(RESULTS, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS + ["result"])
        writer.writeheader()
        writer.writerows(results)
    listed = sum(1 for r in results if r["result"] != "killed" and r["id"] in known)
    for row in results:
        if row["result"] != "killed" and row["id"] in known:
            print(f"mutant {row['id']}: KNOWN, {known[row['id']]}")
    print(f"mutants: {kills} killed, {survivors} survived, {other} not decided, {listed} of them known")
    print(f"{kills} passed, {survivors + other - listed} failed")
    return survivors + other - listed == 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="cmd", required=True)
    d = sub.add_parser("draw")
    d.add_argument("--count", type=int, default=30)
    d.add_argument("--seed", type=int, required=True)
    r = sub.add_parser("run")
    r.add_argument("ids", nargs="*")
    r.add_argument("--timeout", type=int, default=900)
    r.add_argument("--workers", type=int, default=max(1, min(4, (os.cpu_count() or 2) // 2)))
    args = parser.parse_args()
    if args.cmd == "draw":
        draw(args.count, args.seed)
        return 0
    return 0 if run(args.ids, args.timeout, args.workers) else 1


if __name__ == "__main__":
    sys.exit(main())
