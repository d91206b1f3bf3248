#!/usr/bin/env python3

import os
import subprocess
import sys
import tempfile

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import hiias  # noqa: E402

RESULTS = {"passed": 0, "failed": 0}


def check(name, condition, detail=""):
    if condition:
        RESULTS["passed"] += 1
    else:
        RESULTS["failed"] += 1
        print("FAIL %s %s" % (name, detail))


def program_bytes(source):
    assembler, _ = hiias.assemble(source, "t.s")
    memory = {}
    for item in assembler.items:
        if item.kind in ("inst", "raw"):
            for offset, byte in enumerate(item.data):
                memory[item.address + offset] = byte
    return " ".join("%02x" % memory[address] for address in sorted(memory))


def expect(source, hex_bytes):
    try:
        got = program_bytes(source)
    except hiias.AsmError as exc:
        check(source, False, "raised %s" % exc)
        return
    check(source, got == hex_bytes, "got '%s' expected '%s'" % (got, hex_bytes))


def expect_error(source, fragment="", line=None):
    try:
        hiias.assemble(source, "t.s")
    except hiias.AsmError as exc:
        message = str(exc)
        ok = fragment.lower() in message.lower()
        if line is not None:
            ok = ok and ("t.s:%d:" % line) in message
        check(source, ok, "message '%s' lacks '%s' line %s" % (message, fragment, line))
        return
    check(source, False, "no error raised")


# ONE BYTE

for text, code in [("nop", "00"), ("ret", "01"), ("reti", "02"), ("idle", "03"),
                   ("trap", "04"), ("isync", "05"), ("ei", "06"), ("di", "07")]:
    expect(text, code)

# TWO BYTES

expect("add a1, a2", "08 06")
expect("cmple a3, a0", "08 fc")
expect("neg a0, a3", "08 73")
expect("sat a2, a2", "08 ba")
expect("mov a0, a1", "08 c1")
expect("cmpeq a1, a1", "08 d5")
expect("add2 a1, a0", "09 10")
expect("subadd a3, a2", "09 f8")
expect("cmpsel a2, a3, t0", "0a b0")
expect("cmpsel a0, a1, t3, trn1", "0a 1e")
expect("sfta a0, t1, a1", "0b 05")
expect("rol a3, t2, a3", "0b be")
expect("sftl a1, t3, a2", "0b 5b")
expect("exp a2, t1", "0c 42")
expect("norm a1, a2, t3", "0c b6")
expect("push a0", "0d 00")
expect("push vbr", "0d 29")
expect("pop brc0", "0e 1a")
expect("pop bsac", "0e 38")
expect("rpt 63", "0f 3f")
expect("rpt #255", "0f ff")

# FIELD CLASSES, EVERY VALUE

ALU_NAMES = ["add", "sub", "and", "or", "xor", "min", "max", "neg", "abs", "not", "rnd", "sat",
             "mov", "cmpeq", "cmplt", "cmple"]
for fn, name in enumerate(ALU_NAMES):
    expect("%s a1, a2" % name, "08 %02x" % (fn * 16 + 6))
    expect("%s *r0, a3" % name, "15 %02x 00" % (fn * 16 + 12))
    expect("%sh #2, a0" % name, "31 %02x 02 00" % (fn * 16 + 2))
AU_NAMES = ["add", "sub", "and", "or", "xor", "mov", "sfta", "sftl", "neg"]
for fn, name in enumerate(AU_NAMES):
    expect("%s t0, r1" % name, "1e %02x 80" % (fn * 16 + 1))
    expect("a%s #3, sp" % name, "33 %02x 03 00" % (fn * 16 + 13))
for index, name in enumerate(["r0", "r1", "r2", "r3", "r4", "r5", "r6", "r7",
                              "t0", "t1", "t2", "t3", "c", "sp"]):
    expect("mov %s, r7" % name, "1e 57 %02x" % (index * 16))
    expect("add #1, %s" % name, "32 %02x 01 00" % index)
