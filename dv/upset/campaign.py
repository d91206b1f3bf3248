#!/usr/bin/env python3
"""Soft-error upset campaign on the top-level testbench: TCM and register upsets in kernel and random
runs, and instruction-cache upsets in runs from external program memory."""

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


# Arrays the testbench can upset (tb_upset.sv), here at the top's default parameters. A cache
# tag word is one way's entry of a set (way x CACHE_SETS + set), a cache data word one way's
# word of a line (way x CACHE_SETS x 4 + set x 4 + word). configure() sets them from the
# parameters that the bench reports.
ARRAYS = [Array("itcm", 8192, 39, 32), Array("dtcm", 32768, 22, 16)]
CACHE_ARRAYS = [Array("ctag", 512, 19, 13), Array("cdata", 2048, 39, 32)]
ARRAY = {array.name: array for array in ARRAYS + CACHE_ARRAYS}
DTCM_BANKS = 16
CACHE_SETS = 256
SIZES = dict(hiias.TOP_SIZES)

CLASSES = ("single", "double", "unread", "register", "cache", "cache-double")
RUN_ORDER = ("double", "unread", "register", "cache-double", "cache", "single")
CLASS_TITLES = {
    "single": "single-bit TCM upsets",
    "double": "double-bit TCM upsets in words read after the upset",
    "unread": "double-bit TCM upsets in words never read",
    "register": "register upsets",
    "cache": "single-bit cache upsets",
    "cache-double": "double-bit cache upsets in words read after the upset",
}
CACHE_KINDS = ("cache", "cache-double")

# DTCM scrubber of the never-read trials: SCRUB_RATE, and the cycles the end of a run waits for
# its error NMI. A pass over the DTCM takes about 130,000 cycles at any small rate, and the wait
# covers two passes because the scrubber may pass the word just before the upset.
SCRUB_RATE = 2
SCRUB_WAIT = 280000
UNREAD_TIMEOUT = 240

# Error unit (Interface, Error unit)
KIND_CORRECTED, KIND_UNCORRECTABLE, KIND_PARITY, KIND_DMA, KIND_SCRUB = 0, 1, 2, 6, 7
SOURCE = {"itcm": 0, "dtcm": 1, "ctag": 2, "cdata": 3, "du": 4, "agu": 5, "regs": 5, "pfu": 6}
SOURCE_AXI = 7
CNT_ITCM_C, CNT_ITCM_U, CNT_REG, CNT_AXI = 0x8210, 0x8211, 0x8214, 0x8215
CNT_CACHE = {"ctag": 0x8212, "cdata": 0x8213}
CNT_DTCM_C, CNT_DTCM_U = 0x8220, 0x8230
NMI_UNCORRECTABLE = 1 << 1
SLVERR = 2
# A single-bit word read at its SRAM without a count. Such a read may reach no decoder (fetch
# ahead, a flushed packet, the unused half of a pair), and the specification does not say
# whether it counts, so these disagreements are totalled apart.
UNCOUNTED = "read, not counted"
# A lookup may read the data words of both ways while only a hit is checked. The bench cannot
# see the tags, whose layout the specification leaves open, so in a program with several lines
# per set or an isync it cannot tell whether a data read was a hit, and leaves that event
# undecided.
CACHE_UNDECIDED = "event undecided"
# More than one event for one upset. A code error invalidates the line, but lookups already
# in flight to the line may report it again ("one event per lookup"), so these are totalled apart.
CACHE_REPEATED = "more than one event"
TIMING_ONLY = "same_cycles: the blocks took different times"

# Configuration registers: source of their parity event (Interface, Configuration parity)
CONFIG_SOURCE = {"mpu": 8, "icfg": 9, "xpage": 10, "icctrl": 11, "wdt": 12, "scrub": 13, "dbg": 14}
NMI_CONFIG = 1 << 3
REGISTER_END_MARGIN = 64

# Register indices (Instruction set, Registers)
REGISTER_INDEX = dict(
    [("a%d" % i, i) for i in range(4)] + [("t%d" % i, 4 + i) for i in range(4)]
    + [("r%d" % i, 8 + i) for i in range(8)] + [("bk%d" % i, 0x20 + i) for i in range(8)]
    + [("bsa%d" % i, 0x30 + i) for i in range(8)]
    + [("c", 0x10), ("sp", 0x11), ("ssp", 0x12), ("trn0", 0x13), ("trn1", 0x14), ("st0", 0x15),
       ("st1", 0x16), ("st2", 0x17), ("reta", 0x18), ("cfct", 0x19), ("brc0", 0x1A), ("brc1", 0x1B),
       ("rsa0", 0x1C), ("rea0", 0x1D), ("rsa1", 0x1E), ("rea1", 0x1F), ("bkc", 0x28), ("vbr", 0x29),
       ("rptc", 0x2A), ("bsac", 0x38)])
ENTRY_FAULT_REGISTERS = ("reta", "cfct", "st1", "ssp", "vbr", "rptc", "rpt", "rea0", "rea1", "rptb0",
                         "rptb1")
# Program-flow registers report source 6 wherever they are kept (Interface, Error unit)
FLOW_REGISTERS = ("st0", "st1", "reta", "cfct", "vbr", "rptc", "brc0", "brc1", "rsa0", "rsa1", "rea0",
                  "rea1")
# The slot 14 entry is traced as an entry record without a fault code, and is known by the
# registers it sets (Instruction set, Entries and returns)
ENTRY_FAULT_STATE = {"ssp": "%010x" % ARRAY["dtcm"].words, "st1": "0000004000"}

PASS_LINE = re.compile(r"^PASS .*: (\d+) packets, (\d+) cycles")
MISMATCH = re.compile(r"^MISMATCH program .* cycle (\d+) packet (\d+) pc ([0-9a-f]+):(.*)$")
SWEEP = re.compile(r"DTCM differs from the model in (\d+) words after the end, "
                   r"first \[([0-9a-f]+)\] expected ([0-9a-f]+) seen ([0-9a-f]+)")
RETIRED = re.compile(r"^(\d+): pc=([0-9a-f]+) len=(\d+) entry=(\d)")
SEEN_FAULT = re.compile(r"^  seen: .* fault=(\d+)")
FIELDS = re.compile(r"(\w+)=([^ ()]+)")


class CampaignError(Exception):
    pass


def configure(bench):
    """Array shapes, bank count and cache sets from the parameters the bench reports."""
    global ARRAYS, CACHE_ARRAYS, ARRAY, DTCM_BANKS, CACHE_SETS
    try:
        params = run_kernels.bench_sizes(bench)
    except run_kernels.CheckError as exc:
        raise CampaignError(str(exc))
    CACHE_SETS = params["ICACHE_KB"] * 1024 // (2 * 16)
    tag_bits = 24 - 2 - (CACHE_SETS.bit_length() - 1) - 2 + 1  # tag and valid
    ARRAYS = [Array("itcm", params["ITCM_KB"] * 256, 39, 32), Array("dtcm", params["DTCM_KB"] * 512, 22, 16)]
    CACHE_ARRAYS = [Array("ctag", 2 * CACHE_SETS, tag_bits + 6, tag_bits),
                    Array("cdata", 2 * CACHE_SETS * 4, 39, 32)]
    ARRAY = {array.name: array for array in ARRAYS + CACHE_ARRAYS}
    DTCM_BANKS = params["DTCM_BANKS"]
    ENTRY_FAULT_STATE["ssp"] = "%010x" % ARRAY["dtcm"].words
    SIZES.update(ITCM_BYTES=params["ITCM_KB"] * 1024, DTCM_WORDS=params["DTCM_KB"] * 512,
                 DTCM_BANKS=DTCM_BANKS, ICACHE_KB=params["ICACHE_KB"], IRQ_LINES=params["IRQ_LINES"])
    return params


