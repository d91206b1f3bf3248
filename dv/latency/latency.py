#!/usr/bin/env python3
"""Interrupt latency from an irq_i rise to the dispatch of the handler's first packet from D,
with the handler in the ITCM, against the limit of the interface specification (Interrupt entry).

Usage: latency.py BENCH OUT_DIR [PLUSARGS...]

Each program raises line 3 DELAY cycles after a trigger store, for every DELAY of its sweep.
The source model changes the line one time unit after a clock edge (+irq_offset=1) and prints
the cycle E whose edge first samples it. The dispatch monitor prints the edge D that dispatches
the handler's first packet, and the latency is D - E edges. Two cross-checks bound it: the bench
prints a retired packet in the cycle K whose edge reads the trace register, which was loaded at
the end of W, and W is 6 stages after D, so D <= K - 7, with equality when the packet meets no
hold after D; and the packet cannot leave D before 4 edges after the ITCM grants the vector's
word (F0, F1, F2, D), which the fetch monitor of dv/cycles prints. In the cases with W holds the
monitor also prints every edge at which W keeps its packet, and the share of held edges from E
to D is given. The whold programs hold W with two stores per packet on one bank, against DMA
writes to those banks or, in the forced cases, against the bench raising the DTCM's forced-cycle
flag three cycles of every four, as a second core's stores would.
"""
import os
import re
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "asm"))

import hiias  # noqa: E402

LIMIT = 14  # cycles, interface specification
LINE = 3
VECTOR = 0x4000 + 8 * (16 + LINE)
TRACE_AFTER_DISPATCH = 7
GRANT_TO_DISPATCH = 4
RETIRED = re.compile(r"^(\d+): pc=([0-9a-f]+) len=\d+ entry=(\d) user=\d fault=(\d+)(.*)$", re.M)
RISE = re.compile(rf"^irq (\d+): line {LINE} rise", re.M)
FETCHED = re.compile(r"^fetch (\d+): addr=([0-9a-f]+)", re.M)
DISPATCHED = re.compile(r"^dispatch (\d+): pc=([0-9a-f]+) entry=(\d)", re.M)
W_HELD = re.compile(r"^whold (\d+)$", re.M)
REG = re.compile(r" (reta|cfct)=([0-9a-f]+)")

# program, delays, extra plusargs
CASES = [
    ("straight", range(0, 12), []),
    ("rpt_nested", range(0, 40), []),
    ("memory_window", range(0, 16), []),
    ("idle", range(0, 4), []),
    ("xmem", range(0, 24), ["+xmem_latency=28:30", "+irq_live=400"]),
    ("xmem_window", range(0, 24), ["+xmem_latency=28:28", "+irq_live=400"]),
    ("xcode", range(0, 250, 7), ["+xmem_latency=14:28", "+irq_live=400"]),
    ("xcode_uncached", range(0, 250, 7), ["+xmem_latency=14:28", "+irq_live=400"]),
    ("whold", range(0, 24), ["+dtcm_dma=1800", "+whold_trace"]),
    ("whold_reads", range(0, 24), ["+dtcm_dma=1800", "+whold_trace"]),
    ("whold_forced", range(0, 24), ["+whold_force", "+whold_trace", "+irq_live=400"]),
    ("whold_reads_forced", range(0, 24), ["+whold_force", "+whold_trace", "+irq_live=400"]),
]
W_HOLD_CASES = ("whold", "whold_reads", "whold_forced", "whold_reads_forced")
SOURCES = {"whold_forced": "whold", "whold_reads_forced": "whold_reads", "xcode_uncached": "xcode"}
EDITS = {"xcode_uncached": (".equ ICACHE_ON, 2", ".equ ICACHE_ON, 0")}


