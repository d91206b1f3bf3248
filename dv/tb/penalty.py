#!/usr/bin/env python3
"""Branch costs measured from the retirement trace.

The penalty_*.s programs mark their mispredicted branches, which must cost at most LIMIT cycles.
btb_loop.s marks a branch that the BTB learns: once trained it must cost less than a mispredict.
"""
import glob
import os
import re
import subprocess
import sys

LIMIT = 5  # cycles, the specification's limit
ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))


def main():
    bench, out = sys.argv[1], sys.argv[2]
    os.makedirs(out, exist_ok=True)
    passed = failed = 0
    worst = 0
    sources = sorted(glob.glob(os.path.join(ROOT, "dv", "tests", "cases", "penalty_*.s")))
    sources.append(os.path.join(ROOT, "dv", "tests", "cases", "btb_loop.s"))
    for source in sources:
        name = os.path.splitext(os.path.basename(source))[0]
        image = os.path.join(out, name + ".img")
        listing = os.path.join(out, name + ".lst")
        subprocess.run([sys.executable, os.path.join(ROOT, "dv", "asm", "hiias.py"), source,
                        "-o", image, "-l", listing], check=True)
        branches = []
        predicted = []
        with open(listing) as handle:
            for line in handle:
                if "mispredicted" in line:
                    branches.append(int(line.split()[0], 16))
                elif "; predicted" in line:
                    predicted.append(int(line.split()[0], 16))
        run = subprocess.run([bench, f"+prog={image}", "+trace"], capture_output=True, text=True)
        retired = [(int(m.group(1)), int(m.group(2), 16))
                   for m in re.finditer(r"^(\d+): pc=([0-9a-f]+) ", run.stdout, re.M)]
        if predicted:
            # every pass after the first two, which train the BTB, but the last, which falls through
            costs = [retired[i + 1][0] - retired[i][0] - 1
                     for i, (_, pc) in enumerate(retired[:-1]) if pc in predicted][2:-1]
            ok = run.returncode == 0 and len(costs) > 0 and max(costs) < LIMIT
            print(f"{name:20s} {'PASS' if ok else 'FAIL'}   trained taken branch costs "
                  f"{sorted(set(costs))} cycles, a mispredict {LIMIT}")
            passed += ok
            failed += not ok
            continue
        penalties = []
        for branch in branches:
            index = next((i for i, (_, pc) in enumerate(retired) if pc == branch), None)
            if index is None or index + 1 >= len(retired):
                penalties.append(None)
                continue
            penalties.append(retired[index + 1][0] - retired[index][0] - 1)
        ok = (run.returncode == 0 and len(branches) == 2 and None not in penalties
              and max(penalties) <= LIMIT)
        if None not in penalties and penalties:
            worst = max(worst, max(penalties))
        print(f"{name:20s} {'PASS' if ok else 'FAIL'}   penalties {penalties} cycles")
        passed += ok
        failed += not ok
    print(f"worst mispredict penalty {worst} cycles, limit {LIMIT}")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 and passed > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