def placed_kernel(kernel_class):
    kernel = kernel_class(models.SEED)
    kernel.place(ARRAY["dtcm"].words)
    return kernel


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
    first_writes: dict = field(default_factory=dict)  # (array, word) -> first cycle written at the SRAM
    executed: dict = field(default_factory=dict)  # ITCM word -> last cycle a packet from it retired
    reg_bits: int = 0
    cfg_bits: int = 0  # the last cfg_bits of reg_bits are configuration registers
    cache_enabled: bool = True  # a program that never writes ICCTRL keeps the cache disabled
    cache_lines_known: bool = True  # one line per set and no isync, see data_hit_expected
    set_lines: dict = field(default_factory=dict)  # cache set -> its only external line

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

    def cache_read_after(self, cycle):
        """Cache tag entries and data words read at their SRAM at or after the cycle."""
        return [(name, word) for (name, word), last in sorted(self.reads.items())
                if name in ("ctag", "cdata") and last >= cycle]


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
            name, word, _, last_read, reads, first_write, _, writes = line.split()
            key = (name, int(word, 16))
            if int(reads):
                workload.reads[key] = int(last_read)
            if int(writes):
                workload.writes.add(key)
                workload.first_writes[key] = int(first_write)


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
    """Builds the kernel images and makes one clean run of every workload, args.jobs at a time."""
    folder = os.path.join(args.out, "clean")
    os.makedirs(folder, exist_ok=True)
    workloads = []
    for kernel_class in models.KERNELS:
        kernel = placed_kernel(kernel_class)
        image, _ = run_kernels.build_image(kernel, folder)
        workloads.append(Workload(kernel.name, ["+prog=" + image], kernel))
    for seed in RANDOM_SEEDS:
        workloads.append(Workload("random-%d" % seed, ["+random=%d" % RANDOM_PACKETS, "+seed=%d" % seed]))

    runs = []
    for workload in workloads:
        access = os.path.join(folder, workload.name + ".access")
        log = os.path.join(folder, workload.name + ".log")
        command = [args.tb] + workload.plusargs + bench_args + ["+upset_log=" + access, "+trace"]
        dump = os.path.join(folder, workload.name + ".dump")
        if workload.kernel:
            command.append("+dtcm_dump=%s,%x,%d" % (dump, workload.kernel.out, workload.kernel.out_words))
            image = workload.plusargs[0][len("+prog="):]
        else:
            image = os.path.join(folder, workload.name + ".img")
            command.append("+dump=" + image)
        runs.append((command, log, access, dump, image))
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(lambda run: run_bench(run[0], run[1]), runs))

    for workload, (_, log, access, dump, image), (code, lines) in zip(workloads, runs, results):
        passed = [PASS_LINE.match(line) for line in lines if PASS_LINE.match(line)]
        if code != 0 or not passed or not os.path.exists(access):
            raise CampaignError("clean run of %s failed (exit %s), log %s" % (workload.name, code, log))
        workload.cycles = int(passed[0].group(2))
        info = [dict(FIELDS.findall(line)) for line in lines if line.startswith("UPSET-INFO")]
        if not info:
            raise CampaignError("no UPSET-INFO line from the bench, log %s" % log)
        for array in ARRAYS:
            if (int(info[0][array.name + "_words"]), int(info[0][array.name + "_width"])) != (array.words, array.width) \
                    or int(info[0].get("dtcm_banks", -1)) != DTCM_BANKS:
                raise CampaignError("bench reports another %s shape than the campaign's table" % array.name)
        workload.reg_bits = int(info[0]["reg_bits"])
        workload.cfg_bits = int(info[0]["cfg_bits"])
        workload.program, workload.data = image_layout(image)
        read_access_log(access, workload)
        read_retired(lines, workload)
        if workload.kernel:
            values = read_dump(dump, workload.kernel.out_words)
            if values != workload.kernel.expected():
                raise CampaignError("clean run of %s differs from the NumPy model, log %s" % (workload.name, log))
    return workloads


# External program: the cache_* programs, and the kernels moved to 0x100000 behind a start in
# the ITCM that enables the cache
CASES = os.path.join(HERE, "..", "tests", "cases", "top")
KERNEL_START = """        .equ CACHE_CONTROL, 0x8310
        .org 0
        ld #2, t0
        st t0, *(CACHE_CONTROL)         ; cache enable
        b.l external_entry

        .org 0x100000
external_entry:
"""
FIRST_ORG = re.compile(r"^\s*\.org\s+0\s*$", re.MULTILINE)


def external_kernel_image(kernel, folder):
    try:
        source = run_kernels.placed_source(kernel)
    except run_kernels.CheckError as exc:
        raise CampaignError(str(exc))
    if not FIRST_ORG.search(source):
        raise CampaignError("%s does not start with .org 0" % kernel.source)
    source = FIRST_ORG.sub(lambda _: KERNEL_START, source, count=1) + "\n" + kernel.data()
    name = kernel.name + "_external"
    path = os.path.join(folder, name + ".s")
    with open(path, "w", encoding="utf-8") as handle:
        handle.write(source)
    _, text = hiias.assemble(source, path, SIZES)
    image = os.path.join(folder, name + ".img")
    with open(image, "w", encoding="utf-8") as handle:
        handle.write(text)
    return name, image