class Run:
    """One program at one delay: latency, lower bound, where the entry came, verdict."""

    def __init__(self, bench, out, name, delay, plusargs):
        source = os.path.join(HERE, "..", "tests", "cases", "latency",
                              SOURCES.get(name, name) + ".s")
        with open(source, encoding="utf-8") as handle:
            text = handle.read().replace(".equ DELAY, 0", f".equ DELAY, {delay}", 1)
        if name in EDITS:
            text = text.replace(*EDITS[name], 1)
        assembler, image_text = hiias.assemble(text, source)
        stem = os.path.join(out, f"{name}_{delay}")
        with open(stem + ".img", "w", encoding="utf-8") as handle:
            handle.write(image_text)
        self.labels = assembler.symbols
        run = subprocess.run([bench, f"+prog={stem}.img", "+trace", "+fetch_trace", "+irq_trace",
                              "+dispatch_trace", "+irq_offset=1"] + plusargs,
                             capture_output=True, text=True, timeout=120)
        log = run.stdout + run.stderr
        with open(stem + ".log", "w", encoding="utf-8") as handle:
            handle.write(log)
        self.passed = run.returncode == 0 and re.search(r"^PASS ", run.stdout, re.M) is not None
        self.verdict = "" if self.passed else (
            re.search(r"^(MISMATCH|FAIL).*$", log, re.M) or re.search(r".*", "no verdict")).group(0)
        self.load_faults = sum(1 for m in RETIRED.finditer(run.stdout)
                               if m.group(3) == "1" and int(m.group(2), 16) == 0x4000 + 8 * 8)
        self.latency = self.bound = self.retired = self.held = None
        self.where = "no entry"
        rise = RISE.search(run.stdout)
        records = list(RETIRED.finditer(run.stdout))
        for i, record in enumerate(records[:-1]):
            if record.group(3) != "1" or int(record.group(2), 16) != VECTOR or not rise:
                continue
            first = records[i + 1]
            if int(first.group(2), 16) != VECTOR:
                self.where = "the packet after the entry is not at the vector"
                break
            start = int(rise.group(1))
            self.retired = int(first.group(1)) - TRACE_AFTER_DISPATCH - start
            dispatches = [int(m.group(1)) for m in DISPATCHED.finditer(run.stdout)
                          if int(m.group(2), 16) == VECTOR and m.group(3) == "0"
                          and int(m.group(1)) > start]
            if dispatches:
                self.latency = dispatches[0] - start
                held = [int(m.group(1)) for m in W_HELD.finditer(run.stdout)]
                self.held = sum(1 for edge in held if start < edge <= dispatches[0])
            grants = [int(m.group(1)) for m in FETCHED.finditer(run.stdout)
                      if int(m.group(2), 16) == VECTOR & ~3 and int(m.group(1)) >= start]
            if grants:
                # the monitor numbers a grant with the cycle whose edge ends it
                self.bound = grants[0] - 1 + GRANT_TO_DISPATCH - start
            regs = dict(REG.findall(record.group(5)))
            self.reta = int(regs.get("reta", "0"), 16)
            self.cfct = int(regs.get("cfct", "0"), 16)
            self.where = self.place()
            break

    def place(self):
        names = {value: name for name, value in self.labels.items()}
        where = names.get(self.reta, f"{self.reta:06x}")
        if self.cfct & (1 << 13):
            where += f" with {self.cfct & 0xFF} rpt runs left"
        return "return to " + where


def main():
    bench, out, plusargs = sys.argv[1], sys.argv[2], sys.argv[3:]
    os.makedirs(out, exist_ok=True)
    passed = failed = 0
    worst = None
    for name, delays, extra in CASES:
        runs = []
        problems = []
        for delay in delays:
            try:
                run = Run(bench, out, name, delay, plusargs + extra)
            except (hiias.AsmError, subprocess.TimeoutExpired, OSError) as exc:
                problems.append(f"delay {delay}: no run: {exc!r}")
                continue
            runs.append((delay, run))
            if not run.passed:
                problems.append(f"delay {delay}: {run.verdict}")
            if run.latency is None:
                problems.append(f"delay {delay}: no latency measured ({run.where})")
            elif run.latency > run.retired:
                problems.append(f"delay {delay}: dispatch {run.latency} cycles after the line, "
                                f"later than the trace allows ({run.retired})")
        measured = [(run.latency, delay, run) for delay, run in runs if run.latency is not None]
        if name in ("xmem", "xmem_window") and any(run.load_faults for _, run in runs):
            problems.append("external loads fault with slot 8, so no entry waits behind one")
        if name == "rpt_nested" and not any("with 0 rpt runs left" in run.where
                                            for _, run in runs):
            problems.append("no delay put the entry before the last run of the rpt")
        text = "no measurement"
        if measured:
            latency, delay, run = max(measured, key=lambda item: item[0])
            bounds = [run.bound for _, _, run in measured if run.bound is not None]
            text = (f"worst {latency} cycles at delay {delay} ({run.where}), limit {LIMIT}; "
                    f"fetch lower bound {max(bounds) if bounds else 'not seen'}; "
                    f"{len(measured)} of {len(runs)} runs measured")
            last = [(lat, d, r) for lat, d, r in measured if "with 0 rpt runs left" in r.where]
            if name == "rpt_nested" and last:
                text += f"; last rpt run: {max(last, key=lambda item: item[0])[0]} cycles"
            if name in W_HOLD_CASES:
                held = sum(run.held for _, _, run in measured)
                edges = sum(lat for lat, _, _ in measured)
                most = max(measured, key=lambda item: item[2].held / item[0])
                text += (f"; W held {held} of {edges} cycles from line to handler "
                         f"({100 * held // edges} %), at most {most[2].held} of {most[0]} "
                         f"at delay {most[1]}; at most "
                         f"{max(run.retired for _, _, run in measured)} cycles from the trace")
                if not any(run.held for _, _, run in measured):
                    problems.append("W never held between a line and its handler")
            if latency > LIMIT:
                problems.append(f"{latency} cycles is above the limit of {LIMIT}")
            if worst is None or latency > worst[0]:
                worst = (latency, name, delay, run.where)
        ok = not problems
        passed += ok
        failed += not ok
        print(f"{name:14s} {'PASS' if ok else 'FAIL':5s} {text}")
        for problem in problems[:6]:
            print(f"    {problem}")
    if worst:
        print(f"worst latency {worst[0]} cycles in {worst[1]} at delay {worst[2]} ({worst[3]}), "
              f"limit {LIMIT}")
    else:
        print("worst latency: nothing measured")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 and passed > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
