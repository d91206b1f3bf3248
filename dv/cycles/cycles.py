#!/usr/bin/env python3
"""Cycle checks of the specification's examples, measured from the retirement trace.

Usage: cycles.py BENCH OUT_DIR [PLUSARGS...]
"""
import os
import re
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "asm"))

import hiias  # noqa: E402

MISPREDICT_LIMIT = 5  # cycles
DISPATCH_TO_RETIRE = 6  # cycles from D to W
RETIRED = re.compile(r"^(\d+): pc=([0-9a-f]+) ", re.M)
FETCHED = re.compile(r"^fetch (\d+): addr=([0-9a-f]+)", re.M)
DMA_BURST = re.compile(r"^itcm dma (\d+): burst", re.M)
REFILL = re.compile(r"^(\d+): AR id=\d+ addr=([0-9a-f]+)", re.M)
# Cycles the second of two conditional branches waits in D for its alternate fill, from the
# Timing section's rule, in the cases of bcc_pair.s
PAIR_HOLD = {"adj": 1, "gap": 0, "jump": 1, "back": 2}
# With a slave access to the ITCM present, adjacent branches wait 2 cycles, and 3 when DMA took
# one of the first branch's fill cycles
DMA_PAIR_HOLD = 3
# Passes on which bcc_next.s takes its branch to the next packet
NEXT_TAKEN = 4
# Cycles added by a conditional branch without a BTB entry that D predicts taken, when the queue
# holds its target and when the target is fetched (Timing section)
PREDICT_QUEUED = 1
PREDICT_FETCHED = 6
# Fall-through passes of bcc_fall_queued.s that must be measured
FALL_PASSES = 3
# bcc_slow_loops.s: passes of each loop, and the first pass from which the queue is full
SLOW_PASSES = 24
SLOW_STEADY = 6
# bcc_nested.s: outer passes of each variant, and the number of variants
NESTED_PASSES = 24
NESTED_VARIANTS = 4
# Cases that check another case's program
PROGRAM = {"bcc_next_taken": "bcc_next"}


class Run:
    def __init__(self, bench, out, name, plusargs):
        source = os.path.join(HERE, "..", "tests", "cases", "cycles",
                              PROGRAM.get(name, name) + ".s")
        with open(source, encoding="utf-8") as handle:
            assembler, text = hiias.assemble(handle.read(), source)
        image = os.path.join(out, name + ".img")
        with open(image, "w", encoding="utf-8") as handle:
            handle.write(text)
        with open(os.path.join(out, name + ".lst"), "w", encoding="utf-8") as handle:
            handle.write(assembler.listing())
        self.labels = assembler.symbols
        run = subprocess.run([bench, f"+prog={image}", "+trace", "+fetch_trace"] + plusargs,
                             capture_output=True, text=True, timeout=300)
        with open(os.path.join(out, name + ".log"), "w", encoding="utf-8") as handle:
            handle.write(run.stdout + run.stderr)
        self.passed = run.returncode == 0 and re.search(r"^PASS ", run.stdout, re.M) is not None
        self.retired = [(int(m.group(1)), int(m.group(2), 16))
                        for m in RETIRED.finditer(run.stdout)]
        self.fetched = [int(m.group(1)) for m in FETCHED.finditer(run.stdout)]
        self.dma_bursts = [int(m.group(1)) for m in DMA_BURST.finditer(run.stdout)]
        self.refills = [int(m.group(1)) for m in REFILL.finditer(run.stdout)]

    def indices(self, label):
        pc = self.labels[label]
        return [i for i, (_, retired_pc) in enumerate(self.retired) if retired_pc == pc]

    def lost(self, first, last):
        """Cycles lost from retirement index first to last, against one packet a cycle."""
        return [f"{self.retired[i + 1][0] - self.retired[i][0] - 1} after {self.retired[i][1]:06x}"
                for i in range(first, last) if self.retired[i + 1][0] - self.retired[i][0] != 1]


