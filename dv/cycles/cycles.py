#!/usr/bin/env python3
"""Cycle checks of the specification's examples, measured from the retirement trace.

Usage: cycles.py BENCH OUT_DIR [PLUSARGS...]
RUN_JOBS programs run at a time (1 by default).
"""
import concurrent.futures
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
PROGRAM = {"bcc_next_taken": "bcc_next", "bcc_reentry2": "bcc_sweep2",
           "bcc_reentry3": "bcc_sweep3", "bcc_reentry2_ext": "bcc_sweep2_ext",
           "bcc_reentry3_ext": "bcc_sweep3_ext", "bcc_nest_fills": "bcc_nest_marks"}


class Run:
    def __init__(self, bench, out, name, plusargs):
        source = os.path.join(HERE, "..", "tests", "cases", "cycles", name + ".s")
        with open(source, encoding="utf-8") as handle:
            assembler, text = hiias.assemble(handle.read(), source)
        image = os.path.join(out, name + ".img")
        with open(image, "w", encoding="utf-8") as handle:
            handle.write(text)
        with open(os.path.join(out, name + ".lst"), "w", encoding="utf-8") as handle:
            handle.write(assembler.listing())
        self.labels = assembler.symbols
        self.out = out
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


def sweep_routines(labels):
    """Routines loops_N of the sweep programs, each with its branches from the outermost in."""
    routines = []
    for label in sorted(labels):
        if label.startswith("loops_"):
            name = label[len("loops_"):]
            branches = []
            while f"b{len(branches) + 1}_{name}" in labels:
                level = len(branches) + 1
                branches.append((f"b{level}_{name}", f"l{level}_{name}"))
            routines.append((label, branches))
    return routines


def tally(values):
    """Counts of each value, as {value: count}."""
    counts = {}
    for value in values:
        counts[value] = counts.get(value, 0) + 1
    return dict(sorted(counts.items()))


def straight_losses(run, branches, start, end):
    """Cycles lost from start to end in straight code behind a trained taken branch.

    The first two packets behind every branch resolution belong to that branch's rule. Any other
    packet retires in the cycle after the one before it while the last resolution was a taken
    branch that the BTB had seen taken, because such a pass meets no hold, except a conditional
    branch, which D may hold for its own and an older alternate fill. Behind a fall-through the
    restart refills the queue, so losses from the second packet behind it to the next resolution
    are summed apart, as are the holds of branches.
    Returns the losses in straight code as (packet index, cycles), the sum of the losses behind
    fall-throughs and the sum of the holds of branches behind trained taken branches."""
    targets = {run.labels[branch]: run.labels[target] for branch, target in branches}
    seen = {pc for pc, target in targets.items()
            if any(i < start and run.retired[i + 1][1] == target
                   for i, (_, retired_pc) in enumerate(run.retired) if retired_pc == pc)}
    trained = fell = False
    window = 0
    straight, restart, held = [], 0, 0
    for k in range(start, end):
        pc = run.retired[k][1]
        if pc in targets:
            taken = run.retired[k + 1][1] == targets[pc]
            trained = taken and pc in seen
            fell = not taken
            if taken:
                seen.add(pc)
            window = 2
        lost = run.retired[k + 1][0] - run.retired[k][0] - 1
        if window == 2:
            window = 1
        elif window == 1 and not fell:
            window = 0
        elif fell:
            window = 0
            restart += lost
        elif lost and trained and run.retired[k + 1][1] in targets:
            held += lost
        elif lost and trained:
            straight.append((k + 1, lost))
    return straight, restart, held


