#!/usr/bin/env python3
"""Branch costs measured from the retirement trace.

The penalty_*.s programs mark their mispredicted branches in the ITCM, which must cost at most
LIMIT cycles. The cache_penalty_*.s programs run from external program memory: a branch marked
"on the last pass" is measured at its last retirement, once its lines are resident, and one marked
"on every pass from the third" at each retirement after the two that load the lines. Both must
also cost at most LIMIT cycles. The bus log gives the phase of the last refill at that
retirement, and the summary gives the worst penalty of each phase. One marked "misses the
cache" goes to a line that is not resident and one marked "wrong path misses the cache" fetches
such a line before its redirect. Both are only reported.

A cache_penalty_miss_*.s program has a correctly predicted branch whose own path misses a line,
and its NAME_twin.s a plain packet in the branch's place. Such a branch adds no cycle, but its
alternate fill is read ahead of sequential fetch, so the miss may cost at most FILL_WORDS cycles
more than in the twin, from the routine's first packet to the first packet of the missing line.
The bound holds at the seeds whose memory answers with a fixed latency (seed % 4 == 2). At the
other seeds the two programs draw different random latencies, and both figures are reported.

A program with a "; seeds:" line runs once at each bench seed listed there (as NAME_sSEED).
btb_loop.s marks a branch that the BTB learns: once trained it must cost less than a mispredict.
"""
import glob
import os
import re
import subprocess
import sys

LIMIT = 5  # cycles, the specification's limit
FILL_WORDS = 3  # words of an alternate fill, read ahead of sequential fetch
ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
CASES = os.path.join(ROOT, "dv", "tests", "cases", "top")
KNOWN_ISSUES = os.path.join(ROOT, "dv", "known_issues.txt")


def known_cases():
    """Reasons of the programs listed in the known issues as penalty/NAME"""
    reasons = {}
    if os.path.exists(KNOWN_ISSUES):
        with open(KNOWN_ISSUES, encoding="utf-8") as handle:
            for line in handle:
                key, _, reason = line.strip().partition(" ")
                if key.startswith("penalty/"):
                    reasons[key[len("penalty/"):]] = reason.strip()
    return reasons


def program_seeds(source):
    """Bench seeds listed in a "; seeds:" line of the program, or none"""
    with open(source, encoding="utf-8") as handle:
        for line in handle:
            if line.startswith("; seeds:"):
                return [int(seed) for seed in line.split(":", 1)[1].split()]
    return []


def run_program(bench, out, source, seed=None):
    name = os.path.splitext(os.path.basename(source))[0]
    if seed is not None:
        name += "_s%d" % seed
    image = os.path.join(out, name + ".img")
    listing = os.path.join(out, name + ".lst")
    subprocess.run([sys.executable, os.path.join(ROOT, "dv", "asm", "hiias.py"), source,
                    "-o", image, "-l", listing], check=True)
    marks = {}
    with open(listing) as handle:
        for line in handle:
            if ";" not in line or not re.match(r"^[0-9a-f]{6} ", line):
                continue
            comment = line.split(";", 1)[1]
            address = int(line.split()[0], 16)
            for mark in ("the miss is measured from here", "mispredicted on every pass from the third", "predicted, its path misses the cache", "plain, its path misses the cache",
                         "first packet of the missing line", "mispredicted on the last pass", "mispredicted, misses the cache",
                         "mispredicted, wrong path misses the cache", "mispredicted", "predicted"):
                if comment.strip().startswith(mark):
                    marks.setdefault(mark, []).append(address)
                    break
    plusargs = [] if seed is None else [f"+seed={seed}"]
    run = subprocess.run([bench, f"+prog={image}", "+trace", "+bus_log"] + plusargs,
                         capture_output=True, text=True)
    retired = [(int(m.group(1)), int(m.group(2), 16))
               for m in re.finditer(r"^(\d+): pc=([0-9a-f]+) ", run.stdout, re.M)]
    refills = []
    for m in re.finditer(r"^(\d+): (AR|R) id=0 ", run.stdout, re.M):
        if m.group(2) == "AR":
            refills.append((int(m.group(1)), []))
        elif refills:
            refills[-1][1].append(int(m.group(1)))
    return name, marks, run.returncode == 0, retired, refills


# Cycles after a refill's last beat in which the cache writes the line (four words, then the tag),
# and the end of the span that counts as just after it
WRITE_CYCLES = 5
AFTER_CYCLES = 15


def refill_phase(refills, cycle):
    """Phase of the last refill requested before the cycle, from the bus log"""
    before = [(request, beats) for request, beats in refills if request < cycle]
    if not before or not before[-1][1]:
        return "none near"
    request, beats = before[-1]
    if cycle < beats[0]:
        return "before its first beat"
    if cycle < beats[-1]:
        return "between its beats"
    if cycle <= beats[-1] + WRITE_CYCLES:
        return "writing its line"
    if cycle <= beats[-1] + AFTER_CYCLES:
        return "just after its line"
    return "none near"


def costs_at(retired, branch):
    """Cycles each retirement of the branch adds before the next packet, its outcome and cycle"""
    found = []
    for i, (cycle, pc) in enumerate(retired[:-1]):
        if pc == branch:
            taken = retired[i + 1][1] != branch + 4
            found.append((retired[i + 1][0] - cycle - 1, taken, cycle))
    return found