def straight(run, first, last):
    """No cycle lost from the first retirement of first to the first retirement of last."""
    start, end = run.indices(first)[0], run.indices(last)[0]
    gaps = run.lost(start, end)
    cycles = run.retired[end][0] - run.retired[start][0] + 1
    text = f"{end - start + 1} packets in {cycles} cycles"
    if gaps:
        text += ", cycles lost: " + ", ".join(gaps[:4])
    return not gaps, text


def rpt_nested(run):
    ok, text = straight(run, "outer", "after")
    # From the second outer pass on, the queue alone feeds D until the last packet of the loop
    # is dispatched
    start = run.retired[run.indices("outer")[1]][0]
    stop = run.retired[run.indices("outer_end")[-1]][0] - DISPATCH_TO_RETIRE
    fetches = [cycle for cycle in run.fetched if start <= cycle <= stop]
    if not run.fetched:
        return False, f"{text}; no fetch request seen, the fetch monitor is missing"
    return ok and not fetches, f"{text}; {len(fetches)} ITCM fetches in cycles {start} to {stop}"


def rptb_lda(run):
    return straight(run, "first", "after")


def mac_chain(run):
    return straight(run, "first", "last")


def store_split(run):
    # The held packet retires one cycle late, and the packets behind it follow at once
    start, end = run.indices("before")[0], run.indices("last")[0]
    lost = {run.retired[i][1]: run.retired[i + 1][0] - run.retired[i][0] - 1
            for i in range(start, end)}
    held = lost.pop(run.labels["before"])
    ok = held == 1 and not any(lost.values())
    return ok, (f"stores on one bank: {held} cycle lost, expected 1; "
                f"on two banks and after: {sum(lost.values())}, expected 0")


def bcc_loop(run):
    # The BTB learns the branch when it resolves, so the first two passes train it, as in the
    # mispredict measurement
    branches = run.indices("branch")
    lost = [run.retired[b][0] - run.retired[a][0] - (b - a)
            for a, b in zip(branches[2:-1], branches[3:])]
    last = branches[-1]
    exit_cost = run.retired[last + 1][0] - run.retired[last][0] - 1
    ok = (len(branches) == 16 and lost and not any(lost) and exit_cost <= MISPREDICT_LIMIT
          and run.retired[last + 1][1] == run.labels["after"])
    return ok, (f"trained passes lose {sorted(set(lost))} cycles each; "
                f"fall-through mispredicted: {exit_cost} cycles, limit {MISPREDICT_LIMIT}")


def bcc_next(run):
    # A bcc to the next packet costs nothing taken or not, and once the loop branch has its
    # first pass behind it no pass loses a cycle
    branches = run.indices("branch")
    skips = run.indices("skip")
    lost = [run.retired[b][0] - run.retired[a][0] - (b - a)
            for a, b in zip(branches[1:-1], branches[2:])]
    skip_cost = [run.retired[i + 1][0] - run.retired[i][0] - 1 for i in skips]
    last = branches[-1]
    exit_cost = run.retired[last + 1][0] - run.retired[last][0] - 1
    ok = (len(branches) == 16 and len(skips) == 16 and lost and not any(lost)
          and not any(skip_cost) and exit_cost <= MISPREDICT_LIMIT
          and run.retired[last + 1][1] == run.labels["after"])
    return ok, (f"passes after the first lose {sorted(set(lost))} cycles each; the branch to "
                f"the next packet costs {sorted(set(skip_cost))}, expected 0; loop exit "
                f"{exit_cost}, limit {MISPREDICT_LIMIT}")


def bcc_next_taken(run):
    # Taken passes after the second, once the BTB predicts the loop branch
    branches = run.indices("branch")
    lost = [run.retired[b][0] - run.retired[a][0] - (b - a)
            for a, b in zip(branches[1:NEXT_TAKEN - 1], branches[2:NEXT_TAKEN])]
    return bool(lost) and not any(lost), (
        f"trained taken passes lose {sorted(set(lost))} cycles each, expected 0")


def first_taken(run):
    """Cycles added by the first pass of the branch, which has no BTB entry yet."""
    first = run.indices("branch")[0]
    return run.retired[first + 1][0] - run.retired[first][0] - 1, run.retired[first + 1][1]