def nest_timing(run, name, calls, external, again_counts):
    # Every taken pass of a branch once the BTB has seen it taken loses no cycle up to the second
    # packet at its target. The passes behind a taken pass of the same branch are judged by one
    # case, with each fall-through at most a mispredict at the next packet and no lost cycle in
    # straight code behind a trained taken branch, and the passes behind a fall-through (an inner
    # loop entered again, a nest called again) by another case of the same run. In external
    # memory only the second call is measured, once the first has made the lines resident.
    routines = sweep_routines(run.labels)
    if not routines:
        return False, "no routine labels"
    failures, falls, rows, straight = [], [], [], []
    measured = restart = held = 0
    for routine, branches in routines:
        entries = run.indices(routine)
        if len(entries) != calls or not branches:
            return False, f"{routine} entered {len(entries)} times with {len(branches)} levels"
        start = entries[-1] if external else entries[0]
        for branch, target in branches:
            target_pc = run.labels[target]
            resolved = run.indices(branch)
            taken = [run.retired[i + 1][1] == target_pc for i in resolved]
            repeat, again, fall = [], [], []
            for n, i in enumerate(resolved):
                if not taken[n]:
                    cost = run.retired[i + 1][0] - run.retired[i][0] - 1
                    if i > start:
                        fall.append(cost)
                        if cost > MISPREDICT_LIMIT:
                            falls.append((branch, run.retired[i][0], cost))
                    continue
                if True not in taken[:n] or i < start:
                    continue
                lost = run.retired[i + 2][0] - run.retired[i][0] - 2
                (repeat if taken[n - 1] else again).append(lost)
                if taken[n - 1] == again_counts:
                    continue
                measured += 1
                if lost:
                    failures.append((branch, run.retired[i][0], run.retired[i + 2][0]))
            rows.append(f"{branch:10s} trained taken behind taken {tally(repeat)}, behind a "
                        f"fall-through {tally(again)}; fall-through {tally(fall)}")
        end = run.indices(branches[0][0])[-1]
        lost, behind_fall, branch_holds = straight_losses(run, branches, start, end)
        restart += behind_fall
        held += branch_holds
        straight += [(routine, k, cycles) for k, cycles in lost]
        if lost:
            where = tally(f"{run.retired[k][1]:06x}" for k, _ in lost)
            rows.append(f"{routine:10s} straight code behind a trained taken branch loses "
                        f"{sum(cycles for _, cycles in lost)} cycles at {where}")
    if again_counts:
        falls, straight = [], []
    with open(os.path.join(run.out, name + ".branches"), "w", encoding="utf-8") as handle:
        handle.write("branch     lost cycles: {lost: passes}\n" + "\n".join(rows) + "\n")
    lossy = sorted({branch for branch, _, _ in failures} | {branch for branch, _, _ in falls}
                   | {routine for routine, _, _ in straight})
    kind = "behind a fall-through" if again_counts else "behind a taken pass"
    text = (f"{len(routines)} nests, {measured} trained taken passes {kind}, {len(failures)} lose "
            f"cycles up to the second packet at the target, expected none")
    if failures:
        branch, cycle, seen = failures[0]
        text += (f" (first: {branch}, branch retired at cycle {cycle}, second packet at its target "
                 f"expected at {cycle + 2}, seen at {seen})")
    if falls:
        branch, cycle, cost = falls[0]
        text += (f"; {len(falls)} fall-throughs above {MISPREDICT_LIMIT} cycles (first: {branch} "
                 f"at cycle {cycle}, {cost} cycles)")
    if not again_counts:
        text += (f"; straight code behind trained taken branches loses "
                 f"{sum(cycles for _, _, cycles in straight)} cycles, expected none")
        if straight:
            routine, k, cycles = straight[0]
            text += (f" (first: {routine}, packet {run.retired[k][1]:06x} retired at cycle "
                     f"{run.retired[k][0]}, expected {run.retired[k - 1][0] + 1})")
        text += (f"; not judged: {held} cycles of branches held in D behind trained taken branches, "
                 f"{restart} cycles from the second packet behind a fall-through to the next "
                 f"branch")
    if lossy:
        text += "; losses in: " + ", ".join(lossy[:12])
        if len(lossy) > 12:
            text += f" and {len(lossy) - 12} more"
    detail = "".join(f"\n    {row}" for row in rows
                     if row.split(" ", 1)[0] in lossy or len(routines) == 1)
    return measured > 0 and not failures and not falls and not straight, text + detail


def counted(run, branches):
    """Measures each branch's resolutions against a two-bit counter that starts weakly taken at
    the first taken one, as the BTB is taken to learn and forget in the other cases (two passes,
    see ccall_loop). A pass predicted taken, where measured, loses no cycle up to the second
    packet at its target, a forward branch that falls through while not predicted loses none,
    and any other fall-through costs at most a mispredict."""
    failures, mispredicts, measured = [], [], 0
    for branch, target, measure_taken in branches:
        target_pc = run.labels[target]
        forward = target_pc > run.labels[branch]
        counter = None
        for i in run.indices(branch):
            taken = run.retired[i + 1][1] == target_pc
            predicted = counter is not None and counter >= 2
            cost = run.retired[i + 1][0] - run.retired[i][0] - 1
            lost = 0
            if taken and predicted and measure_taken:
                measured += 1
                lost = run.retired[i + 2][0] - run.retired[i][0] - 2
            elif not taken and not predicted and forward:
                measured += 1
                lost = cost
            elif not taken and cost > MISPREDICT_LIMIT:
                mispredicts.append(f"{branch} at cycle {run.retired[i][0]}: {cost} cycles")
            if lost:
                failures.append(f"{branch} ({'taken' if taken else 'not taken'}) at cycle "
                                f"{run.retired[i][0]}: {lost} lost")
            if taken:
                counter = 2 if counter is None else min(counter + 1, 3)
            elif counter is not None:
                counter = max(counter - 1, 0)
    text = f"{measured} measured passes, {len(failures)} lose cycles"
    if failures:
        text += f" (first: {failures[0]})"
    if mispredicts:
        text += (f"; {len(mispredicts)} fall-through passes above {MISPREDICT_LIMIT} cycles "
                 f"(first: {mispredicts[0]})")
    return measured > 0 and not failures and not mispredicts, text


