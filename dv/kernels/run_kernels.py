#!/usr/bin/env python3
"""Runs the FIR, FFT and correlation kernels and compares their outputs with the NumPy models."""

import argparse
import os
import re
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "asm"))
sys.path.insert(0, HERE)

import hiias  # noqa: E402
import models  # noqa: E402

RUN_TIMEOUT = int(os.environ.get("RUN_TIMEOUT", "600"))
TARGET_MACS_PER_CYCLE = 1.9
MAC_COUNT = {0x17: 1, 0x18: 1, 0x19: 1, 0x36: 2, 0x37: 2, 0x38: 2}
WRITE = re.compile(r"\[([0-9a-fA-F]{4})\]=([0-9a-fA-F]{4})")
PASS_LINE = re.compile(r"^PASS .*: (\d+) packets, (\d+) cycles(,|$)")
RETIRED = re.compile(r"^(\d+): pc=([0-9a-fA-F]+) ")


class CheckError(Exception):
    pass


# IMAGE

def placed_source(kernel):
    """The kernel's source with the .equ lines of its buffers set to its placement."""
    with open(os.path.join(HERE, "..", "tests", "cases", "kernels", kernel.source),
              encoding="utf-8") as handle:
        source = handle.read()
    for name, address in kernel.equs().items():
        source, count = re.subn(r"^(\s*\.equ\s+%s\s*,\s*)\S+" % name, r"\g<1>0x%04x" % address, source,
                                flags=re.MULTILINE)
        if count != 1:
            raise CheckError("%s has %d .equ lines for %s" % (kernel.source, count, name))
    return source


def bench_sizes(bench):
    """The parameters that the testbench reports with +params, as a dictionary."""
    try:
        done = subprocess.run([bench, "+params", "+verilator+coverage+file+/dev/null"],
                              stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                              timeout=60, check=False)
    except (OSError, subprocess.TimeoutExpired) as exc:
        raise CheckError("cannot ask %s for its parameters: %s" % (bench, exc))
    for line in done.stdout.splitlines():
        if line.startswith("PARAMS "):
            return {key: int(value) for key, value in (item.split("=") for item in line.split()[1:])}
    raise CheckError("%s reports no parameters (+params)" % bench)


def build_image(kernel, out_dir):
    source = placed_source(kernel) + "\n" + kernel.data()
    path = os.path.join(out_dir, kernel.name + ".s")
    with open(path, "w", encoding="utf-8") as handle:
        handle.write(source)
    try:
        assembler, text = hiias.assemble(source, path)
    except hiias.AsmError as exc:
        raise CheckError("assembler error: %s" % str(exc).splitlines()[0])
    image = os.path.join(out_dir, kernel.name + ".img")
    with open(image, "w", encoding="utf-8") as handle:
        handle.write(text)
    with open(os.path.join(out_dir, kernel.name + ".lst"), "w", encoding="utf-8") as handle:
        handle.write(assembler.listing())
    return image, assembler


def image_contents(image):
    program, data = {}, {}
    with open(image, encoding="utf-8") as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            target, width = (program, 8) if fields[0][0] == "@" else (data, 16)
            address = int(fields[0][1:], 16)
            for offset, value in enumerate(fields[1:]):
                target[address + offset] = int(value, 16) & ((1 << width) - 1)
    return program, data


def packet_macs(program):
    """MACs of each packet, keyed by packet address, found by walking the code from 0."""
    macs = {}
    pc = 0
    end = max(program) + 1
    while pc < end:
        start = pc
        count = 0
        while True:
            opcode = program.get(pc, 0) & 0x7F
            count += MAC_COUNT.get(opcode, 0)
            pc += hiias.opcode_length(opcode)
            if not program.get(pc, 0) & 0x80 or pc >= end:
                break
        macs[start] = count
    return macs


# RUNS

def run(command, log):
    with open(log, "w", encoding="utf-8") as handle:
        handle.write(" ".join(command) + "\n")
        try:
            done = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                  text=True, timeout=RUN_TIMEOUT, check=False)
        except subprocess.TimeoutExpired:
            raise CheckError("time-out after %d s, log %s" % (RUN_TIMEOUT, log))
        except OSError as exc:
            raise CheckError("cannot run %s: %s" % (command[0], exc.strerror))
        handle.write(done.stdout)
    return done.returncode, done.stdout.splitlines()