def bcc_back_queued(run):
    # From the second pass on, the queue keeps the loop and its head returns with the branch
    added, after = first_taken(run)
    branches = run.indices("branch")
    lost = [run.retired[b][0] - run.retired[a][0] - (b - a)
            for a, b in zip(branches[1:-1], branches[2:])]
    ok = (added <= PREDICT_QUEUED and after == run.labels["loop"] and len(branches) == 4
          and lost and not any(lost))
    return ok, (f"first pass {added} cycles, limit {PREDICT_QUEUED}; later passes lose "
                f"{sorted(set(lost))} cycles each, expected 0")


def bcc_back_fetched(run):
    added, after = first_taken(run)
    ok = added <= PREDICT_FETCHED and after == run.labels["loop"]
    return ok, f"first pass {added} cycles, limit {PREDICT_FETCHED}"


def ccall_loop(run):
    # A ccall is dispatched as not taken, so each taken pass is a mispredict, and the first
    # two passes that fall through may still find the BTB entry of the taken ones
    func = run.labels["func"]
    calls = run.indices("call")
    taken = [i for i in calls if run.retired[i + 1][1] == func]
    mispredicts = [run.retired[i + 1][0] - run.retired[i][0] - 1 for i in taken]
    branches = run.indices("branch")
    lost = [run.retired[b][0] - run.retired[a][0] - (b - a)
            for a, b in zip(branches[len(taken) + 1:-1], branches[len(taken) + 2:])]
    ok = (len(calls) == 16 and len(taken) == 4 and len(branches) == 16 and lost
          and not any(lost) and max(mispredicts) <= MISPREDICT_LIMIT)
    return ok, (f"taken calls mispredicted {sorted(set(mispredicts))} cycles, limit "
                f"{MISPREDICT_LIMIT}; passes not taken after the first two lose "
                f"{sorted(set(lost))} cycles each, expected 0")

def bcc_fall_queued(run):
    # Every pass that falls through follows a taken one, so the BTB predicts it taken
    fall = run.labels["fall"]
    costs = [run.retired[i + 1][0] - run.retired[i][0] - 1 for i in run.indices("branch")
             if run.retired[i + 1][1] == fall]
    ok = len(costs) >= FALL_PASSES and max(costs) <= MISPREDICT_LIMIT
    return ok, (f"{len(costs)} fall-through passes mispredicted {sorted(set(costs))} cycles, "
                f"limit {MISPREDICT_LIMIT}")


def bcc_slow_loops(run):
    # From the sixth pass on, each pass may make only the first request of its branch's fill
    ok = bool(run.refills)
    worst = []
    for label in sorted(name for name in run.labels if name.startswith("branch_")):
        passes = run.indices(label)
        if len(passes) != SLOW_PASSES:
            return False, f"{label} retired {len(passes)} times, expected {SLOW_PASSES}"
        start = run.retired[passes[SLOW_STEADY - 1]][0]
        stop = run.retired[passes[-2]][0]
        refills = len([cycle for cycle in run.refills if start < cycle <= stop])
        allowed = len(passes) - SLOW_STEADY - 1
        if refills > allowed:
            ok = False
            worst.append(f"{label[len('branch_'):]}: {refills}")
    text = f"{SLOW_PASSES - SLOW_STEADY - 1} steady passes per loop"
    if not run.refills:
        text += ", no refill seen, the bus log is missing"
    elif worst:
        text += ", refills above one a pass at offset_alignment " + ", ".join(worst[:6])
    return ok, text


def bcc_nested(run):
    # The BTB learns each outer branch on its first taken pass, and every taken pass after that
    # reaches the outer loop's start with no cycle lost, also when the branch lies in the
    # inner branch's alternate fill
    ok = True
    texts = []
    for k in range(NESTED_VARIANTS):
        outer = run.labels[f"outer{k}"]
        passes = run.indices(f"branch{k}")
        taken = [i for i in passes if run.retired[i + 1][1] == outer]
        costs = [run.retired[i + 1][0] - run.retired[i][0] - 1 for i in taken[1:]]
        ok = ok and len(passes) == NESTED_PASSES and bool(costs) and not any(costs)
        texts.append(f"{k} nops: {len(taken)} taken, later passes lose {sorted(set(costs))}")
    return ok, "; ".join(texts) + ", expected 0"