def bcc_nest_marks(run):
    # Routine nest_0_3 is measured as in bcc_nests. In routines vary, fwd and leave a branch
    # changes direction across calls. The inner branches of vary and leave and the outer branch
    # of vary are measured on their taken passes, and the forward branches of fwd and leave on
    # their fall-throughs. The taken passes of fwd's forward and outer branches come within
    # three packets of the inner branch's mispredict, with two alternate fills to read, and are
    # not measured here. Those of fwd's inner branch are measured in bcc_nest_fills.
    ok, text = nested(run, False)
    counted_ok, counted_text = counted(run, (
        ("obranch_vary", "outer_vary", True), ("ibranch_vary", "inner_vary", True),
        ("obranch_fwd", "outer_fwd", False), ("ibranch_fwd", "inner_fwd", False),
        ("fbranch_fwd", "over_fwd", False), ("ibranch_leave", "inner_leave", True),
        ("xbranch_leave", "exit_leave", False)))
    return ok and counted_ok, f"{text}; vary, fwd and leave: {counted_text}"


def bcc_nest_fills(run):
    # The inner branch of fwd, whose exit path holds two more conditional branches, so that three
    # alternate fills share the two buffers on every outer pass
    return counted(run, (("ibranch_fwd", "inner_fwd", True),))


def bcc_exit_ret(run):
    last = run.indices("branch")[-1]
    cost = run.retired[last + 1][0] - run.retired[last][0] - 1
    ok = run.retired[last + 2][1] == run.labels["after"] and cost <= MISPREDICT_LIMIT
    return ok, f"fall-through into the ret mispredicted: {cost} cycles, limit {MISPREDICT_LIMIT}"


def bcc_nests(run):
    return nested(run, False)


def bcc_nests_ext(run):
    return nested(run, True)


def sweep_case(name, calls, external, again_counts=False):
    return name, lambda run: nest_timing(run, name, calls, external, again_counts)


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
    sweep_case("bcc_nest2_408", 1, False),
    sweep_case("bcc_nest3_408_1", 1, False),
    sweep_case("bcc_nest3_408_2", 1, False),
    sweep_case("bcc_nest3_408_3", 1, False),
    sweep_case("bcc_sweep2", 2, False),
    sweep_case("bcc_sweep3", 2, False),
    sweep_case("bcc_sweep2_ext", 2, True),
    sweep_case("bcc_sweep3_ext", 2, True),
    sweep_case("bcc_reentry2", 2, False, True),
    sweep_case("bcc_reentry3", 2, False, True),
    sweep_case("bcc_reentry2_ext", 2, True, True),
    sweep_case("bcc_reentry3_ext", 2, True, True),
    ("bcc_nest_marks", bcc_nest_marks),
    ("bcc_nest_fills", bcc_nest_fills),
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


def measure(bench, out, plusargs, program, extra):
    try:
        return Run(bench, out, program, plusargs + extra), None
    except (hiias.AsmError, subprocess.TimeoutExpired) as exc:
        return None, f"no measurement: {exc!r}"


def judge(result, check):
    run, error = result
    if run is None:
        return False, error
    try:
        ok, text = check(run)
    except (IndexError, KeyError) as exc:
        return False, f"no measurement: {exc!r}"
    if not run.passed:
        return False, "run did not pass against the model; " + text
    return ok, text


def main():
    bench, out, plusargs = sys.argv[1], sys.argv[2], sys.argv[3:]
    os.makedirs(out, exist_ok=True)
    # RUN_JOBS programs run at a time, and the cases are reported in the order of CASES
    jobs = int(os.environ.get("RUN_JOBS", "1"))
    # Each program runs once, also when several cases check it
    runs = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(jobs, 1)) as pool:
        for name, _, *extra in CASES:
            key = (PROGRAM.get(name, name), tuple(extra))
            if key not in runs:
                runs[key] = pool.submit(measure, bench, out, plusargs, key[0], list(extra))
    passed = failed = known = 0
    for name, check, *extra in CASES:
        ok, text = judge(runs[(PROGRAM.get(name, name), tuple(extra))].result(), check)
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