INDEX = {
    "a0": 0x00, "a1": 0x01, "a2": 0x02, "a3": 0x03, "t0": 0x04, "t1": 0x05, "t2": 0x06,
    "t3": 0x07, "r0": 0x08, "r1": 0x09, "r2": 0x0a, "r3": 0x0b, "r4": 0x0c, "r5": 0x0d,
    "r6": 0x0e, "r7": 0x0f, "c": 0x10, "sp": 0x11, "ssp": 0x12, "trn0": 0x13, "trn1": 0x14,
    "st0": 0x15, "st1": 0x16, "st2": 0x17, "reta": 0x18, "cfct": 0x19, "brc0": 0x1a,
    "brc1": 0x1b, "rsa0": 0x1c, "rea0": 0x1d, "rsa1": 0x1e, "rea1": 0x1f, "bk0": 0x20,
    "bk1": 0x21, "bk2": 0x22, "bk3": 0x23, "bk4": 0x24, "bk5": 0x25, "bk6": 0x26, "bk7": 0x27,
    "bkc": 0x28, "vbr": 0x29, "rptc": 0x2a, "bsa0": 0x30, "bsa1": 0x31, "bsa2": 0x32,
    "bsa3": 0x33, "bsa4": 0x34, "bsa5": 0x35, "bsa6": 0x36, "bsa7": 0x37, "bsac": 0x38,
}
for name, index in INDEX.items():
    expect("push %s" % name, "0d %02x" % index)
    if name != "rptc":
        expect("ld #0, %s" % name, "30 %02x 00 00" % index)
for kind, name in enumerate(["mpy", "mac", "mas"]):
    for rnd in (0, 1):
        mnemonic = name + ("r" if rnd else "")
        expect("%s *r1, t2, a3" % mnemonic, "17 %02x 02" % (kind * 64 + rnd * 32 + 2 * 8 + 3 * 2))
        expect("%s t3, t1, a1" % mnemonic, "18 %02x 40" % (kind * 64 + rnd * 32 + 3 * 8 + 1 * 2))
        expect("%s *r7, *c+t0, a2" % mnemonic, "19 %02x 1c" % (kind * 64 + rnd * 32 + 2 * 8 + 3))
        expect("%s2%s a3, a0, *r1, *r2, *c" % (name, "r" if rnd else ""),
               "%02x %02x 04 08" % ({"mac": 0x36, "mas": 0x37, "mpy": 0x38}[name], rnd * 128 + 3 * 32))
for mode, text in enumerate(["*r5", "*r5+", "*r5-", "*r5+t0", "*r5-t0", "*r5+t1", "*r5-t1"]):
    expect("mov %s, *r0" % text, "1d %02x 00" % (mode * 32 + 5 * 4))
    expect("mov *r0, %s%%" % text, "1d 00 %02x" % (mode * 32 + 5 * 4 + 2))

# THREE BYTES: SMEM MODES 0 TO 7

expect("ld *r3, t0", "10 04 06")
expect("ld *r0+, t2", "10 06 10")
expect("ld *r0-%, t2", "10 06 21")
expect("ld *r4+t0, r0", "10 08 38")
expect("ld *r6-t0, r0", "10 08 4c")
expect("ld *r7+t1%, t1", "10 05 5f")
expect("ld *r5-t1%, st2", "10 17 6b")
expect("ld *r2+t0b, a1", "10 01 74")
expect("ldh *r1+, a2", "10 82 12")
expect("st t1, *r4+%", "11 05 19")
expect("sth a2, *r0, #-3, rnd", "12 bd 00")
expect("sth a1, *r1+", "12 40 12")
expect("ldl *r2+, a0", "13 00 14")
expect("stl a3, *r6-", "14 03 2c")
expect("add *r1, a0", "15 00 02")
expect("subh *r2+, a1", "15 16 14")
expect("max *r3-, a3", "15 6c 26")
expect("addsub *r4+, a2", "16 a0 18")
expect("macr *r2+, t1, a3", "17 6e 14")
expect("mpy *r0, t0, a0", "17 00 00")
expect("mas t1, t2, a1", "18 8a 80")
expect("mpyr t3, t3, a2", "18 3c c0")
expect("mac *r2+%, *c+t0%, a1", "19 4f 2a")
expect("mas *r1-t1, *c-, a0", "19 82 c4")
expect("mpy *r3, *c, a2", "19 10 0c")
expect("bset #15, *r1, tc2", "1a 6f 02")
expect("btst #3, *r0+, tc1", "1a 03 10")
expect("bclr #7, *r2, tc2", "1a a7 04")
expect("bnot #0, *r7, tc1", "1a c0 0e")
expect("sfta a1, #-1, a2", "1b 18 fc")
expect("rol a0, #16, a0", "1b 80 40")
expect("sftl a2, #31, a3", "1b 6c 7c")
expect("mov st1, t2", "1c 16 06")
expect("mov.reg a0, a1", "1c 00 01")
expect("mov r7, bsa7", "1c 0f 37")
expect("mov a2, reta", "1c 02 18")
expect("mov *r2+, *r3+%", "1d 28 2e")
expect("add t0, r1", "1e 01 80")
expect("sub r2, t3", "1e 1b 20")
expect("neg sp, sp", "1e 8d d0")
expect("sftl t0, c", "1e 7c 80")
expect("sfta t1, t1", "1e 69 90")
expect("mov t0, r1", "1e 51 80")
expect("aadd t0, r2", "1f 02 80")
expect("amov r4, c", "1f 5c 40")
expect("aneg r5, r5", "1f 85 50")
expect("here: b here", "20 00 00")
expect("b next\nnop\nnext: nop", "20 04 00 00 00")
expect("top: nop\nnop\ncall top", "00 00 21 fe ff")
expect("rptb 3, last\nnop\nlast: nop", "22 03 01 00 00")
expect("btst #39, a1, tc2", "23 60 9c")
expect("btst #0, a0, tc1", "23 00 00")
expect("lda r0, #0x1234", "28 34 12")
expect("lda r7, #-1", "2f ff ff")