def branch_pair(run, first_label, second_label):
    """Cycles the second branch waits after the first, and the cost of its mispredict."""
    first, second = run.indices(first_label)[0], run.indices(second_label)[0]
    held = run.retired[second][0] - run.retired[first][0] - (second - first)
    penalty = run.retired[second + 1][0] - run.retired[second][0] - 1
    return held, penalty, run.retired[second + 1][1]


def bcc_pair(run):
    ok = True
    texts = []
    for name, expected in PAIR_HOLD.items():
        held, penalty, after = branch_pair(run, name + "_first", name + "_second")
        ok = (ok and held == expected and penalty <= MISPREDICT_LIMIT
              and after == run.labels[name + "_target"])
        texts.append(f"{name} held {held} (expected {expected}), mispredict {penalty}")
    return ok, "; ".join(texts) + f"; limit {MISPREDICT_LIMIT}"


def bcc_dma(run):
    held, penalties = [], []
    ok = True
    for k in range(12):
        wait, penalty, after = branch_pair(run, f"first{k}", f"second{k}")
        held.append(wait)
        penalties.append(penalty)
        ok = ok and after == run.labels[f"target{k}"]
    start, end = run.retired[run.indices("first0")[0]][0], run.retired[run.indices("halt")[0]][0]
    bursts = [cycle for cycle in run.dma_bursts if start <= cycle <= end]
    ok = (ok and max(penalties) <= MISPREDICT_LIMIT and max(held) <= DMA_PAIR_HOLD
          and len(bursts) > 0)
    return ok, (f"second branch held {sorted(set(held))} (at most {DMA_PAIR_HOLD}), mispredicts "
                f"{sorted(set(penalties))} (limit {MISPREDICT_LIMIT}), {len(bursts)} DMA bursts "
                f"ended meanwhile")


def nested_branches(labels):
    """Routines of bcc_nests.s, each with its branches from the outermost in."""
    routines = []
    for label in sorted(labels):
        if label.startswith("nest_"):
            name = label[len("nest_"):]
            routines.append((label, [("obranch_" + name, "outer_" + name),
                                     ("ibranch_" + name, "inner_" + name)]))
        elif label.startswith("deep_"):
            name = label[len("deep_"):]
            routines.append((label, [(f"b{level}_{name}", f"l{level}_{name}")
                                     for level in (1, 2, 3)]))
    return routines


def nested(run, external, outer_only=False):
    # A taken pass loses no cycle up to the second packet at its target once the BTB has seen
    # the branch taken. Every taken pass of an outer branch after its first is measured, and of
    # an inner branch those whose last resolution was taken, because how soon the BTB forgets a
    # branch that fell through is not specified. In external memory only the second call of each
    # routine is measured, once the first call has made its lines resident. A fall-through pass
    # costs at most a mispredict.
    failures, falls, unmeasured, measured = [], [], [], 0
    routines = nested_branches(run.labels)
    if not routines:
        return False, "no routine labels"
    for routine, branches in routines:
        entries = run.indices(routine)
        if len(entries) != 2:
            return False, f"{routine} entered {len(entries)} times, expected 2"
        for level, (branch, target) in enumerate(branches):
            if outer_only and level > 0:
                continue
            target_pc = run.labels[target]
            resolved = run.indices(branch)
            taken = [run.retired[i + 1][1] == target_pc for i in resolved]
            for n, i in enumerate(resolved):
                if external and i < entries[1]:
                    continue
                if not taken[n]:
                    cost = run.retired[i + 1][0] - run.retired[i][0] - 1
                    if cost > MISPREDICT_LIMIT:
                        falls.append(f"{branch} at cycle {run.retired[i][0]}: {cost} cycles")
                    continue
                if True not in taken[:n]:
                    continue
                lost = run.retired[i + 2][0] - run.retired[i][0] - 2
                if level > 0 and not taken[n - 1]:
                    unmeasured.append(lost)
                    continue
                measured += 1
                if lost:
                    failures.append(
                        f"{branch} (call {2 if i > entries[1] else 1}): branch retired at "
                        f"cycle {run.retired[i][0]}, second packet at its target "
                        f"{run.retired[i + 2][0]}, expected {run.retired[i][0] + 2}")
    broken = sorted({text.split(" ", 1)[0] for text in failures})
    text = (f"{len(routines)} routines, {measured} trained taken passes, "
            f"{len(failures)} lose cycles, expected none")
    if failures:
        text += f" (in {', '.join(broken)}; first: {failures[0]})"
    if falls:
        text += (f"; {len(falls)} fall-through passes above {MISPREDICT_LIMIT} cycles "
                 f"(first: {falls[0]})")
    if unmeasured:
        text += (f"; inner taken passes after a fall-through, not measured, lose "
                 f"{sorted(set(unmeasured))}")
    return measured > 0 and not failures and not falls, text