def set_lines(program):
    """The line of each cache set when no two external lines of the program, or of the zero
    lines the bench puts after it that fetch ahead can reach, fall into one set, else None."""
    lines = set()
    for address in program:
        if address >= 0x100000:
            lines |= {address // 16 + extra for extra in range(4)}
    by_set = {line % CACHE_SETS: line for line in lines}
    return by_set if len(by_set) == len(lines) else None


def prepare_cache(args, bench_args):
    """Assembles the external-program workloads and makes one clean run of each, args.jobs at a
    time."""
    folder = os.path.join(args.out, "clean-cache")
    os.makedirs(folder, exist_ok=True)
    workloads = []
    for source in sorted(os.listdir(CASES)):
        if not (source.startswith("cache_") and source.endswith(".s")):
            continue
        name = source[:-2]
        with open(os.path.join(CASES, source), encoding="utf-8") as handle:
            text = handle.read()
        # A reset in the run clears the counters that the trial reads
        if re.search(r"bench: \+(xmem_reset|refill_reset|boot)=", text):
            continue
        _, image_text = hiias.assemble(text, os.path.join(CASES, source), SIZES)
        image = os.path.join(folder, name + ".img")
        with open(image, "w", encoding="utf-8") as handle:
            handle.write(image_text)
        code = "\n".join(line.split(";", 1)[0] for line in text.splitlines())
        workload = Workload(name, ["+prog=" + image], cache_enabled=re.search(r"\bICCTRL\b|0x8310", code) is not None)
        workload.cache_lines_known = "isync" not in code
        workloads.append(workload)
    if not workloads:
        raise CampaignError("no cache_* programs in %s" % CASES)
    for kernel_class in models.KERNELS:
        kernel = placed_kernel(kernel_class)
        name, image = external_kernel_image(kernel, folder)
        workloads.append(Workload(name, ["+prog=" + image], kernel))

    runs = []
    for workload in workloads:
        access = os.path.join(folder, workload.name + ".access")
        log = os.path.join(folder, workload.name + ".log")
        command = [args.tb] + workload.plusargs + bench_args + ["+upset_log=" + access, "+trace"]
        dump = os.path.join(folder, workload.name + ".dump")
        if workload.kernel:
            command.append("+dtcm_dump=%s,%x,%d" % (dump, workload.kernel.out, workload.kernel.out_words))
        runs.append((command, log, access, dump))
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(lambda run: run_bench(run[0], run[1]), runs))

    for workload, (_, log, access, dump), (code, lines) in zip(workloads, runs, results):
        passed = [PASS_LINE.match(line) for line in lines if PASS_LINE.match(line)]
        if code != 0 or not passed or not os.path.exists(access):
            raise CampaignError("clean run of %s failed (exit %s), log %s" % (workload.name, code, log))
        workload.cycles = int(passed[0].group(2))
        info = [dict(FIELDS.findall(line)) for line in lines if line.startswith("UPSET-INFO")]
        if not info:
            raise CampaignError("no UPSET-INFO line from the bench, log %s" % log)
        for array in CACHE_ARRAYS:
            shape = (int(info[0].get(array.name + "_words", -1)), int(info[0].get(array.name + "_width", -1)))
            if shape != (array.words, array.width) or int(info[0].get("cache_sets", -1)) != CACHE_SETS \
                    or int(info[0].get("ctag_data", -1)) != ARRAY["ctag"].data_bits:
                raise CampaignError("bench reports another %s shape than the campaign's table" % array.name)
        read_access_log(access, workload)
        program, _ = run_kernels.image_contents(workload.plusargs[0][len("+prog="):])
        workload.set_lines = set_lines(program) or {}
        workload.cache_lines_known = workload.cache_lines_known and bool(workload.set_lines)
        if workload.cache_enabled and not workload.cache_read_after(0):
            raise CampaignError("%s reads no cache word, log %s" % (workload.name, log))
        if workload.kernel:
            values = read_dump(dump, workload.kernel.out_words)
            if values != workload.kernel.expected():
                raise CampaignError("clean run of %s differs from the NumPy model, log %s" % (workload.name, log))
    return workloads


# DRAWING UPSETS