def miss_span(retired, marks):
    """Cycles from the last retirement of the marked start to the missing line's first packet"""
    start = marks.get("the miss is measured from here")
    end = marks.get("first packet of the missing line")
    if not start or not end:
        return None
    last = [i for i, (_, pc) in enumerate(retired) if pc == start[0]]
    if not last:
        return None
    for cycle, pc in retired[last[-1]:]:
        if pc == end[0]:
            return cycle - retired[last[-1]][0]
    return None


def main():
    bench, out = sys.argv[1], sys.argv[2]
    os.makedirs(out, exist_ok=True)
    passed = failed = known = 0
    reasons = known_cases()
    worst = {"itcm": 0, "cache": 0}
    missed = []
    phases = {}
    sources = sorted(glob.glob(os.path.join(CASES, "penalty_*.s")))
    sources += sorted(glob.glob(os.path.join(CASES, "cache_penalty_*.s")))
    sources.append(os.path.join(CASES, "btb_loop.s"))
    runs = [(source, seed) for source in sources for seed in program_seeds(source) or [None]]
    # a twin runs before the program that it is compared with
    runs.sort(key=lambda run: not run[0].endswith("_twin.s"))
    twins = {}
    for source, seed in runs:
        name, marks, clean, retired, refills = run_program(bench, out, source, seed)
        if source.endswith("_twin.s"):
            span = miss_span(retired, marks)
            twins[name.replace("_twin", "")] = span if clean else None
            print(f"{name:30s} RAN    miss in straight code {span} cycles")
            continue
        if "predicted, its path misses the cache" in marks:
            span = miss_span(retired, marks)
            twin = twins.get(name)
            fixed = seed is not None and seed % 4 == 2
            ok = (clean and span is not None and twin is not None
                  and (not fixed or span <= twin + FILL_WORDS))
            text = (f"miss behind the predicted branch {span} cycles, in its twin {twin}"
                    + ("" if fixed else ", random latency, reported"))
        elif "predicted" in marks:
            # every pass after the first two, which train the BTB, but the last, which falls through
            costs = [cost for cost, _, _ in costs_at(retired, marks["predicted"][0])][2:-1]
            ok = clean and len(costs) > 0 and max(costs) < LIMIT
            text = (f"trained taken branch costs {sorted(set(costs))} cycles, "
                    f"a mispredict {LIMIT}")
        elif name.startswith("cache_"):
            # the first pass loads the lines, the last one is measured
            hits = [costs_at(retired, b) for b in marks.get("mispredicted on the last pass", [])]
            loops = [costs_at(retired, b)
                     for b in marks.get("mispredicted on every pass from the third", [])]
            misses = [costs_at(retired, b) for b in marks.get("mispredicted, misses the cache", [])]
            misses += [costs_at(retired, b)[-1:]
                       for b in marks.get("mispredicted, wrong path misses the cache", [])]
            ok = (clean and (hits or loops or misses) and all(len(h) >= 2 for h in hits)
                  and all(len(h) >= 3 for h in loops) and all(misses))
            measured = [h[-1] for h in hits if h] + [c for h in loops for c in h[2:]]
            penalties = [cost for cost, _, _ in measured]
            phase_names = []
            for penalty, _, cycle in measured:
                phase = refill_phase(refills, cycle)
                phases.setdefault(phase, []).append(penalty)
                phase_names.append(phase)
            outcomes = ["taken" if taken else "not taken" for _, taken, _ in measured]
            missed_here = [m[0][0] for m in misses if m]
            ok = bool(ok and all(p <= LIMIT for p in penalties))
            if penalties:
                worst["cache"] = max(worst["cache"], max(penalties))
            missed += missed_here
            retirements = [cycle for _, _, cycle in measured]
            text = (f"resident penalties {penalties} cycles after the retirements in cycles "
                    f"{retirements} ({', '.join(outcomes)}; last refill "
                    f"{', '.join(phase_names)}), "
                    f"with a line that misses {missed_here} cycles")
        else:
            penalties = []
            for branch in marks.get("mispredicted", []):
                found = costs_at(retired, branch)
                penalties.append(found[0][0] if found else None)
            ok = clean and len(penalties) == 2 and None not in penalties and max(penalties) <= LIMIT
            if None not in penalties and penalties:
                worst["itcm"] = max(worst["itcm"], max(penalties))
            text = f"penalties {penalties} cycles"
        verdict = "PASS" if ok else "FAIL"
        # a seeded run is listed by its own name or by its program's
        reason = reasons.get(name) or reasons.get(os.path.splitext(os.path.basename(source))[0])
        if reason:
            if ok:
                ok = False
                text += "; passes but is listed in the known issues, remove its line"
            else:
                verdict = "KNOWN"
                text += f"; known issue: {reason}"
        print(f"{name:30s} {verdict:5s}  {text}")
        if verdict == "KNOWN":
            known += 1
            continue
        passed += ok
        failed += not ok
    print(f"worst mispredict penalty {worst['itcm']} cycles in the ITCM, limit {LIMIT}")
    print(f"worst mispredict penalty {worst['cache']} cycles from resident cache lines, "
          f"limit {LIMIT}")
    for phase, found in sorted(phases.items()):
        print(f"resident mispredict retired with the last refill {phase}: {len(found)} branches, "
              f"{max(found)} cycles worst")
    if missed:
        print(f"mispredict that fetches a line that misses the cache {min(missed)} to "
              f"{max(missed)} cycles, not bounded")
    if known:
        print(f"{known} known failing program(s) listed in the known issues, not counted")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 and passed > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