# FOUR BYTES

expect("ld #0x1234, bk3", "30 23 34 12")
expect("ld #-2, a1", "30 01 fe ff")
expect("ld #0x8000, vbr", "30 29 00 80")
expect("and #0xff00, a2", "31 28 00 ff")
expect("addh #1, a0", "31 02 01 00")
expect("mov #5, a3", "31 cc 05 00")
expect("add #5, t0", "32 08 05 00")
expect("mov #0x100, sp", "32 5d 00 01")
expect("aadd #-1, r3", "33 03 ff ff")
expect("asub #2, c", "33 1c 02 00")
expect("x: bcc.lt t2, x", "34 32 00 00")
expect("x: bcc.ov a3, x", "34 1e 00 00")
expect("x: bcc.ge r7, x", "34 7d 00 00")
expect("x: bcc.z a2, x", "34 10 00 00")
expect("x: bcc.eq a2, x", "34 10 00 00")
expect("x: bcc.ne t0, x", "34 21 00 00")
expect("x: bcc.le r0, x", "34 43 00 00")
expect("x: bcc.nov a1, x", "34 0f 00 00")
expect("x: bcc tc1, x", "34 80 00 00")
expect("x: bcc ntc1, x", "34 81 00 00")
expect("x: bcc tc2, x", "34 82 00 00")
expect("x: bcc ntc2, x", "34 83 00 00")
expect("x: bcc c, x", "34 84 00 00")
expect("x: bcc nc, x", "34 85 00 00")
expect("x: bcc always, x", "34 86 00 00")
expect("ccall.gt r0, f\nf: nop", "35 44 04 00 00")
expect("mac2 a0, a1, *r2+%, *r3+%, *c+", "36 09 2a 2e")
expect("mac2r a2, a3, *r4-t0, *r5+t1%, *c", "36 d8 90 b6")
expect("mas2 a1, a0, *r0, *r1, *c-", "37 22 00 04")
expect("mpy2 a3, a1, *r6+, *r7-, *c+%", "38 6d 38 5c")
expect("b.l 0x123456", "3a 56 34 12")
expect("call.l 0x100000", "3b 00 00 10")
expect("st #0xbeef, *r3+", "3c 16 ef be")

# FIVE AND SIX BYTES: SMEM MODES 8 TO 12