@dataclass
class Trial:
    number: int
    kind: str  # single, double, unread or register
    selection: str
    workload: Workload
    array: str
    word: int
    bits: tuple
    cycle: int

    def text(self):
        bits = ",".join(str(b) for b in self.bits)
        if self.array == "reg":
            where = "register bit %d" % self.word
        elif self.array == "ctag":
            where = "cache tag way %d set %d bits %s" % (self.word // CACHE_SETS, self.word % CACHE_SETS, bits)
        elif self.array == "cdata":
            where = "cache data way %d set %d word %d bits %s" % (
                self.word // (4 * CACHE_SETS), self.word % (4 * CACHE_SETS) // 4, self.word % 4, bits)
        else:
            where = "%s word %04x bit%s %s" % (self.array, self.word, "s" if len(self.bits) > 1 else "", bits)
        return "%s at cycle %d of %s (%s)" % (where, self.cycle, self.workload.name, self.selection)

    def plusargs(self):
        args = ["+upset_array=" + self.array, "+upset_cycle=%d" % self.cycle]
        if self.array == "reg":
            return args + ["+upset_bit=%d" % self.word]
        args += ["+upset_addr=%x" % self.word, "+upset_bits=" + ",".join(str(b) for b in self.bits)]
        if self.kind == "unread":
            args.append("+upset_scrub=%d,%d" % (SCRUB_RATE, SCRUB_WAIT))
        return args


def pick_bit(rng, pool):
    """A bit uniform over the (array, word) pool: a word, kept in proportion to its width."""
    widest = max(array.width for array in ARRAYS)
    while True:
        array, word = rng.choice(pool)
        if rng.randrange(widest) < ARRAY[array].width:
            return array, word, rng.randrange(ARRAY[array].width)


def draw_cache(args, workloads, trials):
    """Cache trials: single-bit upsets alternate between a word uniform over both cache arrays
    and a word that the clean run reads after the upset cycle, double-bit upsets always take
    the latter. A draw of its own, so that adding cache trials leaves the TCM draw as it was."""
    rng = random.Random(args.seed * 7919 + 17)
    whole = [(array.name, word) for array in CACHE_ARRAYS for word in range(array.words)]
    widest = max(array.width for array in CACHE_ARRAYS)
    plan = [("cache", n) for n in range(args.cache)] + [("cache-double", n) for n in range(args.cache_double)]
    for kind, n in plan:
        while True:
            workload = rng.choice(workloads)
            cycle = rng.randint(1, workload.cycles)
            candidates = workload.cache_read_after(cycle)
            if candidates:
                break
        selection = "uniform" if kind == "cache" and n % 2 == 0 else "read after"
        while True:
            array, word = rng.choice(whole if selection == "uniform" else candidates)
            if rng.randrange(widest) < ARRAY[array].width:
                break
        bits = rng.sample(range(ARRAY[array].width), 1 if kind == "cache" else 2)
        trials.append(Trial(len(trials) + 1, kind, selection, workload, array, word, tuple(sorted(bits)), cycle))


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

    for _ in range(args.unread):
        workload = rng.choice(workloads)
        cycle = rng.randint(1, workload.cycles)
        used_words = set(workload.used("dtcm"))
        while True:
            word = rng.randrange(ARRAY["dtcm"].words)
            if word not in used_words:
                break
        add("unread", "never read", workload, "dtcm", word, rng.sample(range(ARRAY["dtcm"].width), 2), cycle)

    # A configuration upset raises the error NMI, and the kernels have no handler at its
    # vector, so their register trials keep to the core's register files. A register upset
    # comes at least REGISTER_END_MARGIN cycles before the clean run ends, because the NMI
    # that it requests three cycles later would otherwise be entered after the run's end,
    # where the model no longer follows the design.
    for _ in range(args.register):
        workload = rng.choice(workloads)
        cycle = rng.randint(1, max(1, workload.cycles - REGISTER_END_MARGIN))
        drawn = workload.reg_bits - workload.cfg_bits if workload.kernel else workload.reg_bits
        bit = rng.randrange(drawn) if drawn else 0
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
    first_read: int = None  # cycle of the first of them
    mismatch: tuple = None  # packet, pc, differences
    seen_fault: int = None
    seen_record: dict = None  # fields of the design's record at the first mismatch
    sweep: tuple = None  # words, first address, expected, seen
    failure: str = ""
    readout: str = "not-run"
    snapshots: dict = field(default_factory=dict)  # phase -> fields of an error unit readout
    dma_read: dict = None
    scrub_wait: dict = None
    syndrome: int = None
    register: str = ""
    config_addr: int = None  # register address of an upset configuration entry
    followed: int = 0  # packets whose slot 10 the model was told of


def parse_run(code, lines):
    run = Run(code)
    for line in lines:
        if line.startswith("UPSET-INJECT"):
            fields = dict(FIELDS.findall(line))
            run.injected = "none" not in fields
            run.not_injected = fields.get("none", "")
            if " name=" in line:
                run.register = line.split(" name=", 1)[1].split(" cycle=", 1)[0]
            if "cfg_addr" in fields:
                run.config_addr = int(fields["cfg_addr"], 16)
        elif line.startswith("UPSET-FOLLOW"):
            run.followed += 1
        elif line.startswith("UPSET-READOUT"):
            fields = dict(FIELDS.findall(line))
            run.snapshots[fields["phase"]] = fields
        elif line.startswith("UPSET-DMA-READ"):
            run.dma_read = dict(FIELDS.findall(line))
        elif line.startswith("UPSET-SCRUB-WAIT"):
            run.scrub_wait = dict(FIELDS.findall(line))
        elif line.startswith("UPSET-SYNDROME"):
            run.syndrome = int(dict(FIELDS.findall(line))["synd"], 16)
        elif line.startswith("UPSET-FAULT"):
            run.fault = dict(FIELDS.findall(line))
        elif line.startswith("UPSET-OTHER-FAULT"):
            run.other = dict(FIELDS.findall(line))
        elif line.startswith("UPSET-MODEL"):
            run.model = int(dict(FIELDS.findall(line))["packet"])
        elif line.startswith("UPSET-NMI"):
            run.nmi = True
        elif line.startswith("UPSET-READ "):
            run.word_reads += 1
            if run.first_read is None:
                run.first_read = int(dict(FIELDS.findall(line))["cycle"])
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
            run.seen_record = dict(FIELDS.findall(line))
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
    if trial.array == "reg" or run.word != "upset":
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
        return "run timed out"
    if run.mismatch:
        packet, pc, diffs = run.mismatch
        fault = "" if run.seen_fault in (None, 0) else ", design faulted with slot %d" % run.seen_fault
        return "first mismatch at packet %d pc %s%s:%s" % (packet, pc, fault, " " + diffs[:200])
    if run.failure:
        return run.failure[:300]
    if not run.passed:
        return "no verdict from the bench (exit %s)" % run.code
    return "passed"


# ERROR UNIT READOUT

@dataclass
class Snapshot:
    valid: bool
    kind: int
    source: int
    address: int
    bank: int
    syndrome: int
    nmi_status: int
    pin: bool
    bus_error: bool
    counters: dict


def snapshot(fields):
    if fields is None:
        return None
    status = int(fields["status"], 16)
    counters = {int(name[1:], 16): int(value) for name, value in fields.items() if re.match(r"c[0-9a-f]{4}$", name)}
    return Snapshot(bool(status >> 15 & 1), status >> 8 & 7, status & 15, int(fields["addr"], 16),
                    int(fields["bank"]), int(fields["synd"], 16), int(fields["nmi_status"], 16),
                    fields["pin"] == "1", fields["bus_error"] == "1", counters)


def own_counters(trial, bank):
    if trial.array == "itcm":
        return CNT_ITCM_C, CNT_ITCM_U
    return CNT_DTCM_C + bank, CNT_DTCM_U + bank


def capture_problems(trial, snap, kind, bank, syndrome):
    """The capture names the upset word with the given kind."""
    problems = []
    if not snap.valid:
        return ["no capture"]
    if snap.source == SOURCE_AXI:
        return []
    if snap.kind != kind:
        problems.append("kind %d, %d expected" % (snap.kind, kind))
    if snap.source != SOURCE[trial.array]:
        problems.append("source %d" % snap.source)
    if snap.address != trial.word:
        problems.append("FE_ADDR %06x" % snap.address)
    if trial.array == "dtcm" and snap.bank != bank:
        problems.append("bank %d, %d expected" % (snap.bank, bank))
    if syndrome is not None and snap.syndrome != syndrome:
        problems.append("FE_SYND %02x, %02x expected" % (snap.syndrome, syndrome))
    return problems


# The random programs make external accesses that the AXI model may answer with an error, so
# CNT_AXI and an AXI capture belong to the workload, never to the upset
def stray_counters(snap, allowed):
    return ["%04x=%d" % (address, value) for address, value in sorted(snap.counters.items())
            if value and address not in allowed and address != CNT_AXI]


def dtcm_bank(word):
    pair_bits = (ARRAY["dtcm"].words // DTCM_BANKS * 2).bit_length() - 1
    return (word >> pair_bits) << 1 | (word & 1)


def cache_address_problems(trial, address):
    """FE_ADDR is the program byte address of the word looked up, in external program memory,
    whose set (tag) or set and word (data) are those of the upset."""
    problems = []
    if not 0x100000 <= address <= 0xFFFFFF:
        problems.append("FE_ADDR %06x outside external program memory" % address)
    if address & 3:
        problems.append("FE_ADDR %06x is not a word address" % address)
    sets, words = CACHE_SETS, 4 * CACHE_SETS
    if trial.array == "ctag" and (address >> 4) % sets != trial.word % sets:
        problems.append("FE_ADDR %06x is not in set %d" % (address, trial.word % sets))
    if trial.array == "cdata" and (address >> 2) % words != trial.word % words:
        problems.append("FE_ADDR %06x is not set %d word %d" % (address, trial.word % words // 4, trial.word % 4))
    line = trial.workload.set_lines.get(trial.word % words // 4 if trial.array == "cdata" else trial.word % sets)
    if trial.workload.cache_lines_known and line is not None and address >> 4 != line:
        problems.append("FE_ADDR %06x is not in line %06x, the program's only line in the set" % (address, line * 16))
    return problems


def data_hit_expected(trial, run):
    """Whether the first read of an upset data word at its SRAM was a lookup that hit it. The
    run equals the clean run up to that read, so the line was installed in the upset's way if
    the clean run wrote the word (a refill) before then. With one line per set and no isync,
    an installed line stays valid until it is refilled, so the read is a hit. Otherwise the
    bench cannot tell, and returns None."""
    workload = trial.workload
    if not workload.cache_lines_known:
        return None
    first_write = workload.first_writes.get((trial.array, trial.word))
    return first_write is not None and first_write < run.first_read


def check_cache_readout(trial, run, end):
    """A cache upset is one kind 0 event in CNT_TAG or CNT_DATA, source 2 or 3, when a lookup
    reads it while the cache is enabled, and nothing otherwise."""
    counter = CNT_CACHE[trial.array]
    count = end.counters.get(counter, 0)
    name = "CNT_TAG" if trial.array == "ctag" else "CNT_DATA"
    problems = ["counter " + text for text in stray_counters(end, (counter,))]
    own_capture = end.valid and end.source != SOURCE_AXI
    if end.nmi_status:
        problems.append("NMI_STATUS %04x" % end.nmi_status)
    if not trial.workload.cache_enabled or run.word_reads == 0:
        why = "with the cache disabled" if not trial.workload.cache_enabled else "for a word never read"
        if count:
            problems.append("%s %d %s" % (name, count, why))
        if own_capture:
            problems.append("capture source %d kind %d %s" % (end.source, end.kind, why))
        return problems
    hit = trial.array == "ctag" or data_hit_expected(trial, run)
    if hit is False:
        if count:
            problems.append("%s %d for a word whose line was not installed when it was read" % (name, count))
        if own_capture:
            problems.append("capture source %d kind %d for a word whose line was not installed" % (
                end.source, end.kind))
        return problems
    if count == 0:
        if hit is not None:
            problems.append("%s 0 after %d reads of the %s" % (
                name, run.word_reads, "entry's set" if trial.array == "ctag" else "word of an installed line"))
        return problems
    if count > 1:
        problems.append("%s: %s %d" % (CACHE_REPEATED, name, count))
    overflow = int(run.snapshots["end"]["status"], 16) >> 14 & 1
    if count == 1 and overflow and not end.counters.get(CNT_AXI, 0):
        problems.append("FE_STATUS overflow after one event")
    if not end.valid:
        problems.append("no capture")
    elif end.source != SOURCE_AXI:
        if end.kind != KIND_CORRECTED:
            problems.append("kind %d, %d expected" % (end.kind, KIND_CORRECTED))
        if end.source != SOURCE[trial.array]:
            problems.append("source %d, %d expected" % (end.source, SOURCE[trial.array]))
        problems += cache_address_problems(trial, end.address)
    return problems


def config_problems(run, end):
    """A configuration entry with bad parity is reported once by its unit: kind 2 of its
    source with its address in FE_ADDR and FE_SYND 0, CNT_REG, NMI_STATUS bit 3 and the NMI."""
    problems = ["counter " + text for text in stray_counters(end, (CNT_REG,))]
    unit = run.register.split(" ")[0]
    if end.counters.get(CNT_REG, 0) != 1:
        problems.append("CNT_REG %d, 1 expected" % end.counters.get(CNT_REG, 0))
    if not end.valid:
        problems.append("no capture")
    elif end.source != SOURCE_AXI:
        if end.kind != KIND_PARITY:
            problems.append("kind %d, %d expected" % (end.kind, KIND_PARITY))
        if end.source != CONFIG_SOURCE.get(unit, -1):
            problems.append("source %d for %s" % (end.source, unit))
        if end.address != run.config_addr:
            problems.append("FE_ADDR %06x, %04x expected" % (end.address, run.config_addr))
        if end.syndrome != 0:
            problems.append("FE_SYND %02x" % end.syndrome)
    if not end.nmi_status & NMI_CONFIG:
        problems.append("NMI_STATUS %04x" % end.nmi_status)
    if not run.nmi:
        problems.append("no error NMI in the run")
    return problems


def check_readout(trial, run, fault_slot, fault_pc):
    """Returns (problems, reported). reported says that the error unit raised the NMI for an
    uncorrectable word that no packet consumed (kinds 6 and 7)."""
    if run.readout != "done":
        return ["readout %s" % run.readout], False
    end = snapshot(run.snapshots.get("end"))
    if end is None:
        return ["no readout"], False
    problems = []
    if end.bus_error:
        problems.append("error response on a register read")
    if trial.kind in CACHE_KINDS:
        return problems + check_cache_readout(trial, run, end), False

    if trial.array == "reg" and run.config_addr is not None:
        return problems + config_problems(run, end), False
    if trial.array == "reg":
        problems += ["counter " + text for text in stray_counters(end, (CNT_REG,))]
        if fault_slot == 10:
            if end.counters.get(CNT_REG, 0) == 0:
                problems.append("CNT_REG 0")
            if not end.valid:
                problems.append("no capture")
            elif end.source != SOURCE_AXI:
                file = run.register.split(" ")[0].split(".")[0]
                name = run.register.split(" ")[1] if " " in run.register else ""
                if end.kind != KIND_PARITY:
                    problems.append("kind %d" % end.kind)
                source = 6 if name in FLOW_REGISTERS else SOURCE.get(file, -1)
                if end.source != source:
                    problems.append("source %d for %s" % (end.source, file))
                if end.address != fault_pc:
                    problems.append("FE_ADDR %06x, packet %06x" % (end.address, fault_pc))
                if name in REGISTER_INDEX and end.syndrome & 0x3F != REGISTER_INDEX[name]:
                    problems.append("FE_SYND %02x, index %02x expected" % (end.syndrome, REGISTER_INDEX[name]))
        return problems, False

    bank = dtcm_bank(trial.word) if trial.array == "dtcm" else 0
    corrected, uncorrectable = own_counters(trial, bank)
    problems += ["counter " + text for text in stray_counters(end, (corrected, uncorrectable))]
    reported = False
    if trial.kind == "single":
        if end.counters.get(uncorrectable, 0):
            problems.append("uncorrectable count %d" % end.counters[uncorrectable])
        if run.word_reads == 0:
            if end.counters.get(corrected, 0):
                problems.append("corrected count %d for a word never read" % end.counters[corrected])
            if end.valid and end.source != SOURCE_AXI:
                problems.append("capture of a word never read")
        else:
            if end.counters.get(corrected, 0) == 0:
                problems.append("%s: corrected count 0 after %d reads at the SRAM" % (UNCOUNTED, run.word_reads))
            else:
                problems += capture_problems(trial, end, KIND_CORRECTED, bank, run.syndrome)
        return problems, False

    if end.counters.get(corrected, 0):
        problems.append("corrected count %d for a double-bit upset" % end.counters[corrected])
    if trial.kind == "unread":
        wait = run.scrub_wait or {}
        reported = (wait.get("pin") == "1" and end.nmi_status & NMI_UNCORRECTABLE != 0
                    and end.counters.get(uncorrectable, 0) != 0)
        if wait.get("pin") != "1":
            problems.append("no error NMI within %s cycles" % wait.get("cycles", "?"))
        if end.counters.get(uncorrectable, 0) == 0:
            problems.append("uncorrectable count 0")
        if not end.nmi_status & NMI_UNCORRECTABLE:
            problems.append("NMI_STATUS %04x" % end.nmi_status)
        problems += capture_problems(trial, end, KIND_SCRUB, bank, run.syndrome)
        return problems, reported

    if fault_slot == 9:
        if end.counters.get(uncorrectable, 0) == 0:
            problems.append("uncorrectable count 0 after slot 9")
        problems += capture_problems(trial, end, KIND_UNCORRECTABLE, bank, run.syndrome)
    elif run.word_reads == 0 and (end.valid and end.source != SOURCE_AXI or end.counters.get(uncorrectable, 0)):
        problems.append("capture or count for a word never read")
    dma = snapshot(run.snapshots.get("dma"))
    if dma is not None:
        before = end.counters.get(uncorrectable, 0)
        problems += ["counter after the slave read " + text for text in stray_counters(dma, (corrected, uncorrectable))]
        if (run.dma_read or {}).get("resp") != str(SLVERR):
            problems.append("slave read answered %s, SLVERR expected" % (run.dma_read or {}).get("resp"))
        # the core may still read the word after the end, so the count may rise by more than one
        if dma.counters.get(uncorrectable, 0) <= before and before != 0xFFFF:
            problems.append("uncorrectable count %d after the slave read, %d before" % (
                dma.counters.get(uncorrectable, 0), before))
        if not end.valid:
            problems += ["after the slave read " + text
                         for text in capture_problems(trial, dma, KIND_DMA, bank, run.syndrome)]
        if not dma.nmi_status & NMI_UNCORRECTABLE:
            problems.append("NMI_STATUS %04x after the slave read" % dma.nmi_status)
        if (run.dma_read or {}).get("pin") != "1":
            problems.append("err_nmi_o low after the slave read")
        reported = ((run.dma_read or {}).get("resp") == str(SLVERR) and (run.dma_read or {}).get("pin") == "1"
                    and dma.nmi_status & NMI_UNCORRECTABLE != 0
                    and (dma.counters.get(uncorrectable, 0) > before or before == 0xFFFF))
    return problems, reported


def judge(trial, run, values):
    """Returns (good, outcome, expected, seen) for one trial, and the disagreements of the
    error unit readout, which count in a class of their own."""
    if not run.injected:
        reason = run.not_injected or "no UPSET-INJECT line"
        return (False, "not injected", "an upset injected", reason), []
    fault = run.fault or {}
    problems, _ = check_readout(trial, run, int(fault.get("slot", 0)), int(fault.get("pc", "0"), 16))
    if trial.array == "reg" and run.config_addr is not None:
        return config_verdict(run, problems), []
    return verdict(trial, run, values), problems


def config_verdict(run, problems):
    """A configuration upset is detected by its unit's event. The run must still match the
    model, which takes slot 10 where the design does while the upset MPU register or XPAGE has
    bad parity. A region with bad parity over the slot 10 handler faults the handler itself."""
    expected = "kind 2 event, CNT_REG and the NMI, run as the model with slot 10 where consumed"
    if problems:
        return False, "not reported", expected, "; ".join(problems)
    followed = ", slot 10 at %d packets" % run.followed if run.followed else ""
    if run.passed:
        return True, "reported" + (", slot 10" if run.followed else ""), expected, "event" + followed
    if run.followed > 1 and run.mismatch is None and (run.code == "time-out" or "cycle limit" in run.failure):
        return False, "handler denied", expected, "event%s, then no end: %s" % (followed, what_happened(run))
    return False, "model differs", expected, "event%s, then %s" % (followed, what_happened(run))


def cache_verdict(trial, run, values):
    """The line is refetched, so every cache upset leaves the results bit-exact. A refetch costs
    cycles, so a program's own timing check may fail while its results hold."""
    expected = "results bit-exact"
    if run.nmi:
        return False, "error NMI", expected, "error NMI raised for a cache upset"
    slower = (not run.passed and run.code != "time-out" and run.mismatch is None
              and TIMING_ONLY in run.failure)
    if not (run.passed or slower):
        return False, "not exact", expected, what_happened(run)
    good, detail = outputs_exact(trial, values, False)
    if not good:
        return False, "output differs", expected, detail
    hit = (trial.array == "ctag" or data_hit_expected(trial, run)) if run.word_reads else False
    if run.word_reads and not trial.workload.cache_enabled:
        outcome = "read, cache disabled"
    elif run.word_reads and hit is None:
        outcome = "read, " + CACHE_UNDECIDED
    elif run.word_reads:
        outcome = "read, refetched" if hit else "read by a miss"
    elif run.word in ("restored", "rewritten"):
        outcome = "overwritten"
    else:
        outcome = "never read"
    return True, outcome + (", slower" if slower else ""), expected, "bit-exact"


# Misses of a weakness that dv/known_issues.txt lists are reported as KNOWN and do not fail the
# run: a register upset that no check finds, and an error-unit readout whose only disagreement is
# a DTCM word read at the SRAM but not counted
KNOWN_MISSES = {("register", "silent"): "upset-reg-silent",
                ("register", "handler denied"): "weak-cfg-handler-denied"}
KNOWN_UNCOUNTED = "upset-eu-uncounted"


def listed_issues():
    path = os.path.join(HERE, "..", "known_issues.txt")
    if not os.path.exists(path):
        return set()
    with open(path, encoding="utf-8") as handle:
        return {line.split()[0] for line in handle if line.strip() and not line.startswith("#")}


def verdict(trial, run, values):
    if trial.kind in CACHE_KINDS:
        return cache_verdict(trial, run, values)
    fault = run.fault or {}
    fault_packet = int(fault["packet"]) if fault.get("packet", "late").isdigit() else None
    fault_slot = int(fault.get("slot", 0))
    fault_pc = int(fault.get("pc", "0"), 16)
    latent = latent_only(trial, run)
    _, reported = check_readout(trial, run, fault_slot, fault_pc)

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

    if trial.kind == "unread":
        expected = "scrubber report: kind 7, CNT_DTCM_U and the error NMI"
        if reported:
            return True, "scrubbed", expected, "kind 7 and the NMI after %s cycles" % run.scrub_wait["cycles"]
        return False, "not reported", expected, what_happened(run)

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
        if latent and reported:
            return True, "reported", expected, "kind 6 and the NMI at the slave read of the latent word"
        if latent:
            return False, "latent", expected, (
                "no packet faulted and the upset is still in the word, read %d times at the SRAM after "
                "the upset, and the slave read did not report it" % run.word_reads)
        return False, "not detected", expected, what_happened(run)

    expected = "run bit-exact, or slot 10 at the reading packet"
    if run.passed:
        return True, "no effect", expected, "run bit-exact"
    if fault_slot == 10 and fault_packet is not None and run.mismatch and run.mismatch[0] == fault_packet:
        return True, "fault", expected, "slot 10 at packet %d" % fault_packet
    name = run.register.split(" ")[1] if " " in run.register else ""
    record = run.seen_record or {}
    entry_fault = record.get("entry") == "1" and all(
        record.get(field) == value for field, value in ENTRY_FAULT_STATE.items())
    if name in ENTRY_FAULT_REGISTERS and run.mismatch and entry_fault and fault_slot in (0, 14):
        return True, "entry fault", expected, "slot 14 entry at packet %d after an upset of %s" % (
            run.mismatch[0], name)
    return False, "silent", expected, what_happened(run)


def run_trial(args, bench_args, trial):
    folder = os.path.join(args.out, "trials")
    log = os.path.join(folder, "%05d.log" % trial.number)
    command = [args.tb] + trial.workload.plusargs + bench_args + trial.plusargs()
    dump = None
    kernel = trial.workload.kernel
    if kernel:
        dump = os.path.join(folder, "%05d.dump" % trial.number)
        command.append("+dtcm_dump=%s,%x,%d" % (dump, kernel.out, kernel.out_words))
    code, lines = run_bench(command, log, UNREAD_TIMEOUT if trial.kind == "unread" else RUN_TIMEOUT)
    run = parse_run(code, lines)
    values = read_dump(dump, kernel.out_words) if kernel else None
    (good, outcome, expected, seen), unit = judge(trial, run, values)
    if good and not unit:
        os.remove(log)
    if dump and os.path.exists(dump):
        os.remove(dump)
    return trial, good, outcome, expected, seen, unit


# DIRECTED CASE

MAC2_SOURCE = os.path.join(HERE, "..", "tests", "cases", "upset", "mac2_coef.s")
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


REG_SOURCE = os.path.join(HERE, "..", "tests", "cases", "upset", "reg_replace.s")
# (case, upset register bit as the bench names it, label of the packet that faults with slot 10)
REG_CASES = (("adop-mov", "agu.spec r4 parity", None),
             ("window-replace", "pfu.com reta parity", None),
             ("window-store-brc1", "pfu.com brc1 parity", "brc1_store"),
             ("window-store-t3", "du t3 parity", "t3_store"),
             ("adop-add", "agu.spec r5 parity", "add_dst"))


# Routes by which W writes a register (dv/tests/cases/upset/reg_routes.s): (case, upset register
# bit, label of the packet that faults with an upset before the first packet or None where the
# route replaces the register whole, label of the first read after the program's rpt or None
# where no packet reads that copy after it). A 16-bit window store to a pointer checks the
# committed copy, and one to bk or bsa the address stage's copy.
ROUTE_SOURCE = os.path.join(HERE, "..", "tests", "cases", "upset", "reg_routes.s")
ROUTE_CASES = (("route-a1", "du a1 parity", "a1_write", "a1_read"),
               ("route-t2", "du t2 parity", "t2_write", "t2_read"),
               ("route-trn0", "du trn0 parity", "trn0_write", "trn0_read"),
               ("route-trn1", "du trn1 parity", None, "trn1_read"),
               ("route-st0", "du st0 parity", "st0_write", "st0_read"),
               ("route-a3", "du a3 parity", None, "a3_read"),
               ("route-t0", "du t0 parity", None, "t0_read"),
               ("route-r2", "agu.spec r2 parity", None, "r2_read"),
               ("route-r4", "agu.spec r4 parity", None, "r4_read"),
               ("route-r5", "agu.spec r5 parity", None, "r5_read"),
               ("route-r5-committed", "agu.com r5 parity", "r5_write", None),
               ("route-ssp", "agu.spec ssp parity", None, "ssp_read"),
               ("route-cfct", "pfu.com cfct parity", "cfct_write", "cfct_read"),
               ("route-brc1", "pfu.com brc1 parity", "brc1_write", "brc1_read"),
               ("route-reta", "pfu.com reta parity", None, "reta_read"),
               ("route-bk2", "agu bk2 parity", "bk2_write", "circ_read"),
               ("route-bk2-copy", "regs bk2 parity", None, "bk2_read"),
               ("route-bsa2", "agu bsa2 parity", "bsa2_write", "circ_read"),
               ("route-bsa2-copy", "regs bsa2 parity", None, "bsa2_read"))
ROUTE_DELAY_OFFSET = 100  # cycles into the program's 400-cycle rpt at which the later upset lands


def run_register_case(args, bench_args, image, symbols, case, name, label, cycle=0):
    """One parity upset, before the first packet or at the given cycle: a replaced register
    leaves the run bit-exact with no event, and a register that a packet reads (an
    address-stage AU op, a 16-bit window store, a later read) faults exactly that packet."""
    folder = os.path.join(args.out, "directed")
    command = [args.tb, "+prog=" + image] + bench_args + [
        "+upset_array=reg", "+upset_reg=" + name, "+upset_cycle=%d" % cycle]
    # The entry of a parity fault reads reta, cfct and st1 itself, so an upset in one of them
    # sends that entry to slot 14, which the model cannot follow; the run then ends in a
    # mismatch at the entry, which must be the slot 14 entry that the instruction set gives.
    # ssp is read from the committed pointer file, which the fault restores before the entry.
    register = name.split(" ")[1]
    entry_fault = label is not None and name.startswith("pfu.") and register in ENTRY_FAULT_REGISTERS
    if label:
        command.append("+upset_model=%x,1,10" % symbols[label])
    log = os.path.join(folder, case + ".log")
    code, lines = run_bench(command, log)
    run = parse_run(code, lines)
    fault = run.fault or {}
    problems = []
    if run.register != name:
        problems.append("upset %s, %s expected" % (run.register or "none", name))
    if entry_fault:
        seen = run.seen_record or {}
        slot14 = symbols["slot14"]
        if not run.mismatch or not fault or run.mismatch[0] != int(fault.get("packet", "0")) + 1:
            problems.append("no mismatch at the entry behind the fault: %s" % what_happened(run))
        elif seen.get("entry") != "1" or int(seen.get("pc", "0"), 16) != slot14 or \
                seen.get("ssp") != ENTRY_FAULT_STATE["ssp"]:
            problems.append("entry %s, slot 14 at %06x with ssp %s expected" % (
                seen or "none", slot14, ENTRY_FAULT_STATE["ssp"]))
    elif not run.passed:
        problems.append("bench: %s" % what_happened(run))
    if label is None:
        if fault:
            problems.append("slot %s at pc %s for an upset that a write replaced" % (
                fault.get("slot"), fault.get("pc")))
        end = snapshot(run.snapshots.get("end"))
        if end is None or run.readout != "done":
            problems.append("readout %s" % run.readout)
        elif end.counters.get(CNT_REG, 0) or end.valid:
            problems.append("CNT_REG %d, capture %d for an upset that a write replaced" % (
                end.counters.get(CNT_REG, 0), end.valid))
    elif fault.get("slot") != "10" or int(fault.get("pc", "0"), 16) != symbols[label]:
        problems.append("first parity fault %s, slot 10 at pc %06x expected" % (fault or "none", symbols[label]))
    elif entry_fault:
        pass
    elif run.model == 0 or int(fault["packet"]) != run.model:
        problems.append("fault at packet %s, the model's packet is %d" % (fault["packet"], run.model))
    else:
        trial = Trial(0, "register", "directed", None, "reg", 0, (), 0)
        readout, _ = check_readout(trial, run, 10, symbols[label])
        problems += ["error unit " + text for text in readout]
    verdict = "PASS" if not problems else "FAIL"
    if entry_fault:
        detail = "slot 10 at packet %s, its entry to slot 14" % fault.get("packet")
    elif label:
        detail = "slot 10 at packet %s" % fault.get("packet")
    else:
        detail = "bit-exact, no event"
    say_text = "%-16s %-4s %s: %s, log %s" % (case, verdict, name, "; ".join(problems) or detail, log)
    return not problems, say_text


def directed_image(folder, path):
    with open(path, encoding="utf-8") as handle:
        source = handle.read()
    assembler, text = hiias.assemble(source, path, SIZES)
    image = os.path.join(folder, os.path.splitext(os.path.basename(path))[0] + ".img")
    with open(image, "w", encoding="utf-8") as handle:
        handle.write(text)
    return image, assembler.symbols


def delay_cycle(args, bench_args, image, pc, folder):
    """The cycle of the first trace record at pc in a run without upsets, plus ROUTE_DELAY_OFFSET."""
    log = os.path.join(folder, "reg_routes_clean.log")
    _, lines = run_bench([args.tb, "+prog=" + image, "+trace"] + bench_args, log)
    for line in lines:
        match = re.match(r"(\d+): pc=([0-9a-f]+) ", line)
        if match and int(match.group(2), 16) == pc:
            return int(match.group(1)) + ROUTE_DELAY_OFFSET
    raise CampaignError("the clean run of %s never retired the packet at %06x, log %s" % (image, pc, log))


def run_register_cases(args, bench_args, say):
    """The directed register cases of REG_CASES and ROUTE_CASES, each a run of its own. Every
    route case runs twice: with the upset before the first packet and during the rpt."""
    folder = os.path.join(args.out, "directed")
    os.makedirs(folder, exist_ok=True)
    image, symbols = directed_image(folder, REG_SOURCE)
    route_image, route_symbols = directed_image(folder, ROUTE_SOURCE)
    try:
        cycle = delay_cycle(args, bench_args, route_image, route_symbols["delay"], folder)
    except CampaignError as exc:
        say("%-16s FAIL %s" % ("route-delay", exc))
        return 0, 1
    jobs = [(image, symbols, case + (0,)) for case in REG_CASES]
    for case, name, before, after in ROUTE_CASES:
        jobs.append((route_image, route_symbols, (case + "-before", name, before, 0)))
        if after:
            jobs.append((route_image, route_symbols, (case + "-after", name, after, cycle)))
    results = []
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(lambda job: run_register_case(args, bench_args, job[0], job[1], *job[2]),
                                jobs))
    for _, text in results:
        say(text)
    return sum(1 for good, _ in results if good), sum(1 for good, _ in results if not good)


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
    if args.register_cases:
        good, bad = run_register_cases(args, bench_args, say)
        passed += good
        failed += bad
        if bad:
            exit_code = 1
    # FAIL_FAST=1, as in the mutant runs, starts no drawn trial after a failed directed case
    if exit_code and os.environ.get("FAIL_FAST") == "1":
        say("drawn trials not run: a directed case failed and FAIL_FAST is set")
        return passed, failed, exit_code

    try:
        trials = []
        if args.single or args.double or args.unread or args.register:
            workloads = prepare(args, bench_args)
            for workload in workloads:
                say("workload %-10s %5d cycles, reads to cycle %5d, %4d ITCM and %5d DTCM words used, "
                    "%d register bits" % (workload.name, workload.cycles, workload.read_span(),
                                          len(workload.used("itcm")), len(workload.used("dtcm")),
                                          workload.reg_bits))
            trials = draw(args, workloads)
        if args.cache or args.cache_double:
            cache_workloads = prepare_cache(args, bench_args)
            for workload in cache_workloads:
                reads = workload.cache_read_after(0)
                say("workload %-20s %5d cycles, cache %s, %3d tag entries and %4d data words read" % (
                    workload.name, workload.cycles, "enabled" if workload.cache_enabled else "disabled",
                    sum(1 for name, _ in reads if name == "ctag"), sum(1 for name, _ in reads if name == "cdata")))
            draw_cache(args, cache_workloads, trials)
    except (CampaignError, hiias.AsmError, ValueError) as exc:
        say("campaign not run: %s" % exc)
        return passed, failed + 1, 1
    say("seed %d: %d trials on %d processes" % (args.seed, len(trials), args.jobs))

    # The many single-bit trials run last, so that a campaign cut short still has every other
    # class whole in its trial list
    order = sorted(trials, key=lambda trial: (RUN_ORDER.index(trial.kind), trial.number))
    results = {kind: {} for kind in CLASSES}
    misses = []
    unit_misses = []
    with ThreadPoolExecutor(max_workers=args.jobs) as pool, \
            open(os.path.join(args.out, "trials.txt"), "w", encoding="utf-8") as listing:
        done = pool.map(lambda t: run_trial(args, bench_args, t), order)
        for count, (trial, good, outcome, expected, seen, unit) in enumerate(done, 1):
            listing.write("%05d %s %s %s: %s\n" % (trial.number, trial.kind, "good" if good else "MISS",
                                                  outcome, seen))
            if unit:
                listing.write("%05d error-unit MISS %s\n" % (trial.number, "; ".join(unit)))
                unit_misses.append((trial, unit))
            listing.flush()
            if count % 500 == 0:
                print("%d of %d trials run, %d missed" % (count, len(trials), len(misses)), flush=True)
            key = (outcome, trial.selection)
            results[trial.kind][key] = results[trial.kind].get(key, 0) + 1
            if good:
                passed += 1
            else:
                failed += 1
                misses.append((trial, outcome, expected, seen))

    listed = listed_issues()
    known = 0
    misses.sort(key=lambda miss: miss[0].number)
    for trial, outcome, expected, seen in misses:
        issue = KNOWN_MISSES.get((trial.kind, outcome), "")
        if issue in listed:
            known += 1
            failed -= 1
            say("KNOWN %05d %s %s: %s; expected %s, seen %s; known issue %s" % (
                trial.number, trial.kind, trial.text(), outcome, expected, seen, issue))
        else:
            say("MISS %05d %s %s: %s; expected %s, seen %s" % (
                trial.number, trial.kind, trial.text(), outcome, expected, seen))
    unit_misses.sort(key=lambda miss: miss[0].number)
    unit_known = [miss for miss in unit_misses if KNOWN_UNCOUNTED in listed and
                  all(text.startswith(UNCOUNTED) for text in miss[1])]
    for trial, unit in unit_misses:
        label = "KNOWN" if (trial, unit) in unit_known else "MISS"
        note = "; known issue %s" % KNOWN_UNCOUNTED if label == "KNOWN" else ""
        say("%s %05d error-unit %s %s: %s%s" % (label, trial.number, trial.kind, trial.text(),
                                               "; ".join(unit), note))

    say()
    for kind in CLASSES:
        counts = results[kind]
        total = sum(counts.values())
        if not total:
            continue
        good = total - sum(1 for miss in misses if miss[0].kind == kind)
        unlisted = sum(1 for miss in misses if miss[0].kind == kind and
                       KNOWN_MISSES.get((kind, miss[1]), "") not in listed)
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
        elif kind in CACHE_KINDS and good != total:
            say("%s: target 100 %% bit-exact, %d missed" % (CLASS_TITLES[kind], total - good))
            exit_code = 1
        elif good != total:
            say("%s: target 100 %% detected, %d missed, %d of them known issues" % (
                CLASS_TITLES[kind], total - good, total - good - unlisted))
            if unlisted:
                exit_code = 1
    cache_trials = [trial for trial in trials if trial.kind in CACHE_KINDS]
    if cache_trials:
        cache_unit = [unit for trial, unit in unit_misses if trial.kind in CACHE_KINDS]
        undecided = sum(count for kind in CACHE_KINDS for (outcome, _), count in results[kind].items()
                        if CACHE_UNDECIDED in outcome)
        say("error unit, cache: %d of %d trials agree with the upset (%d disagree, of which %d only in "
            "%s), %d data upsets read in programs where the bench cannot tell a hit, event not checked" % (
                len(cache_trials) - len(cache_unit), len(cache_trials), len(cache_unit),
                sum(1 for unit in cache_unit if all(text.startswith(CACHE_REPEATED) for text in unit)),
                CACHE_REPEATED, undecided))
    uncounted = sum(1 for _, unit in unit_misses if all(text.startswith(UNCOUNTED) for text in unit))
    say("error unit readout: %d of %d trials agree with the upset (%d disagree, of which %d only in "
        "%s)" % (len(trials) - len(unit_misses), len(trials), len(unit_misses), uncounted, UNCOUNTED))
    if len(unit_misses) > len(unit_known):
        failed += len(unit_misses) - len(unit_known)
        exit_code = 1
    known += len(unit_known)
    if known:
        say("%d missed upsets and readouts are known issues, not counted as failed" % known)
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
    parser.add_argument("--cache", type=int, default=0,
                        help="single-bit cache tag and data upsets in runs from external program memory")
    parser.add_argument("--cache-double", type=int, default=0,
                        help="double-bit cache upsets in words read after the upset")
    parser.add_argument("--directed", action="store_true", help="run the mac2 coefficient case")
    parser.add_argument("--register-cases", action="store_true",
                        help="run the directed register cases (address-stage AU op, replaced registers)")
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
            try:
                params = configure(args.tb)
                say("testbench " + " ".join("%s=%d" % item for item in params.items()))
                passed, failed, exit_code = campaign(args, bench_args, say)
            except CampaignError as exc:
                say("campaign not run: %s" % exc)
                passed, failed, exit_code = 0, 1, 1
        else:
            say("no testbench binary %s" % args.tb)
            passed, failed, exit_code = 0, 1, 1
        say("report %s, logs of missed upsets in %s" % (report_path, os.path.join(args.out, "trials")))
        say("%d passed, %d failed" % (passed, failed))
    return exit_code


if __name__ == "__main__":
    sys.exit(main())
