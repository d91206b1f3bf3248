#!/usr/bin/env python3
"""Soft-error upset campaign on the top-level testbench: TCM and register upsets in kernel and random runs."""

import argparse
import os
import random
import re
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from dataclasses import dataclass, field

# The imports below come from the source tree, which keeps no compiled files
sys.dont_write_bytecode = True
HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "kernels"))
sys.path.insert(0, os.path.join(HERE, "..", "asm"))

import hiias  # noqa: E402
import models  # noqa: E402
import run_kernels  # noqa: E402

RUN_TIMEOUT = 120
SINGLE_TARGET = 99.9
RANDOM_PACKETS = 300
RANDOM_SEEDS = (1, 2, 3, 4)


@dataclass
class Array:
    name: str
    words: int
    width: int
    data_bits: int


# Arrays the testbench can upset (tb_upset.sv); the cache arrays join here once they exist
ARRAYS = [Array("itcm", 8192, 39, 32), Array("dtcm", 32768, 22, 16)]
ARRAY = {array.name: array for array in ARRAYS}

CLASSES = ("single", "double", "register")
CLASS_TITLES = {
    "single": "single-bit TCM upsets",
    "double": "double-bit TCM upsets in words read after the upset",
    "unread": "double-bit TCM upsets in words never read",
    "register": "register upsets",
}
UNREAD_REASON = ("needs the scrubber (SCRUB_CTRL through the DMA host) and the error unit readout, "
                 "and a bench that keeps running after the program halts until the scrubber "
                 "reaches the word; the system slave and DMA host are not built")
READOUT_REASON = ("error unit readout not run: the system slave and DMA host are not built "
                  "(tb_upset reads it only with +define+UPSET_DMA_HOST and +upset_readout=1)")

PASS_LINE = re.compile(r"^PASS .*: (\d+) packets, (\d+) cycles")
MISMATCH = re.compile(r"^MISMATCH program .* cycle (\d+) packet (\d+) pc ([0-9a-f]+):(.*)$")
SWEEP = re.compile(r"DTCM differs from the model in (\d+) words after the end, "
                   r"first \[([0-9a-f]+)\] expected ([0-9a-f]+) seen ([0-9a-f]+)")
RETIRED = re.compile(r"^(\d+): pc=([0-9a-f]+) len=(\d+) entry=(\d)")
SEEN_FAULT = re.compile(r"^  seen: .* fault=(\d+)")
FIELDS = re.compile(r"(\w+)=([^ ()]+)")


class CampaignError(Exception):
    pass


# WORKLOADS

@dataclass
class Workload:
    name: str
    plusargs: list
    kernel: object = None
    cycles: int = 0
    program: set = field(default_factory=set)  # ITCM words of the image
    data: set = field(default_factory=set)  # DTCM words of the image
    reads: dict = field(default_factory=dict)  # (array, word) -> last cycle read at the SRAM
    writes: set = field(default_factory=set)  # (array, word)
    executed: dict = field(default_factory=dict)  # ITCM word -> last cycle a packet from it retired
    reg_bits: int = 0

    def used(self, array):
        """Words of the program image, or the DTCM words of the data image and of the clean run."""
        if array == "itcm":
            return sorted(self.program)
        words = {word for (name, word) in self.reads if name == array}
        words |= {word for (name, word) in self.writes if name == array}
        return sorted(words | self.data)

    def read_span(self):
        """Last cycle at which read_after is not empty."""
        span = 0
        for (name, word), last in self.reads.items():
            if name == "itcm":
                last = min(last, self.executed.get(word, -1))
            elif word not in self.data and (name, word) not in self.writes:
                continue
            span = max(span, last)
        return span

    def read_after(self, cycle):
        """Words the program reads at or after the cycle. A read at the SRAM counts when it can be
        the program's own: an ITCM word that a packet retiring then was fetched from, or a DTCM
        word of the data image or written by the program. Fetch ahead and the reads of flushed
        packets also reach words that no packet consumes."""
        words = []
        for (name, word), last in sorted(self.reads.items()):
            if last < cycle:
                continue
            if name == "itcm" and self.executed.get(word, -1) < cycle:
                continue
            if name == "dtcm" and word not in self.data and (name, word) not in self.writes:
                continue
            words.append((name, word))
        return words