expect("ld *r1(#5), t0", "40 04 82 05 00")
expect("ld *sp(2), r2", "40 0a c0 02 00")
expect("ld *+r1(#-2), t1", "40 05 92 fe ff")
expect("ld *r1+(#3), t2", "40 06 a2 03 00")
expect("ld *r1+(#3)%, t2", "40 06 a3 03 00")
expect("ld *(#0x1234), t3", "40 07 b0 34 12")
expect("st t2, *(#0x8004)", "41 06 b0 04 80")
expect("sth a0, *sp(#1), #2", "42 02 c0 01 00")
expect("ldl *r2+(#4), a1", "43 01 a4 04 00")
expect("stl a2, *+r3(#-2)", "44 02 96 fe ff")
expect("xor *(#0x20), a1", "45 44 b0 20 00")
expect("sub2 *sp(#6), a3", "46 70 c0 06 00")
expect("mas *r4(#1), t3, a0", "47 98 88 01 00")
expect("bclr #9, *(#0x7fff), tc1", "48 89 b0 ff 7f")
expect("rptb.l 1000, last\nnop\nlast: nop", "49 e8 03 01 00 00 00")
expect("ldl #0x12345678, a0", "50 00 78 56 34 12")
expect("st #7, *r1(#3)", "51 82 03 00 07 00")

# PACKETS, EXPRESSIONS AND RAW BYTES

expect("add a0, a1 || ld *r1, t0", "08 01 90 04 02")
expect("rptb 255, end || lda r4, #buf\nend: nop\n.equ buf, 0x400", "22 ff 00 ac 00 04 00")
expect("mac2 a0, a1, *r2+%, *r3+%, *c+ || add a2, a3", "36 09 2a 2e 88 0b")
expect("sfta a0, t0, a1 || add t0, r1", "0b 04 9e 01 80")
expect(".equ N, 4\nld #N*2+1, t0", "30 04 09 00")
expect(".org 0x10\nnop", "00")
expect("nop\n.align 4\nnop", "00 00 00 00 00")
expect(".byte 0x58, 0x7f", "58 7f")
expect("b x !! nop\nx: nop", "20 04 00 80 00")
expect("push a0 !! nop", "0d 00 80")
expect(".pbit\nnop", "80")
expect(".pbit\n.byte 0x08, 0x01", "88 01")
expect("nop || nop", "00 80")
expect("loop: nop\nbcc.nz a0, loop  ; comment", "00 34 01 ff ff")
expect("pass: nop\nb pass", "00 20 ff ff")
expect("\tadd\ta1,\ta2\r\n.data\t0x10\n.word\t5", "08 06")
expect("b in\nin: nop", "20 03 00 00")
expect(".equ END, last + 1\nld #END, t0\nlast: nop", "30 04 05 00 00")
expect("ld #0x1f + 1, t0", "30 04 20 00")

# DATA AND IMAGE FORMAT

assembler, image = hiias.assemble(".data 0x100\nbuf: .word 1, -1, 0x8000\n.fill 2, 7\n.org 0\nld #buf, r1", "t.s")
check("image data", "D0100 0001 ffff 8000 0007 0007" in image, image)
check("image program", "@000000 30 09 00 01" in image, image)
check("data label", assembler.symbols["buf"] == 0x100)
_, image = hiias.assemble(".org 0x20\n" + "nop\n" * 18, "t.s")
check("image runs", image.splitlines()[0].startswith("@000020 00") and image.splitlines()[1].startswith("@000030 00 00"), image)

# ERRORS

expect_error("foo a0", "unknown mnemonic", 1)
expect_error("alu_family a0, a1", "unknown mnemonic")
expect_error("mac_family t0, t1, a0", "unknown mnemonic")
expect_error("nop\nmac2 a0, a0, *r2+, *r3+, *c+", "must differ", 2)
expect_error("ld *r1, rptc", "read only")
expect_error("mov *r1+t0b, *r2", "modes 0 to 6")
expect_error("x: bcc.ov t0, x", "accumulators only")
expect_error("x: bcc.foo a0, x", "unknown")
expect_error("b nowhere", "undefined symbol")
expect_error(".data 0\n.word 0x10000", "16 bits")
expect_error("rpt 256", "out of range")
expect_error("ld #0x10000, t0", "out of range")
expect_error("sfta a0, #32, a1", "out of range")
expect_error("btst #16, *r1, tc1", "out of range")
expect_error("rptb 1, back\nback: nop\nrptb 1, back", "out of range")
expect_error("add2 a0, t1", "accumulator")
expect_error("amov r1, t0", "r0-r7, c and sp")
expect_error("ld *r9, t0", "bad memory operand")
expect_error("nop\nnop\nnop ||", "missing instruction", 3)
expect_error("x: nop\nx: nop", "defined twice", 2)
expect_error(".data 0x10\nnop", "inside a .data")
expect_error(".bogus 1", "unknown directive")
expect_error("mac2 a0, a1, *r2+, *r2-, *c", "stepped twice")