def bcc_exit_ret(run):
    last = run.indices("branch")[-1]
    cost = run.retired[last + 1][0] - run.retired[last][0] - 1
    ok = run.retired[last + 2][1] == run.labels["after"] and cost <= MISPREDICT_LIMIT
    return ok, f"fall-through into the ret mispredicted: {cost} cycles, limit {MISPREDICT_LIMIT}"


def bcc_nests(run):
    return nested(run, False)


def bcc_nests_ext(run):
    return nested(run, True)


def bcc_deep_outer(run):
    # The outer branch at 0x42a, two packets after the middle branch's mispredict
    first = run.labels.get("b1_0_1")
    if first != 0x42A:
        return False, f"b1_0_1 at {first}, expected 0x42a"
    return nested(run, False, outer_only=True)


CASES = [
    ("rpt_nested", rpt_nested),
    ("rptb_lda", rptb_lda),
    ("mac_chain", mac_chain),
    ("store_split", store_split),
    ("bcc_loop", bcc_loop),
    ("bcc_next", bcc_next),
    ("bcc_next_taken", bcc_next_taken),
    ("bcc_back_queued", bcc_back_queued),
    ("bcc_back_fetched", bcc_back_fetched),
    ("ccall_loop", ccall_loop),
    ("bcc_pair", bcc_pair),
    ("bcc_dma", bcc_dma, "+itcm_dma"),
    ("bcc_fall_queued", bcc_fall_queued),
    ("bcc_nested", bcc_nested),
    # seed 3 answers refills 10 to 40 cycles late
    ("bcc_slow_loops", bcc_slow_loops, "+bus_log", "+seed=3"),
    ("bcc_exit_ret", bcc_exit_ret),
    ("bcc_nests", bcc_nests),
    ("bcc_nests_ext", bcc_nests_ext),
    ("bcc_deep_outer", bcc_deep_outer),
]


def known_reason(name):
    """Reason a case is listed as a known failure (as cycles/NAME), empty if it is not."""
    path = os.path.join(HERE, "..", "known_issues.txt")
    if not os.path.exists(path):
        return ""
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            fields = line.split(None, 1)
            if fields and fields[0] == "cycles/" + name:
                return fields[1].strip() if len(fields) > 1 else "listed"
    return ""


def main():
    bench, out, plusargs = sys.argv[1], sys.argv[2], sys.argv[3:]
    os.makedirs(out, exist_ok=True)
    passed = failed = known = 0
    for name, check, *extra in CASES:
        try:
            run = Run(bench, out, name, plusargs + extra)
            ok, text = check(run)
            if not run.passed:
                ok, text = False, "run did not pass against the model; " + text
        except (IndexError, KeyError, hiias.AsmError, subprocess.TimeoutExpired) as exc:
            ok, text = False, f"no measurement: {exc!r}"
        reason = known_reason(name)
        if reason and not ok:
            verdict = "KNOWN"
            text += "; known issue: " + reason
            known += 1
        elif reason:
            verdict = "FIXED"
            text += "; passes but is listed in dv/known_issues.txt, remove its line"
            passed += 1
        else:
            verdict = "PASS" if ok else "FAIL"
            passed += ok
            failed += not ok
        print(f"{name:16s} {verdict:5s}  {text}")
    if known:
        print(f"{known} known failing case(s) listed in dv/known_issues.txt, not counted")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 and passed > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