def run_model(bench, kernel, image, out_dir):
    """Runs the image on the reference model alone; returns the final DTCM and the packet trace."""
    log = os.path.join(out_dir, kernel.name + ".model.log")
    code, lines = run([bench, "+prog=" + image, "+trace"], log)
    if code != 0 or "1 passed, 0 failed" not in lines:
        raise CheckError("model run did not halt (exit code %d), log %s" % (code, log))
    _, memory = image_contents(image)
    trace = []
    for line in lines:
        if not line.startswith("pc="):
            continue
        fields = dict(field.split("=", 1) for field in line.split() if "=" in field and field[0] != "[")
        if fields.get("fault", "0") != "0" or fields.get("entry", "0") != "0":
            raise CheckError("model packet faulted or entered an exception: %s" % line)
        trace.append(int(fields["pc"], 16))
        for address, value in WRITE.findall(line):
            memory[int(address, 16)] = int(value, 16)
    return memory, trace


def run_dut(bench, kernel, image, out_dir, plusargs, results, coverage=None):
    """Runs the image on the design in lockstep with the model and returns the output words
    from the +dtcm_dump file. The output words seen in the retirement trace must match too.
    The cycle count and the (cycle, pc) of every retired packet go to results."""
    if not os.path.isfile(bench):
        raise CheckError("no testbench binary (%s)" % bench)
    log = os.path.join(out_dir, kernel.name + ".dut.log")
    dump = os.path.join(out_dir, kernel.name + ".dump")
    if os.path.exists(dump):
        os.remove(dump)
    command = [bench, "+prog=" + image, "+trace",
               "+dtcm_dump=%s,%x,%d" % (dump, kernel.out, kernel.out_words)] + plusargs
    if coverage:
        command.append("+verilator+coverage+file+%s" % os.path.join(coverage, "kernel-%s.dat" %
                                                                     kernel.name))
    code, lines = run(command, log)
    if code != 0 or "1 passed, 0 failed" not in lines:
        reason = next((line for line in lines
                       if line.startswith(("MISMATCH", "FAIL")) or "%Error" in line),
                      "exit code %d, no verdict" % code)
        raise CheckError("testbench: %s (log %s)" % (reason, log))

    _, memory = image_contents(image)
    retired = []
    cycles = None
    for line in lines:
        match = RETIRED.match(line)
        if match:
            retired.append((int(match.group(1)), int(match.group(2), 16)))
            for address, value in WRITE.findall(line):
                memory[int(address, 16)] = int(value, 16)
        match = PASS_LINE.match(line)
        if match:
            cycles = int(match.group(2))
    if not retired:
        raise CheckError("no retired packets in the +trace output (log %s)" % log)
    if cycles is None:
        raise CheckError("no cycle count in the testbench's PASS line (log %s)" % log)
    results[kernel.name + "_cycles"] = cycles
    results[kernel.name + "_retired"] = retired
    try:
        compare(kernel, [memory.get(kernel.out + i, 0) for i in range(kernel.out_words)],
                kernel.expected())
    except CheckError as exc:
        raise CheckError("retirement trace: %s" % exc)

    if not os.path.exists(dump):
        raise CheckError("trace writes bit-exact, but the testbench wrote no +dtcm_dump file")
    values = []
    with open(dump, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if not re.fullmatch(r"[0-9a-fA-F]{1,4}", text):
                raise CheckError("%s:%d: unparsed dump line" % (dump, number))
            values.append(int(text, 16))
    if len(values) != kernel.out_words:
        raise CheckError("dump has %d words, %d expected" % (len(values), kernel.out_words))
    return values


# CHECKS

def compare(kernel, seen, expected):
    bad = [i for i, (s, e) in enumerate(zip(seen, expected)) if s != e]
    if bad:
        first = bad[0]
        raise CheckError("%d of %d words differ, first at %04x: expected %04x seen %04x" % (
            len(bad), len(expected), kernel.out + first, expected[first], seen[first]))


def loop_window(retired, macs, start_pc, end_pc):
    """MACs and cycles from the retirement of the rptb packet to the last pass end."""
    starts = [i for i, (_, pc) in enumerate(retired) if pc == start_pc]
    ends = [i for i, (_, pc) in enumerate(retired) if pc == end_pc]
    if not starts or not ends or ends[-1] <= starts[0]:
        raise CheckError("loop start %06x or end %06x not retired" % (start_pc, end_pc))
    first, last = starts[0], ends[-1]
    count = sum(macs.get(pc, 0) for _, pc in retired[first + 1:last + 1])
    return count, retired[last][0] - retired[first][0]


def check_kernel(kernel_class, args, results):
    kernel = kernel_class(args.seed)
    kernel.place(args.dtcm_words)
    image, assembler = build_image(kernel, args.out)
    expected = kernel.expected()
    good, note = kernel.float_check(expected)
    if not good:
        raise CheckError("NumPy model disagrees with the float reference: %s" % note)

    memory, trace = run_model(args.iss, kernel, image, args.out)
    seen = [memory.get(kernel.out + i, 0) for i in range(kernel.out_words)]
    compare(kernel, seen, expected)
    detail = "model bit-exact (%d words, %d packets), %s" % (kernel.out_words, len(trace), note)

    if kernel.name == "fir64":
        program, _ = image_contents(image)
        macs = packet_macs(program)
        start, end = assembler.symbols["sample_loop"], assembler.symbols["pass_end"]
        count, packets = loop_window([(n, pc) for n, pc in enumerate(trace)], macs, start, end)
        if count != kernel.dual_macs * 2:
            raise CheckError("model loop ran %d MACs, %d expected" % (count, kernel.dual_macs * 2))
        results["fir_loop"] = (macs, start, end, count, packets)

    if args.model_only:
        return detail
    try:
        values = run_dut(args.tb, kernel, image, args.out, args.plusargs, results, args.coverage)
        compare(kernel, values, expected)
    except CheckError as exc:
        raise CheckError("%s; design: %s" % (detail, exc))
    return detail + "; design bit-exact (dump and trace) in %s cycles" % results[kernel.name + "_cycles"]


def check_fir_rate(results):
    macs, start, end, count, packets = results["fir_loop"]
    retired = results.get("fir64_retired")
    if retired is not None:
        count, cycles = loop_window(retired, macs, start, end)
        rate = count / cycles
        detail = "%.3f MACs per cycle over the sample loop (%d MACs in %d cycles)" % (rate, count, cycles)
    elif results.get("fir64_cycles"):
        cycles = results["fir64_cycles"]
        rate = count / cycles
        detail = ("%.3f MACs per cycle over the whole program (%d MACs in %d cycles), a lower bound; "
                  "no retired packets for the loop alone" % (rate, count, cycles))
    else:
        raise CheckError("no cycle count from the testbench")
    if rate < TARGET_MACS_PER_CYCLE:
        raise CheckError("%s, target %.1f" % (detail, TARGET_MACS_PER_CYCLE))
    return detail


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--tb", default="build/tb/obj/Vtb_top", help="top-level testbench binary")
    parser.add_argument("--iss", default="build/iss/obj/Vtest_iss", help="model-only bench binary")
    parser.add_argument("--out", default="build/kern", help="folder for images, logs and dumps")
    parser.add_argument("--seed", type=int, default=models.SEED, help="seed of the input data")
    parser.add_argument("--model-only", action="store_true",
                        help="check the kernels on the reference model alone, without the design")
    parser.add_argument("--kernel", action="append", help="run only this kernel (repeatable)")
    parser.add_argument("--coverage", help="folder for the coverage file of each design run")
    args, args.plusargs = parser.parse_known_args(argv)
    bad = [arg for arg in args.plusargs if not arg.startswith("+")]
    if bad:
        parser.error("unknown arguments %s" % " ".join(bad))
    os.makedirs(args.out, exist_ok=True)
    args.dtcm_words = 32768
    if not args.model_only and os.path.isfile(args.tb):
        try:
            sizes = bench_sizes(args.tb)
        except CheckError as exc:
            print("%s\n0 passed, 1 failed" % exc)
            return 1
        args.dtcm_words = sizes["DTCM_KB"] * 512
        print("testbench " + " ".join("%s=%d" % item for item in sizes.items()))

    kernels = [k for k in models.KERNELS if not args.kernel or k.name in args.kernel]
    passed = failed = 0
    results = {}
    for kernel_class in kernels:
        try:
            detail = check_kernel(kernel_class, args, results)
            verdict = "PASS"
        except (CheckError, ValueError) as exc:
            detail = str(exc)
            verdict = "FAIL"
        print("%-10s %-5s %s" % (kernel_class.name, verdict, detail), flush=True)
        passed += verdict == "PASS"
        failed += verdict == "FAIL"

    if "fir_loop" in results:
        macs, start, end, count, packets = results["fir_loop"]
        print("fir64 loop in the model: %d MACs in %d packets, %.3f MACs per packet" % (
            count, packets, count / packets))
        if not args.model_only:
            try:
                detail = check_fir_rate(results)
                verdict = "PASS"
            except CheckError as exc:
                detail = str(exc)
                verdict = "FAIL"
            print("%-10s %-5s %s" % ("fir64-rate", verdict, detail))
            passed += verdict == "PASS"
            failed += verdict == "FAIL"
    elif not args.model_only and any(k.name == "fir64" for k in kernels):
        print("%-10s %-5s %s" % ("fir64-rate", "FAIL", "not measured, the FIR run failed"))
        failed += 1

    print("%d passed, %d failed" % (passed, failed))
    return 0 if failed == 0 and passed > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