# ILLEGAL PAIRS WRITTEN WITH ||

expect_error("ld #1, t0 || ld #2, t1", "lengths add up")
expect_error("push a0 || nop", "not pairable")
expect_error("nop || b x\nx: nop", "cannot be the second")
expect_error("nop || rpt 3", "cannot be the second")
expect_error("add a0, a1 || sub a2, a3", "ALU")
expect_error("sfta a0, t0, a1 || exp a2, t1", "SHIFT")
expect_error("add t0, r1 || bset #1, *r2, tc2", "AU")
expect_error("lda r1, #1 || amov r3, r2", "AD")
expect_error("mac *r1, *c+, a0 || mac *r2, *c, a1", "coefficient")
expect_error("ld *r1, t0 || ld *r2, t0", "both write t0")
expect_error("ld *r1+, t0 || ld *r1-, t1", "both write r1")
expect_error("cmpeq a0, a1 || btst #1, *r2, tc1", "both write TC1")
expect_error("ld #0, st0 || cmpeq a0, a1", "both write")

# INCLUDE FILES

with tempfile.TemporaryDirectory() as folder:
    with open(os.path.join(folder, "part.inc"), "w", encoding="utf-8") as handle:
        handle.write("nop\nhalt: b halt\n")
    top = os.path.join(folder, "top.s")
    assembler, _ = hiias.assemble('idle\n.include "part.inc"\nret\n', top)
    words = [item.data for item in assembler.items if item.kind == "inst"]
    check(".include in place", words == [[0x03], [0x00], [0x20, 0x00, 0x00], [0x01]], str(words))
    check(".include symbol", assembler.symbols.get("halt") == 2)
    try:
        hiias.assemble('.include "missing.inc"\n', top)
        check(".include of a missing file", False, "no error")
    except hiias.AsmError as exc:
        check(".include of a missing file", "top.s:1" in str(exc), str(exc))

# EVERY DIRECTED PROGRAM ASSEMBLES AND ENDS IN "halt: b halt"

CASES = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases", "top")
for name in sorted(os.listdir(CASES)):
    if not name.endswith(".s"):
        continue
    with open(os.path.join(CASES, name), encoding="utf-8") as handle:
        text = handle.read()
    try:
        assembler, _ = hiias.assemble(text, os.path.join(CASES, name))
        halt = assembler.symbols.get("halt")
        halt_item = [item for item in assembler.items if item.kind == "inst" and item.address == halt]
        ok = bool(halt_item) and halt_item[0].data == [0x20, 0x00, 0x00]
        check("case " + name, ok, "no 'halt: b halt'")
    except hiias.AsmError as exc:
        check("case " + name, False, str(exc))

# COMMAND LINE

with tempfile.TemporaryDirectory() as folder:
    source = os.path.join(folder, "bad.s")
    with open(source, "w", encoding="utf-8") as handle:
        handle.write("nop\nfoo\n")
    run = subprocess.run([sys.executable, hiias.__file__, source, "-o", os.path.join(folder, "bad.img")],
                         capture_output=True, text=True, check=False)
    check("cli error exit", run.returncode != 0 and "bad.s:2:" in run.stderr, run.stderr)
    source = os.path.join(folder, "good.s")
    with open(source, "w", encoding="utf-8") as handle:
        handle.write("idle\nhalt: b halt\n")
    output = os.path.join(folder, "good.img")
    listing = os.path.join(folder, "good.lst")
    run = subprocess.run([sys.executable, hiias.__file__, source, "-o", output, "-l", listing],
                         capture_output=True, text=True, check=False)
    check("cli good exit", run.returncode == 0, run.stderr)
    with open(output, encoding="utf-8") as handle:
        check("cli image", handle.read() == "@000000 03 20 00 00\n")
    check("cli listing", os.path.exists(listing))

print("%d passed, %d failed" % (RESULTS["passed"], RESULTS["failed"]))
sys.exit(1 if RESULTS["failed"] else 0)
