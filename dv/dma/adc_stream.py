#!/usr/bin/env python3
"""Streams ADC echo blocks through the slave port into the DTCM ring, runs the correlation
firmware on each block and compares every block's output bit-exact with the NumPy integer model
of dv/kernels/models.py."""

import argparse
import os
import re
import subprocess
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "asm"))
sys.path.insert(0, os.path.join(HERE, "..", "kernels"))

import hiias  # noqa: E402
import models  # noqa: E402

FIRMWARE = os.path.join(HERE, "..", "tests", "cases", "adc", "adc_corr.s")
RUN_TIMEOUT = 1800
CYCLES_PER_BLOCK = 3000
LAYOUT = ["BLOCK", "SLOTS", "RING", "TMPL", "FLAGS", "ACKS", "OUT", "OUT_WORDS", "COUNT"]


class CheckError(Exception):
    pass


def build(out_dir, blocks):
    """Assembles the firmware with the template and the block count; returns the image path,
    the layout symbols and the correlation model."""
    corr = models.Corr()
    with open(FIRMWARE, encoding="utf-8") as handle:
        source = handle.read()
    source += "\n" + models.data_text([("TMPL", models.words(corr.t)), ("COUNT", [blocks])])
    path = os.path.join(out_dir, "adc_corr.s")
    with open(path, "w", encoding="utf-8") as handle:
        handle.write(source)
    try:
        assembler, text = hiias.assemble(source, path)
        layout = {name: assembler.lookup(name, True) for name in LAYOUT}
    except hiias.AsmError as exc:
        raise CheckError("assembler error: %s" % str(exc).splitlines()[0])
    image = os.path.join(out_dir, "adc_corr.img")
    with open(image, "w", encoding="utf-8") as handle:
        handle.write(text)
    with open(os.path.join(out_dir, "adc_corr.lst"), "w", encoding="utf-8") as handle:
        handle.write(assembler.listing())
    if layout["BLOCK"] != corr.echo_len or layout["OUT_WORDS"] != corr.out_words:
        raise CheckError("firmware block of %d samples and %d output words, the model has %d and %d"
                         % (layout["BLOCK"], layout["OUT_WORDS"], corr.echo_len, corr.out_words))
    return image, layout, corr


def read_log(path):
    """Samples and output words per block from the ADC model's log."""
    samples, outputs, delays = {}, {}, {}
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "block":
                delays[int(fields[1])] = int(fields[5])
            elif fields[0] in ("samples", "output"):
                values = [int(word, 16) for word in fields[2:]]
                (samples if fields[0] == "samples" else outputs)[int(fields[1])] = values
            else:
                raise CheckError("%s:%d: unparsed line" % (path, number))
    return samples, outputs, delays


def run_seed(args, seed, image, layout, corr):
    out = os.path.join(args.out, "seed%d" % seed)
    os.makedirs(out, exist_ok=True)
    pulse = os.path.join(out, "pulse.hex")
    with open(pulse, "w", encoding="utf-8") as handle:
        handle.write("".join("%04x\n" % word for word in models.words(corr.t)))
    adc_log = os.path.join(out, "adc.log")
    bench_log = os.path.join(out, "bench.log")
    if os.path.exists(adc_log):
        os.remove(adc_log)
    if not os.path.isfile(args.tb):
        raise CheckError("no testbench binary (%s)" % args.tb)
    command = [args.tb, "+prog=" + image, "+dma=adc", "+seed=%d" % seed,
               "+max_cycles=%d" % (CYCLES_PER_BLOCK * args.blocks + 20000),
               "+adc_blocks=%d" % args.blocks, "+adc_block=%d" % layout["BLOCK"],
               "+adc_slots=%d" % layout["SLOTS"], "+adc_ring=%x" % layout["RING"],
               "+adc_flags=%x" % layout["FLAGS"], "+adc_acks=%x" % layout["ACKS"],
               "+adc_out=%x" % layout["OUT"], "+adc_out_words=%d" % layout["OUT_WORDS"],
               "+adc_pulse=" + pulse, "+adc_log=" + adc_log] + args.plusargs
    with open(bench_log, "w", encoding="utf-8") as handle:
        handle.write(" ".join(command) + "\n")
        try:
            done = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                                  timeout=RUN_TIMEOUT, check=False)
        except subprocess.TimeoutExpired:
            raise CheckError("time-out after %d s, log %s" % (RUN_TIMEOUT, bench_log))
        handle.write(done.stdout)
    lines = done.stdout.splitlines()
    if done.returncode != 0 or "1 passed, 0 failed" not in lines:
        reason = next((line for line in lines
                       if line.startswith(("MISMATCH", "FAIL")) or "%Error" in line),
                      "exit code %d, no verdict" % done.returncode)
        raise CheckError("testbench: %s (log %s)" % (reason, bench_log))
    if not os.path.exists(adc_log):
        raise CheckError("the ADC model wrote no log (%s)" % adc_log)

    samples, outputs, delays = read_log(adc_log)
    peaks = eligible = 0
    for block in range(args.blocks):
        if block not in samples or block not in outputs:
            raise CheckError("block %d missing from %s" % (block, adc_log))
        corr.e = models.signed16(samples[block])
        expected = corr.expected()
        seen = outputs[block]
        bad = [i for i, (s, e) in enumerate(zip(seen, expected)) if s != e]
        if len(seen) != len(expected) or bad:
            first = bad[0] if bad else min(len(seen), len(expected))
            raise CheckError("block %d: %d of %d output words differ, first word %d: expected %s seen %s"
                             % (block, len(bad), len(expected), first,
                                "%04x" % expected[first] if first < len(expected) else "none",
                                "%04x" % seen[first] if first < len(seen) else "none"))
        if delays[block] < corr.lags:
            eligible += 1
            peaks += int(np.argmax(np.abs(corr.sums()))) == delays[block]
    return ("%d blocks bit-exact; the peak is at the echo delay in %d of the %d blocks whose delay is a lag"
            % (args.blocks, peaks, eligible))


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--tb", default="build/tb/obj/Vtb_top", help="top-level testbench binary")
    parser.add_argument("--out", default="build/adc", help="folder for images and logs")
    parser.add_argument("--seeds", type=int, default=1, help="run seeds 1 to N")
    parser.add_argument("--first-seed", type=int, default=1)
    parser.add_argument("--blocks", type=int, default=6, help="blocks per run")
    args, args.plusargs = parser.parse_known_args(argv)
    bad = [arg for arg in args.plusargs if not arg.startswith("+")]
    if bad:
        parser.error("unknown arguments %s" % " ".join(bad))
    os.makedirs(args.out, exist_ok=True)

    passed = failed = 0
    try:
        image, layout, corr = build(args.out, args.blocks)
    except CheckError as exc:
        print("adc-build  FAIL %s" % exc)
        print("0 passed, 1 failed")
        return 1
    for seed in range(args.first_seed, args.first_seed + args.seeds):
        try:
            detail = run_seed(args, seed, image, layout, corr)
            verdict = "PASS"
        except (CheckError, ValueError) as exc:
            detail = str(exc)
            verdict = "FAIL"
        print("adc-seed-%-3d %-5s %s" % (seed, verdict, detail), flush=True)
        passed += verdict == "PASS"
        failed += verdict == "FAIL"
    print("%d passed, %d failed" % (passed, failed))
    return 0 if failed == 0 and passed > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