def image_layout(image):
    program, data = run_kernels.image_contents(image)
    return {address // 4 for address in program}, set(data)


def run_bench(command, log, timeout=RUN_TIMEOUT):
    try:
        done = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                              timeout=timeout, check=False)
        code, text = done.returncode, done.stdout
    except subprocess.TimeoutExpired as exc:
        code = "time-out"
        text = exc.stdout.decode(errors="replace") if isinstance(exc.stdout, bytes) else (exc.stdout or "")
    if log:
        with open(log, "w", encoding="utf-8") as handle:
            handle.write(" ".join(command) + "\n" + text)
    return code, text.splitlines()


def read_access_log(path, workload):
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            name, word, _, last_read, reads, _, _, writes = line.split()
            key = (name, int(word, 16))
            if int(reads):
                workload.reads[key] = int(last_read)
            if int(writes):
                workload.writes.add(key)


def read_retired(lines, workload):
    for line in lines:
        match = RETIRED.match(line)
        if match and match.group(4) == "0":
            cycle, pc, length = int(match.group(1)), int(match.group(2), 16), int(match.group(3))
            for address in range(pc, pc + length):
                workload.executed[address // 4] = cycle


def read_dump(path, count):
    if not os.path.exists(path):
        return None
    with open(path, encoding="utf-8") as handle:
        values = [int(line, 16) for line in handle if line.strip()]
    return values if len(values) == count else None


def prepare(args, bench_args):
    """Builds the kernel images and makes one clean run of every workload."""
    folder = os.path.join(args.out, "clean")
    os.makedirs(folder, exist_ok=True)
    workloads = []
    for kernel_class in models.KERNELS:
        kernel = kernel_class(models.SEED)
        image, _ = run_kernels.build_image(kernel, folder)
        workloads.append(Workload(kernel.name, ["+prog=" + image], kernel))
    for seed in RANDOM_SEEDS:
        workloads.append(Workload("random-%d" % seed, ["+random=%d" % RANDOM_PACKETS, "+seed=%d" % seed]))

    for workload in workloads:
        access = os.path.join(folder, workload.name + ".access")
        log = os.path.join(folder, workload.name + ".log")
        command = [args.tb] + workload.plusargs + bench_args + ["+upset_log=" + access, "+trace"]
        if workload.kernel:
            dump = os.path.join(folder, workload.name + ".dump")
            command.append("+dtcm_dump=%s,%x,%d" % (dump, workload.kernel.out, workload.kernel.out_words))
            image = workload.plusargs[0][len("+prog="):]
        else:
            image = os.path.join(folder, workload.name + ".img")
            command.append("+dump=" + image)
        code, lines = run_bench(command, log)
        passed = [PASS_LINE.match(line) for line in lines if PASS_LINE.match(line)]
        if code != 0 or not passed or not os.path.exists(access):
            raise CampaignError("clean run of %s failed (exit %s), log %s" % (workload.name, code, log))
        workload.cycles = int(passed[0].group(2))
        info = [dict(FIELDS.findall(line)) for line in lines if line.startswith("UPSET-INFO")]
        if not info:
            raise CampaignError("no UPSET-INFO line from the bench, log %s" % log)
        for array in ARRAYS:
            if (int(info[0][array.name + "_words"]), int(info[0][array.name + "_width"])) != (array.words, array.width):
                raise CampaignError("bench reports another %s shape than the campaign's table" % array.name)
        workload.reg_bits = int(info[0]["reg_bits"])
        workload.program, workload.data = image_layout(image)
        read_access_log(access, workload)
        read_retired(lines, workload)
        if workload.kernel:
            values = read_dump(dump, workload.kernel.out_words)
            if values != workload.kernel.expected():
                raise CampaignError("clean run of %s differs from the NumPy model, log %s" % (workload.name, log))
    return workloads


# DRAWING UPSETS

@dataclass
class Trial:
    number: int
    kind: str  # single, double or register
    selection: str
    workload: Workload
    array: str
    word: int
    bits: tuple
    cycle: int

    def text(self):
        if self.array == "reg":
            where = "register bit %d" % self.word
        else:
            where = "%s word %04x bit%s %s" % (self.array, self.word, "s" if len(self.bits) > 1 else "",
                                            ",".join(str(b) for b in self.bits))
        return "%s at cycle %d of %s (%s)" % (where, self.cycle, self.workload.name, self.selection)

    def plusargs(self):
        args = ["+upset_array=" + self.array, "+upset_cycle=%d" % self.cycle]
        if self.array == "reg":
            return args + ["+upset_bit=%d" % self.word]
        return args + ["+upset_addr=%x" % self.word, "+upset_bits=" + ",".join(str(b) for b in self.bits)]


def pick_bit(rng, pool):
    """A bit uniform over the (array, word) pool: a word, kept in proportion to its width."""
    widest = max(array.width for array in ARRAYS)
    while True:
        array, word = rng.choice(pool)
        if rng.randrange(widest) < ARRAY[array].width:
            return array, word, rng.randrange(ARRAY[array].width)


def draw(args, workloads):
    rng = random.Random(args.seed)
    whole = [(array.name, word) for array in ARRAYS for word in range(array.words)]
    used = {w.name: [(array.name, word) for array in ARRAYS for word in w.used(array.name)] for w in workloads}
    trials = []

    def add(kind, selection, workload, array, word, bits, cycle):
        trials.append(Trial(len(trials) + 1, kind, selection, workload, array, word, tuple(sorted(bits)), cycle))

    for n in range(args.single):
        workload = rng.choice(workloads)
        cycle = rng.randint(1, workload.cycles)
        selection = "uniform" if n % 2 == 0 else "used"
        array, word, bit = pick_bit(rng, whole if selection == "uniform" else used[workload.name])
        add("single", selection, workload, array, word, [bit], cycle)

    for _ in range(args.double):
        workload = rng.choice(workloads)
        cycle = rng.randint(1, workload.read_span())
        candidates = workload.read_after(cycle)
        if not candidates:
            raise CampaignError("%s reads no word after cycle %d" % (workload.name, cycle))
        array, word = rng.choice(candidates)
        add("double", "read after", workload, array, word, rng.sample(range(ARRAY[array].width), 2), cycle)

    for _ in range(args.register):
        workload = rng.choice(workloads)
        cycle = rng.randint(1, workload.cycles)
        bit = rng.randrange(workload.reg_bits) if workload.reg_bits else 0
        add("register", "uniform", workload, "reg", bit, (), cycle)
    return trials


# ONE RUN AND ITS VERDICT

@dataclass
class Run:
    code: object
    passed: bool = False
    injected: bool = False
    not_injected: str = ""
    fault: dict = None  # first ECC or parity fault after the upset
    other: dict = None
    model: int = 0
    nmi: bool = False
    word: str = "none"
    word_reads: int = 0  # reads of the upset word at its SRAM while it held the upset
    mismatch: tuple = None  # packet, pc, differences
    seen_fault: int = None
    sweep: tuple = None  # words, first address, expected, seen
    failure: str = ""
    readout: str = "not-run"


def parse_run(code, lines):
    run = Run(code)
    for line in lines:
        if line.startswith("UPSET-INJECT"):
            fields = dict(FIELDS.findall(line))
            run.injected = "none" not in fields
            run.not_injected = fields.get("none", "")
        elif line.startswith("UPSET-FAULT"):
            run.fault = dict(FIELDS.findall(line))
        elif line.startswith("UPSET-OTHER-FAULT"):
            run.other = dict(FIELDS.findall(line))
        elif line.startswith("UPSET-MODEL"):
            run.model = int(dict(FIELDS.findall(line))["packet"])
        elif line.startswith("UPSET-NMI"):
            run.nmi = True
        elif line.startswith("UPSET-READ"):
            run.word_reads += 1
        elif line.startswith("UPSET-WORD"):
            run.word = dict(FIELDS.findall(line))["state"]
        elif line.startswith("UPSET-RESULT"):
            run.readout = line.split(" readout=", 1)[-1]
        elif line.startswith("PASS "):
            run.passed = PASS_LINE.match(line) is not None
        elif line.startswith("MISMATCH") and run.mismatch is None:
            match = MISMATCH.match(line)
            if match:
                run.mismatch = (int(match.group(2)), match.group(3), match.group(4).strip())
        elif SEEN_FAULT.match(line) and run.seen_fault is None:
            run.seen_fault = int(SEEN_FAULT.match(line).group(1))
        elif line.startswith("FAIL") and not run.failure:
            run.failure = line
            match = SWEEP.search(line)
            if match:
                run.sweep = (int(match.group(1)), int(match.group(2), 16), int(match.group(3), 16),
                             int(match.group(4), 16))
    if run.injected and run.word == "none":
        run.word = "upset"
    run.passed = run.passed and code == 0
    return run


def data_mask(trial):
    array = ARRAY[trial.array]
    return sum(1 << bit for bit in trial.bits if bit < array.data_bits)


def latent_only(trial, run):
    """The run differs from the model only in the upset word, which still holds exactly the upset."""
    if run.word != "upset":
        return False
    if trial.array == "itcm" or data_mask(trial) == 0:
        return run.passed
    if run.sweep is None or run.mismatch is not None:
        return False
    words, address, expected, seen = run.sweep
    return words == 1 and address == trial.word and expected ^ seen == data_mask(trial)


def outputs_exact(trial, values, latent):
    """Kernel outputs against the NumPy model. A latent upset in an output word is read through
    ECC, so that word may differ by exactly the upset's data bits."""
    kernel = trial.workload.kernel
    if kernel is None:
        return True, ""
    if values is None:
        return False, "no output dump"
    for offset, (seen, good) in enumerate(zip(values, kernel.expected())):
        address = kernel.out + offset
        corrected = latent and trial.array == "dtcm" and address == trial.word
        if seen != good and not (corrected and seen ^ good == data_mask(trial)):
            return False, "output [%04x] expected %04x seen %04x" % (address, good, seen)
    return True, ""


def what_happened(run):
    if run.code == "time-out":
        return "run timed out after %d s" % RUN_TIMEOUT
    if run.mismatch:
        packet, pc, diffs = run.mismatch
        fault = "" if run.seen_fault in (None, 0) else ", design faulted with slot %d" % run.seen_fault
        return "first mismatch at packet %d pc %s%s:%s" % (packet, pc, fault, " " + diffs[:200])
    if run.failure:
        return run.failure[:300]
    if not run.passed:
        return "no verdict from the bench (exit %s)" % run.code
    return "passed"


def judge(trial, run, values, readout=False):
    """Returns (good, outcome, expected, seen) for one trial."""
    if not run.injected:
        reason = run.not_injected or "no UPSET-INJECT line"
        return False, "not injected", "an upset injected", reason
    if run.readout.startswith("bad") or (readout and not run.readout.startswith("ok")):
        return False, "error unit", "capture and counters of the upset", run.readout
    fault = run.fault or {}
    fault_packet = int(fault["packet"]) if fault.get("packet", "late").isdigit() else None
    fault_slot = int(fault.get("slot", 0))
    latent = latent_only(trial, run)

    if trial.kind == "single":
        expected = "results bit-exact"
        if run.nmi:
            return False, "error NMI", expected, "error NMI raised for a correctable upset"
        if run.passed or latent:
            good, detail = outputs_exact(trial, values, latent)
            if not good:
                return False, "output differs", expected, detail
            return True, "latent" if run.word == "upset" else "exact", expected, "bit-exact"
        return False, "not exact", expected, what_happened(run)

    if trial.kind == "double":
        expected = "slot 9 at the consuming packet, or error unit report"
        if fault_slot == 9 and fault_packet is not None and run.mismatch and run.mismatch[0] == fault_packet:
            if run.nmi:
                return False, "error NMI", expected, "slot 9 at packet %d and an error NMI" % fault_packet
            return True, "fault", expected, "slot 9 at packet %d" % fault_packet
        if fault_slot == 9 and fault_packet is None:
            return True, "fault after halt", expected, "slot 9 on a packet after the program halted"
        if run.passed and run.word in ("restored", "rewritten"):
            return True, "overwritten", expected, "word rewritten before any packet consumed it"
        if latent:
            return False, "latent", expected, (
                "no packet faulted and the upset is still in the word, read %d times at the SRAM after "
                "the upset (fetch ahead or a flushed packet); only the scrubber can report it, and the "
                "bench cannot enable it" % run.word_reads)
        return False, "not detected", expected, what_happened(run)

    expected = "overwritten before read, or slot 10 at the reading packet"
    if run.passed:
        return True, "no effect", expected, "run bit-exact"
    if fault_slot == 10 and fault_packet is not None and run.mismatch and run.mismatch[0] == fault_packet:
        return True, "fault", expected, "slot 10 at packet %d" % fault_packet
    return False, "silent", expected, what_happened(run)


def run_trial(args, bench_args, trial):
    folder = os.path.join(args.out, "trials")
    log = os.path.join(folder, "%05d.log" % trial.number)
    command = [args.tb] + trial.workload.plusargs + bench_args + trial.plusargs()
    if args.readout:
        command.append("+upset_readout=1")
    dump = None
    kernel = trial.workload.kernel
    if kernel:
        dump = os.path.join(folder, "%05d.dump" % trial.number)
        command.append("+dtcm_dump=%s,%x,%d" % (dump, kernel.out, kernel.out_words))
    code, lines = run_bench(command, log)
    run = parse_run(code, lines)
    values = read_dump(dump, kernel.out_words) if kernel else None
    good, outcome, expected, seen = judge(trial, run, values, args.readout)
    if good:
        os.remove(log)
    if dump and os.path.exists(dump):
        os.remove(dump)
    return trial, good, outcome, expected, seen


# DIRECTED CASE

MAC2_SOURCE = os.path.join(HERE, "mac2_coef.s")
MAC2_WORD = 9  # c steps one word per mac2 run from h, so h + 9 is read by the tenth run
MAC2_BITS = (2, 13)
MAC2_SAVE = 0x5000


def mac2_expected(symbols, data):
    """Words stored by the slot-9 handler, from the specification: the tenth run (outer pass 1,
    inner pass 0, rpt run 1) commits nothing, so pointers, counters and sums are as after run 9."""
    x, h = symbols["x"], symbols["h"]
    runs = MAC2_WORD
    a0 = sum(data[x + i] * data[h + i] for i in range(runs))
    a1 = sum(data[x + 1 + i] * data[h + i] for i in range(runs))
    cfct = 2 | 1 << 13 | 1 << 14 | 1 << 15  # rpt count 2, rpt and both block levels active
    reta = symbols["coef_mac"]
    words = [0, 0, x + runs, x + 1 + runs, 0, 0, 0, 0, h + runs, 0, 1, cfct, reta & 0xFFFF, reta >> 16,
             a0 & 0xFFFF, a0 >> 16 & 0xFFFF, a1 & 0xFFFF, a1 >> 16 & 0xFFFF]
    names = ["r0", "r1", "r2", "r3", "r4", "r5", "r6", "r7", "c", "brc0", "brc1", "cfct", "reta lo", "reta hi",
             "a0 lo", "a0 hi", "a1 lo", "a1 hi"]
    return names, words


def run_directed(args, bench_args, say):
    """A double-bit upset on the coefficient word of a mac2: slot 9 at exactly that packet,
    the model faulted there too, and the handler sees pointers and repeat counters as before it."""
    folder = os.path.join(args.out, "directed")
    os.makedirs(folder, exist_ok=True)
    with open(MAC2_SOURCE, encoding="utf-8") as handle:
        source = handle.read()
    assembler, text = hiias.assemble(source, MAC2_SOURCE)
    image = os.path.join(folder, "mac2_coef.img")
    with open(image, "w", encoding="utf-8") as handle:
        handle.write(text)
    symbols = assembler.symbols
    _, data = run_kernels.image_contents(image)
    names, expected = mac2_expected(symbols, data)
    dump = os.path.join(folder, "mac2_coef.dump")
    command = [args.tb, "+prog=" + image] + bench_args + [
        "+upset_array=dtcm", "+upset_addr=%x" % (symbols["h"] + MAC2_WORD),
        "+upset_bits=" + ",".join(str(b) for b in MAC2_BITS), "+upset_cycle=0",
        "+upset_model=%x,%d,9" % (symbols["coef_mac"], MAC2_WORD + 1),
        "+dtcm_dump=%s,%x,%d" % (dump, MAC2_SAVE, len(expected))]
    log = os.path.join(folder, "mac2_coef.log")
    code, lines = run_bench(command, log)
    run = parse_run(code, lines)
    fault = run.fault or {}
    problems = []
    if not run.passed:
        problems.append("bench: %s" % what_happened(run))
    if fault.get("slot") != "9" or int(fault.get("pc", "0"), 16) != symbols["coef_mac"]:
        problems.append("first ECC fault %s, slot 9 at pc %06x expected" % (fault or "none", symbols["coef_mac"]))
    elif run.model == 0 or int(fault["packet"]) != run.model:
        problems.append("fault at packet %s, the model's packet is %d" % (fault["packet"], run.model))
    values = read_dump(dump, len(expected))
    if values is None:
        problems.append("no dump of the handler's stores")
    else:
        for name, good, seen in zip(names, expected, values):
            if good != seen:
                problems.append("%s expected %04x seen %04x" % (name, good, seen))
    verdict = "PASS" if not problems else "FAIL"
    detail = "; ".join(problems) or "slot 9 at packet %s, the handler's stores as specified" % fault["packet"]
    say("%-16s %-4s %s, log %s" % ("mac2-coefficient", verdict, detail, log))
    return not problems


# CAMPAIGN

def campaign(args, bench_args, say):
    """Runs the trials and returns (passed, failed, exit code)."""
    passed = failed = 0
    exit_code = 0
    if args.directed:
        if run_directed(args, bench_args, say):
            passed += 1
        else:
            failed += 1
            exit_code = 1

    try:
        workloads = prepare(args, bench_args)
        for workload in workloads:
            say("workload %-10s %5d cycles, reads to cycle %5d, %4d ITCM and %5d DTCM words used, "
                "%d register bits" % (workload.name, workload.cycles, workload.read_span(),
                                      len(workload.used("itcm")), len(workload.used("dtcm")),
                                      workload.reg_bits))
        trials = draw(args, workloads)
    except (CampaignError, hiias.AsmError, ValueError) as exc:
        say("campaign not run: %s" % exc)
        return passed, failed + 1, 1
    if args.unread:
        say("NOT RUN %d %s: %s" % (args.unread, CLASS_TITLES["unread"], UNREAD_REASON))
    say("seed %d: %d trials on %d processes" % (args.seed, len(trials), args.jobs))

    results = {kind: {} for kind in CLASSES}
    misses = []
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        done = pool.map(lambda t: run_trial(args, bench_args, t), trials)
        for count, (trial, good, outcome, expected, seen) in enumerate(done, 1):
            if count % 500 == 0:
                print("%d of %d trials run, %d missed" % (count, len(trials), len(misses)), flush=True)
            key = (outcome, trial.selection)
            results[trial.kind][key] = results[trial.kind].get(key, 0) + 1
            if good:
                passed += 1
            else:
                failed += 1
                misses.append((trial, outcome, expected, seen))

    misses.sort(key=lambda miss: miss[0].number)
    for trial, outcome, expected, seen in misses:
        say("MISS %05d %s %s: %s; expected %s, seen %s" % (
            trial.number, trial.kind, trial.text(), outcome, expected, seen))

    say()
    for kind in CLASSES:
        counts = results[kind]
        total = sum(counts.values())
        if not total:
            continue
        good = total - sum(1 for miss in misses if miss[0].kind == kind)
        parts = ", ".join("%s %s %d" % (selection, outcome, count)
                          for (outcome, selection), count in sorted(counts.items()))
        say("%s: %d of %d good (%s)" % (CLASS_TITLES[kind], good, total, parts))
        if kind == "single":
            percent = 100.0 * good / total
            verdict = "meets" if percent >= SINGLE_TARGET else "BELOW"
            say("single-bit bit-exact: %.2f %% against the target of %.1f %%, %s" % (
                percent, SINGLE_TARGET, verdict))
            if percent < SINGLE_TARGET:
                exit_code = 1
        elif good != total:
            say("%s: target 100 %% detected, %d missed" % (CLASS_TITLES[kind], total - good))
            exit_code = 1
    if args.unread:
        say("%s: %d not run, counted as failed" % (CLASS_TITLES["unread"], args.unread))
        failed += args.unread
        exit_code = 1
    if not args.readout:
        say(READOUT_REASON)
    return passed, failed, exit_code


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--tb", default="build/tb/obj/Vtb_top", help="top-level testbench binary")
    parser.add_argument("--out", default="build/upset", help="folder for images, logs and the report")
    parser.add_argument("--seed", type=int, default=1, help="seed of the upset draw")
    parser.add_argument("--single", type=int, default=0, help="single-bit TCM upsets")
    parser.add_argument("--double", type=int, default=0,
                        help="double-bit TCM upsets in words read after the upset")
    parser.add_argument("--unread", type=int, default=0, help="double-bit TCM upsets in words never read")
    parser.add_argument("--register", type=int, default=0, help="register upsets")
    parser.add_argument("--directed", action="store_true", help="run the mac2 coefficient case")
    parser.add_argument("--readout", action="store_true",
                        help="check the error unit through the DMA host (bench built with UPSET_DMA_HOST)")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1, help="runs in parallel")
    args, bench_args = parser.parse_known_args(argv)
    bad = [arg for arg in bench_args if not arg.startswith("+")]
    if bad:
        parser.error("unknown arguments %s" % " ".join(bad))
    os.makedirs(os.path.join(args.out, "trials"), exist_ok=True)
    report_path = os.path.join(args.out, "report.txt")

    with open(report_path, "w", encoding="utf-8") as report:
        def say(text=""):
            print(text, flush=True)
            report.write(text + "\n")

        if os.path.isfile(args.tb):
            passed, failed, exit_code = campaign(args, bench_args, say)
        else:
            say("no testbench binary %s" % args.tb)
            passed, failed, exit_code = 0, 1, 1
        say("report %s, logs of missed upsets in %s" % (report_path, os.path.join(args.out, "trials")))
        say("%d passed, %d failed" % (passed, failed))
    return exit_code


if __name__ == "__main__":
    sys.exit(main())
