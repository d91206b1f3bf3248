#!/usr/bin/env python3

import argparse
import ast
import os
import re
import sys
from dataclasses import dataclass, field

# REGISTERS

REGISTERS = {
    "a0": 0x00, "a1": 0x01, "a2": 0x02, "a3": 0x03,
    "t0": 0x04, "t1": 0x05, "t2": 0x06, "t3": 0x07,
    "r0": 0x08, "r1": 0x09, "r2": 0x0A, "r3": 0x0B,
    "r4": 0x0C, "r5": 0x0D, "r6": 0x0E, "r7": 0x0F,
    "c": 0x10, "sp": 0x11, "ssp": 0x12, "trn0": 0x13, "trn1": 0x14,
    "st0": 0x15, "st1": 0x16, "st2": 0x17, "reta": 0x18, "cfct": 0x19,
    "brc0": 0x1A, "brc1": 0x1B, "rsa0": 0x1C, "rea0": 0x1D,
    "rsa1": 0x1E, "rea1": 0x1F,
    "bk0": 0x20, "bk1": 0x21, "bk2": 0x22, "bk3": 0x23,
    "bk4": 0x24, "bk5": 0x25, "bk6": 0x26, "bk7": 0x27,
    "bkc": 0x28, "vbr": 0x29, "rptc": 0x2A,
    "bsa0": 0x30, "bsa1": 0x31, "bsa2": 0x32, "bsa3": 0x33,
    "bsa4": 0x34, "bsa5": 0x35, "bsa6": 0x36, "bsa7": 0x37,
    "bsac": 0x38,
}
REGISTER_NAMES = {index: name for name, index in REGISTERS.items()}
WIDE_REGISTERS = {"a0", "a1", "a2", "a3", "reta", "rsa0", "rsa1", "rea0", "rea1", "vbr"}

AU_REGISTERS = {
    "r0": 0, "r1": 1, "r2": 2, "r3": 3, "r4": 4, "r5": 5, "r6": 6, "r7": 7,
    "t0": 8, "t1": 9, "t2": 10, "t3": 11, "c": 12, "sp": 13,
}
AD_DESTINATIONS = {"r0", "r1", "r2", "r3", "r4", "r5", "r6", "r7", "c", "sp"}
ST0_FLAGS = {"TC1", "TC2", "C", "OV0", "OV1", "OV2", "OV3"}

# FIELD VALUES

ALU_FN = {
    "add": 0, "sub": 1, "and": 2, "or": 3, "xor": 4, "min": 5, "max": 6,
    "neg": 7, "abs": 8, "not": 9, "rnd": 10, "sat": 11, "mov": 12,
    "cmpeq": 13, "cmplt": 14, "cmple": 15,
}
ALU_OV = {"add", "sub", "neg", "abs", "rnd", "sat"}
ALU_COMPARE = {"cmpeq", "cmplt", "cmple"}
DUAL_FN = {"add2": 0, "sub2": 1, "addsub": 2, "subadd": 3}
MAC_KIND = {"mpy": 0, "mac": 1, "mas": 2}
SHIFT_KIND = {"sfta": 0, "sftl": 1, "rol": 2}
BIT_KIND = {"btst": 0, "bset": 1, "bclr": 2, "bnot": 3}
AU_FN = {
    "add": 0, "sub": 1, "and": 2, "or": 3, "xor": 4, "mov": 5,
    "sfta": 6, "sftl": 7, "neg": 8,
}
COND_TESTS = {
    "eq": 0, "z": 0, "ne": 1, "nz": 1, "lt": 2, "le": 3, "gt": 4, "ge": 5,
    "ov": 6, "nov": 7,
}
FLAG_TESTS = {"tc1": 0, "ntc1": 1, "tc2": 2, "ntc2": 3, "c": 4, "nc": 5, "always": 6}
DIRECT_MNEMONICS = {
    "nop", "ret", "reti", "idle", "trap", "isync", "ei", "di", "push", "pop", "rpt",
    "ld", "ldh", "st", "sth", "ldl", "stl", "add2", "sub2", "addsub", "subadd", "cmpsel",
    "exp", "norm", "btst", "bset", "bclr", "bnot", "b", "call", "bcc", "ccall", "rptb", "lda",
}
FLOW_MNEMONICS = {
    "b", "b.l", "bcc", "call", "call.l", "ccall", "ret", "reti", "idle",
    "trap", "isync", "ei", "di", "rptb.l",
}


def opcode_length(opcode):
    opcode &= 0x7F
    if opcode < 0x08:
        return 1
    if opcode < 0x10:
        return 2
    if opcode < 0x30:
        return 3
    if opcode < 0x40:
        return 4
    if opcode < 0x50:
        return 5
    if opcode < 0x58:
        return 6
    return 1


class AsmError(Exception):
    pass


# OPERANDS

@dataclass
class Mem:
    mode: int
    ptr: int = 0
    pct: int = 0
    k: object = None  # expression text for modes 8 to 12

    def pointer(self):
        if self.mode in (0, 8, 11, 12):
            return None
        return "r%d" % self.ptr


@dataclass
class Cmem:
    mode: int
    pct: int = 0

    def field(self):
        return (self.pct << 2) | self.mode


@dataclass
class Const:
    text: str


@dataclass
class Reg:
    name: str


@dataclass
class Name:
    text: str


EXPR = r"(#?[^()]*(?:\([^()]*\)[^()]*)*)"
MEM_PATTERNS = [
    (re.compile(r"^\*(r[0-7])\+t0b(%?)$"), 7),
    (re.compile(r"^\*(r[0-7])\+t0(%?)$"), 3),
    (re.compile(r"^\*(r[0-7])-t0(%?)$"), 4),
    (re.compile(r"^\*(r[0-7])\+t1(%?)$"), 5),
    (re.compile(r"^\*(r[0-7])-t1(%?)$"), 6),
    (re.compile(r"^\*(r[0-7])\+(%?)$"), 1),
    (re.compile(r"^\*(r[0-7])-(%?)$"), 2),
    (re.compile(r"^\*(r[0-7])(%?)$"), 0),
]
MEM_K_PATTERNS = [
    (re.compile(r"^\*\+(r[0-7])\(" + EXPR + r"\)(%?)$"), 9),
    (re.compile(r"^\*(r[0-7])\+\(" + EXPR + r"\)(%?)$"), 10),
    (re.compile(r"^\*(r[0-7])\(" + EXPR + r"\)(%?)$"), 8),
]
MEM_ABS = re.compile(r"^\*\(" + EXPR + r"\)$")
MEM_SP = re.compile(r"^\*sp\(" + EXPR + r"\)$")
CMEM_PATTERNS = [
    (re.compile(r"^\*c\+t0(%?)$"), 3),
    (re.compile(r"^\*c\+(%?)$"), 1),
    (re.compile(r"^\*c-(%?)$"), 2),
    (re.compile(r"^\*c(%?)$"), 0),
]


def strip_hash(text):
    text = text.strip()
    return text[1:].strip() if text.startswith("#") else text


def parse_operand(text):
    text = text.strip()
    low = text.lower()
    if not text:
        raise AsmError("empty operand")
    if text.startswith("*"):
        compact = re.sub(r"\s+", "", low)
        for pattern, mode in CMEM_PATTERNS:
            match = pattern.match(compact)
            if match:
                return Cmem(mode, 1 if match.group(1) else 0)
        for pattern, mode in MEM_PATTERNS:
            match = pattern.match(compact)
            if match:
                return Mem(mode, int(match.group(1)[1]), 1 if match.group(2) else 0)
        nospace = re.sub(r"\s+", "", text)
        for pattern, mode in MEM_K_PATTERNS:
            match = pattern.match(nospace)
            if match and match.group(1).lower().startswith("r"):
                return Mem(mode, int(match.group(1)[1]), 1 if match.group(3) else 0,
                           strip_hash(match.group(2)))
        match = MEM_SP.match(nospace) or MEM_SP.match(nospace.replace("*SP", "*sp"))
        if match:
            return Mem(12, 0, 0, strip_hash(match.group(1)))
        match = MEM_ABS.match(nospace)
        if match:
            return Mem(11, 0, 0, strip_hash(match.group(1)))
        raise AsmError("bad memory operand '%s'" % text)
    if text.startswith("#"):
        return Const(text[1:].strip())
    if low in REGISTERS:
        return Reg(low)
    return Name(text)


def split_operands(text):
    parts = []
    depth = 0
    current = ""
    for char in text:
        if char == "(":
            depth += 1
        elif char == ")":
            depth -= 1
        if char == "," and depth == 0:
            parts.append(current)
            current = ""
        else:
            current += char
    if current.strip() or parts:
        parts.append(current)
    return [part.strip() for part in parts]


# EXPRESSIONS

ALLOWED_BINOPS = {
    ast.Add: lambda a, b: a + b,
    ast.Sub: lambda a, b: a - b,
    ast.Mult: lambda a, b: a * b,
    ast.FloorDiv: lambda a, b: a // b,
    ast.Div: lambda a, b: a // b,
    ast.Mod: lambda a, b: a % b,
    ast.LShift: lambda a, b: a << b,
    ast.RShift: lambda a, b: a >> b,
    ast.BitAnd: lambda a, b: a & b,
    ast.BitOr: lambda a, b: a | b,
    ast.BitXor: lambda a, b: a ^ b,
}


# INSTRUCTION RESULT

@dataclass
class Info:
    pairable: bool = True
    flow: bool = False
    first_only: bool = False
    units: dict = field(default_factory=dict)
    reads: int = 0
    creads: int = 0
    writes: int = 0
    dests: set = field(default_factory=set)

    def use(self, unit, count=1):
        self.units[unit] = self.units.get(unit, 0) + count


UNIT_LIMITS = {"MAC": 2, "ALU": 1, "SHIFT": 1, "AU": 1, "AD": 1}


class Encoder:
    def __init__(self, assembler, item, strict):
        self.asm = assembler
        self.item = item
        self.strict = strict
        self.info = Info()

    # value helpers

    def value(self, text):
        return self.asm.evaluate(text, self.strict)

    def const(self, operand, low, high, what="constant"):
        if isinstance(operand, Const):
            text = operand.text
        elif isinstance(operand, Name):
            text = operand.text
        else:
            raise AsmError("%s expected" % what)
        number = self.value(text)
        if self.strict and not low <= number <= high:
            raise AsmError("%s %d out of range %d to %d" % (what, number, low, high))
        return number

    def reg(self, operand, allowed=None, what="register"):
        if not isinstance(operand, Reg):
            raise AsmError("%s expected" % what)
        if allowed is not None and operand.name not in allowed:
            raise AsmError("%s not allowed here (%s expected)" % (operand.name, what))
        return operand.name

    def acc(self, operand):
        return REGISTERS[self.reg(operand, ("a0", "a1", "a2", "a3"), "accumulator")]

    def treg(self, operand):
        return REGISTERS[self.reg(operand, ("t0", "t1", "t2", "t3"), "t register")] - 4

    def any_reg(self, operand, destination=False):
        name = self.reg(operand)
        if destination and name == "rptc":
            raise AsmError("rptc is read only")
        if destination:
            self.dest(name)
        return REGISTERS[name]

    def dest(self, name):
        if name == "st0":
            self.info.dests |= ST0_FLAGS | {"st0"}
        else:
            self.info.dests.add(name)

    def tc(self, operand):
        if isinstance(operand, Name) and operand.text.lower() in ("tc1", "tc2"):
            return 0 if operand.text.lower() == "tc1" else 1
        raise AsmError("tc1 or tc2 expected")

    def smem(self, operand, long_ok=True):
        if not isinstance(operand, Mem):
            raise AsmError("memory operand expected")
        if operand.mode >= 8 and not long_ok:
            raise AsmError("this instruction has no long form")
        pointer = operand.pointer()
        if pointer:
            self.dest(pointer)
        return (operand.mode << 4) | (operand.ptr << 1) | operand.pct

    def smem_k16(self, operand):
        if operand.mode < 8:
            return []
        return self.k16(self.value(operand.k) if operand.k is not None else 0)

    def xmem(self, operand):
        if not isinstance(operand, Mem):
            raise AsmError("memory operand expected")
        if operand.mode > 6:
            raise AsmError("Xmem and Ymem allow modes 0 to 6 only")
        pointer = operand.pointer()
        if pointer:
            if pointer in self.info.dests:
                raise AsmError("pointer %s stepped twice in one instruction" % pointer)
            self.dest(pointer)
        return (operand.mode << 5) | (operand.ptr << 2) | (operand.pct << 1)

    def cmem(self, operand):
        if not isinstance(operand, Cmem):
            raise AsmError("coefficient operand (*c...) expected")
        if operand.mode != 0:
            self.dest("c")
        self.info.creads += 1
        return operand.field()

    def k16(self, number):
        if self.strict and not -0x8000 <= number <= 0xFFFF:
            raise AsmError("constant %d does not fit 16 bits" % number)
        number &= 0xFFFF
        return [number & 0xFF, number >> 8]

    def operands(self, ops, count):
        if len(ops) not in (count if isinstance(count, tuple) else (count,)):
            raise AsmError("%s takes %s operands, got %d" % (self.item.mnemonic, count, len(ops)))

    # top level

    def encode(self, mnemonic, ops):
        base, _, suffix = mnemonic.partition(".")
        if mnemonic in ("b.l", "call.l", "rptb.l"):
            handler = getattr(self, "op_" + base + "_long")
            suffix = ""
        elif base in ("mpy", "mac", "mas", "mpyr", "macr", "masr"):
            handler = self.op_mac_family
        elif base in ("mpy2", "mac2", "mas2", "mpy2r", "mac2r", "mas2r"):
            handler = self.op_mac2
        elif base == "mov":
            handler = self.op_mov
        elif base in SHIFT_KIND:
            handler = self.shift_family
        elif base in ALU_FN or base in AU_FN:
            handler = self.op_alu_family
        elif base.endswith("h") and base[:-1] in ALU_FN:
            handler = self.op_alu_family
        elif base.startswith("a") and base[1:] in AU_FN:
            handler = self.op_au_address
        elif base in DIRECT_MNEMONICS:
            handler = getattr(self, "op_" + base)
        else:
            handler = None
        if handler is None:
            raise AsmError("unknown mnemonic '%s'" % mnemonic)
        if suffix and base not in ("bcc", "ccall", "mov"):
            raise AsmError("unknown mnemonic '%s'" % mnemonic)
        self.suffix = suffix
        self.base = base
        data = handler(ops)
        if base in ("bcc", "ccall") or mnemonic in FLOW_MNEMONICS:
            self.info.flow = True
            self.info.pairable = False
        if opcode_length(data[0]) != len(data):
            raise AsmError("internal: length mismatch for %s" % mnemonic)
        return data

    # one byte

    def simple(self, opcode, ops, flow=True):
        self.operands(ops, 0)
        self.info.flow = flow
        self.info.pairable = False
        return [opcode]

    def op_nop(self, ops):
        self.operands(ops, 0)
        return [0x00]

    def op_ret(self, ops):
        return self.simple(0x01, ops)

    def op_reti(self, ops):
        return self.simple(0x02, ops)

    def op_idle(self, ops):
        return self.simple(0x03, ops)

    def op_trap(self, ops):
        return self.simple(0x04, ops)

    def op_isync(self, ops):
        return self.simple(0x05, ops)

    def op_ei(self, ops):
        return self.simple(0x06, ops)

    def op_di(self, ops):
        return self.simple(0x07, ops)

    # ALU, AU and register moves

    def op_alu_family(self, ops):
        base = self.base
        hi = 0
        if base not in ALU_FN and base.endswith("h") and base[:-1] in ALU_FN:
            base = base[:-1]
            hi = 1
        self.operands(ops, 2)
        source, destination = ops
        dest_is_acc = isinstance(destination, Reg) and destination.name in ("a0", "a1", "a2", "a3")
        if dest_is_acc and base in ALU_FN:
            fn = ALU_FN[base]
            d = self.acc(destination)
            if base in ALU_COMPARE:
                self.dest("TC1")
            else:
                self.dest(destination.name)
            if base in ALU_OV:
                self.dest("OV%d" % d)
            if base in ("add", "sub"):
                self.dest("C")
            self.info.use("ALU")
            if isinstance(source, Reg):
                if hi:
                    raise AsmError("the hi form needs a memory or constant source")
                return [0x08, (fn << 4) | (self.acc(source) << 2) | d]
            if isinstance(source, Mem):
                self.info.reads += 1
                smem = self.smem(source)
                byte1 = (fn << 4) | (d << 2) | (hi << 1)
                if source.mode >= 8:
                    return [0x45, byte1, smem] + self.smem_k16(source)
                return [0x15, byte1, smem]
            if isinstance(source, (Const, Name)):
                return [0x31, (fn << 4) | (d << 2) | (hi << 1)] + self.k16(self.const(source, -0x8000, 0xFFFF))
            raise AsmError("bad source operand")
        if hi:
            raise AsmError("hi form only for accumulator destinations")
        if base not in AU_FN:
            raise AsmError("%s needs an accumulator destination" % base)
        return self.au(AU_FN[base], source, destination, 0x1E, 0x32)

    def au(self, fn, source, destination, reg_opcode, const_opcode):
        d_name = self.reg(destination, AU_REGISTERS, "AU register")
        d = AU_REGISTERS[d_name]
        self.dest(d_name)
        if reg_opcode == 0x1F:
            if d_name not in AD_DESTINATIONS:
                raise AsmError("address-stage AU op allows r0-r7, c and sp only")
            self.info.use("AD")
        else:
            self.info.use("AU")
        if isinstance(source, Reg):
            s = AU_REGISTERS[self.reg(source, AU_REGISTERS, "AU register")]
            return [reg_opcode, (fn << 4) | d, s << 4]
        return [const_opcode, (fn << 4) | d] + self.k16(self.const(source, -0x8000, 0xFFFF))

    def op_au_address(self, ops):
        self.operands(ops, 2)
        return self.au(AU_FN[self.base[1:]], ops[0], ops[1], 0x1F, 0x33)

    def op_mov(self, ops):
        self.operands(ops, 2)
        source, destination = ops
        force = self.suffix
        if force not in ("", "reg", "alu", "au"):
            raise AsmError("unknown mnemonic 'mov.%s'" % force)
        if isinstance(source, Mem) and isinstance(destination, Mem):
            self.info.reads += 1
            self.info.writes += 1
            return [0x1D, self.xmem(source), self.xmem(destination)]
        both_acc = all(isinstance(op, Reg) and op.name in ("a0", "a1", "a2", "a3") for op in ops)
        both_au = all(isinstance(op, Reg) and op.name in AU_REGISTERS for op in ops)
        if force == "alu" or (force == "" and (both_acc or isinstance(source, (Mem, Const)))
                              and isinstance(destination, Reg) and destination.name in ("a0", "a1", "a2", "a3")):
            return self.op_alu_family(ops)
        if force == "au" or (force == "" and both_au) or (
                force == "" and isinstance(source, Const) and isinstance(destination, Reg)
                and destination.name in AU_REGISTERS):
            return self.au(AU_FN["mov"], source, destination, 0x1E, 0x32)
        x = self.any_reg(source)
        y = self.any_reg(destination, destination=True)
        return [0x1C, x, y]

    def shift_family(self, ops):
        if len(ops) == 2 and self.base in AU_FN:
            return self.au(AU_FN[self.base], ops[0], ops[1], 0x1E, 0x32)
        self.operands(ops, 3)
        kind = SHIFT_KIND[self.base]
        s = self.acc(ops[0])
        d = self.acc(ops[2])
        self.dest(ops[2].name)
        if kind == 0:
            self.dest("OV%d" % d)
        self.info.use("SHIFT")
        if isinstance(ops[1], Reg):
            return [0x0B, (kind << 6) | (s << 4) | (d << 2) | self.treg(ops[1])]
        k = self.const(ops[1], -32, 31, "shift count")
        return [0x1B, (kind << 6) | (s << 4) | (d << 2), (k & 0x3F) << 2]

    def dual(self, ops):
        self.operands(ops, 2)
        fn = DUAL_FN[self.base]
        d = self.acc(ops[1])
        self.dest(ops[1].name)
        self.dest("OV%d" % d)
        self.info.use("ALU")
        if isinstance(ops[0], Reg):
            return [0x09, (fn << 6) | (self.acc(ops[0]) << 4) | (d << 2)]
        self.info.reads += 1
        lmem = self.smem(ops[0])
        if ops[0].mode >= 8:
            return [0x46, (fn << 6) | (d << 4), lmem] + self.smem_k16(ops[0])
        return [0x16, (fn << 6) | (d << 4), lmem]

    op_add2 = dual
    op_sub2 = dual
    op_addsub = dual
    op_subadd = dual

    def op_cmpsel(self, ops):
        self.operands(ops, (3, 4))
        trn = 0
        if len(ops) == 4:
            trn = {"trn0": 0, "trn1": 1}.get(getattr(ops[3], "name", ""), None)
            if trn is None:
                raise AsmError("trn0 or trn1 expected")
        s = self.acc(ops[0])
        d = self.acc(ops[1])
        self.dest(ops[1].name)
        self.dest("trn%d" % trn)
        self.info.use("ALU")
        return [0x0A, (s << 6) | (d << 4) | (self.treg(ops[2]) << 2) | (trn << 1)]

    def op_exp(self, ops):
        self.operands(ops, 2)
        s = self.acc(ops[0])
        t = self.treg(ops[1])
        self.dest(ops[1].name)
        self.info.use("SHIFT")
        return [0x0C, (s << 5) | (t << 1)]

    def op_norm(self, ops):
        self.operands(ops, 3)
        s = self.acc(ops[0])
        d = self.acc(ops[1])
        t = self.treg(ops[2])
        self.dest(ops[1].name)
        self.dest(ops[2].name)
        self.info.use("SHIFT")
        return [0x0C, 0x80 | (s << 5) | (d << 3) | (t << 1)]

    def op_push(self, ops):
        self.operands(ops, 1)
        self.info.pairable = False
        return [0x0D, self.any_reg(ops[0])]

    def op_pop(self, ops):
        self.operands(ops, 1)
        self.info.pairable = False
        return [0x0E, self.any_reg(ops[0], destination=True)]

    def op_rpt(self, ops):
        self.operands(ops, 1)
        self.info.first_only = True
        self.dest("rptc")
        return [0x0F, self.const(ops[0], 0, 255, "repeat count")]

    # loads and stores

    def op_ld(self, ops, hi=0):
        self.operands(ops, 2)
        source, destination = ops
        if isinstance(source, Mem):
            if hi:
                self.acc(destination)
            x = self.any_reg(destination, destination=True)
            self.info.reads += 1
            smem = self.smem(source)
            if source.mode >= 8:
                return [0x40, (hi << 7) | x, smem] + self.smem_k16(source)
            return [0x10, (hi << 7) | x, smem]
        if hi:
            raise AsmError("ldh needs a memory source")
        x = self.any_reg(destination, destination=True)
        return [0x30, x] + self.k16(self.const(source, -0x8000, 0xFFFF))

    def op_ldh(self, ops):
        return self.op_ld(ops, hi=1)

    def op_st(self, ops):
        self.operands(ops, 2)
        source, destination = ops
        if not isinstance(destination, Mem):
            raise AsmError("st needs a memory destination")
        self.info.writes += 1
        if isinstance(source, Reg):
            x = self.any_reg(source)
            smem = self.smem(destination)
            if destination.mode >= 8:
                return [0x41, x, smem] + self.smem_k16(destination)
            return [0x11, x, smem]
        value = self.k16(self.const(source, -0x8000, 0xFFFF))
        smem = self.smem(destination)
        if destination.mode >= 8:
            self.info.pairable = False
            return [0x51, smem] + self.smem_k16(destination) + value
        return [0x3C, smem] + value

    def op_sth(self, ops):
        self.operands(ops, (2, 3, 4))
        s = self.acc(ops[0])
        shift = 0
        rnd = 0
        for extra in ops[2:]:
            if isinstance(extra, Name) and extra.text.lower() == "rnd":
                rnd = 1
            else:
                shift = self.const(extra, -16, 15, "store shift")
        self.info.writes += 1
        self.info.use("SHIFT")
        smem = self.smem(ops[1])
        byte1 = (s << 6) | (rnd << 5) | (shift & 0x1F)
        if ops[1].mode >= 8:
            return [0x42, byte1, smem] + self.smem_k16(ops[1])
        return [0x12, byte1, smem]

    def op_ldl(self, ops):
        self.operands(ops, 2)
        source, destination = ops
        x = self.any_reg(destination, destination=True)
        if isinstance(source, Mem):
            self.info.reads += 1
            lmem = self.smem(source)
            if source.mode >= 8:
                return [0x43, x, lmem] + self.smem_k16(source)
            return [0x13, x, lmem]
        self.info.pairable = False
        number = self.const(source, -0x80000000, 0xFFFFFFFF)
        number &= 0xFFFFFFFF
        return [0x50, x] + [(number >> shift) & 0xFF for shift in (0, 8, 16, 24)]

    def op_stl(self, ops):
        self.operands(ops, 2)
        x = self.any_reg(ops[0])
        self.info.writes += 1
        lmem = self.smem(ops[1])
        if ops[1].mode >= 8:
            return [0x44, x, lmem] + self.smem_k16(ops[1])
        return [0x14, x, lmem]

    # MAC

    def op_mac_family(self, ops):
        base = self.base
        rnd = 1 if base.endswith("r") else 0
        kind = MAC_KIND[base.rstrip("r")]
        self.operands(ops, 3)
        first, second, third = ops
        d = self.acc(third)
        self.dest(third.name)
        self.dest("OV%d" % d)
        self.info.use("MAC")
        if isinstance(second, Cmem):
            self.info.reads += 1
            xmem = self.xmem(first)
            return [0x19, (kind << 6) | (rnd << 5) | (d << 3) | self.cmem(second), xmem]
        t = self.treg(second)
        if isinstance(first, Reg):
            return [0x18, (kind << 6) | (rnd << 5) | (self.treg(first) << 3) | (d << 1), t << 6]
        self.info.reads += 1
        smem = self.smem(first)
        byte1 = (kind << 6) | (rnd << 5) | (t << 3) | (d << 1)
        if first.mode >= 8:
            return [0x47, byte1, smem] + self.smem_k16(first)
        return [0x17, byte1, smem]

    def op_mac2(self, ops):
        base = self.base
        rnd = 1 if base.endswith("r") else 0
        opcode = {"mac2": 0x36, "mas2": 0x37, "mpy2": 0x38}[base.rstrip("r")]
        self.operands(ops, 5)
        x = self.acc(ops[0])
        y = self.acc(ops[1])
        if x == y:
            raise AsmError("aX and aY must differ")
        for name in (ops[0].name, ops[1].name):
            self.dest(name)
        self.dest("OV%d" % x)
        self.dest("OV%d" % y)
        self.info.use("MAC", 2)
        self.info.reads += 2
        xmem = self.xmem(ops[2])
        ymem = self.xmem(ops[3])
        return [opcode, (rnd << 7) | (x << 5) | (y << 3) | self.cmem(ops[4]), xmem, ymem]

    # bit operations

    def bit_family(self, ops):
        self.operands(ops, 3)
        kind = BIT_KIND[self.base]
        tc = self.tc(ops[2])
        self.dest("TC%d" % (tc + 1))
        if isinstance(ops[1], Reg):
            if kind != 0:
                raise AsmError("only btst works on an accumulator")
            self.info.use("ALU")
            k = self.const(ops[0], 0, 39, "bit number")
            return [0x23, (self.acc(ops[1]) << 6) | (tc << 5), k << 2]
        k = self.const(ops[0], 0, 15, "bit number")
        self.info.use("AU")
        self.info.reads += 1
        if kind != 0:
            self.info.writes += 1
        smem = self.smem(ops[1])
        byte1 = (kind << 6) | (tc << 5) | k
        if ops[1].mode >= 8:
            return [0x48, byte1, smem] + self.smem_k16(ops[1])
        return [0x1A, byte1, smem]

    op_btst = bit_family
    op_bset = bit_family
    op_bclr = bit_family
    op_bnot = bit_family

    # program flow

    def relative(self, operand):
        target = self.const(operand, -(1 << 31), 1 << 31, "target")
        offset = target - self.item.packet_pc
        if self.strict and not -0x8000 <= offset <= 0x7FFF:
            raise AsmError("branch offset %d out of range (use the .l form)" % offset)
        return self.k16(offset & 0xFFFF)

    def absolute(self, operand):
        target = self.const(operand, 0, 0xFFFFFF, "target")
        return [target & 0xFF, (target >> 8) & 0xFF, (target >> 16) & 0xFF]

    def op_b(self, ops):
        self.operands(ops, 1)
        return [0x20] + self.relative(ops[0])

    def op_call(self, ops):
        self.operands(ops, 1)
        return [0x21] + self.relative(ops[0])

    def op_b_long(self, ops):
        self.operands(ops, 1)
        return [0x3A] + self.absolute(ops[0])

    def op_call_long(self, ops):
        self.operands(ops, 1)
        return [0x3B] + self.absolute(ops[0])

    def condition(self, ops):
        self.operands(ops, 2)
        suffix = self.suffix.lower()
        operand = ops[0]
        if isinstance(operand, Reg) and operand.name == "c":
            operand = Name("c")
        if isinstance(operand, Reg):
            name = operand.name
            if suffix not in COND_TESTS:
                raise AsmError("condition test .%s unknown" % suffix)
            test = COND_TESTS[suffix]
            if name in ("a0", "a1", "a2", "a3"):
                opnd = REGISTERS[name]
            elif name in ("t0", "t1", "t2", "t3"):
                opnd = REGISTERS[name]
            elif name.startswith("r") and len(name) == 2 and name[1].isdigit():
                opnd = 8 + int(name[1])
            else:
                raise AsmError("condition operand must be a, t or r register")
            if opnd >= 4 and test >= 6:
                raise AsmError("ov and nov test accumulators only")
        elif isinstance(operand, Name) and operand.text.lower() in FLAG_TESTS:
            if suffix:
                raise AsmError("flag conditions take no test suffix")
            opnd = 16
            test = FLAG_TESTS[operand.text.lower()]
        else:
            raise AsmError("bad condition operand")
        return [(opnd << 3) | test] + self.relative(ops[1])

    def op_bcc(self, ops):
        return [0x34] + self.condition(ops)

    def op_ccall(self, ops):
        return [0x35] + self.condition(ops)

    def end_offset(self, operand, limit):
        end = self.const(operand, -(1 << 31), 1 << 31, "end label")
        offset = end - self.item.next_packet
        if self.strict and not 0 <= offset <= limit:
            raise AsmError("rptb end offset %d out of range 0 to %d" % (offset, limit))
        return offset & limit

    def op_rptb(self, ops):
        self.operands(ops, 2)
        self.info.first_only = True
        for name in ("brc0", "brc1", "rsa0", "rsa1", "rea0", "rea1"):
            self.dest(name)
        return [0x22, self.const(ops[0], 0, 255, "repeat count"), self.end_offset(ops[1], 0xFF)]

    def op_rptb_long(self, ops):
        self.operands(ops, 2)
        return [0x49] + self.k16(self.const(ops[0], 0, 0xFFFF, "repeat count")) + \
            self.k16(self.end_offset(ops[1], 0xFFFF))

    def op_lda(self, ops):
        self.operands(ops, 2)
        name = self.reg(ops[0], ("r0", "r1", "r2", "r3", "r4", "r5", "r6", "r7"), "r register")
        self.dest(name)
        self.info.use("AD")
        return [0x28 + REGISTERS[name] - 8] + self.k16(self.const(ops[1], -0x8000, 0xFFFF))


# ASSEMBLER

@dataclass
class Item:
    file: str
    line: int
    text: str
    kind: str  # inst, raw, word
    address: int
    mnemonic: str = ""
    ops: list = field(default_factory=list)
    pbit: bool = False
    joiner: str = ""  # "||" or "!!" when joined to the previous instruction
    source: str = ""
    data: list = field(default_factory=list)
    length: int = 0
    info: Info = None
    packet_pc: int = 0
    next_packet: int = 0


SYMBOL = re.compile(r"(?<![0-9A-Za-z_.])([A-Za-z_][A-Za-z0-9_.]*)")
LABEL = re.compile(r"^([A-Za-z_.][A-Za-z0-9_.]*)\s*:(?!:)")
INCLUDE = re.compile(r'^\s*\.include\s+"([^"]+)"\s*$', re.I)
MAX_INCLUDE_DEPTH = 8


def source_lines(path, source, depth=0):
    """Lines of a source with its .include files in place, each with its file and line number."""
    lines = []
    for number, raw in enumerate(source.splitlines(), 1):
        match = INCLUDE.match(raw.split(";", 1)[0])
        if not match:
            lines.append((path, number, raw))
            continue
        name = os.path.join(os.path.dirname(path), match.group(1))
        if depth >= MAX_INCLUDE_DEPTH:
            raise AsmError("%s:%d: .include nested too deep" % (path, number))
        try:
            with open(name, encoding="utf-8") as handle:
                text = handle.read()
        except OSError as exc:
            raise AsmError("%s:%d: cannot read %s: %s" % (path, number, name, exc.strerror))
        lines.extend(source_lines(name, text, depth + 1))
    return lines


# Sizes of hii_dsp_top at its default parameters. A testbench built at other parameters gives
# its own with -D, so that a program can place its data and vectors inside the TCMs it has.
TOP_SIZES = {"ITCM_BYTES": 32768, "DTCM_WORDS": 32768, "DTCM_BANKS": 16, "ICACHE_KB": 8,
             "IRQ_LINES": 32}


class Assembler:
    def __init__(self, sizes=None):
        self.symbols = {}
        self.equs = {name: str(value) for name, value in dict(TOP_SIZES, **(sizes or {})).items()}
        self.items = []
        self.words = {}
        self.errors = []
        self.resolving = set()
        self.previous_program = None

    def error(self, item_or_pos, message):
        file, line = item_or_pos
        self.errors.append("%s:%d: error: %s" % (file, line, message))

    def evaluate(self, text, strict):
        text = text.strip()
        names = []

        def rename(match):
            names.append(match.group(1))
            return "_n%d" % (len(names) - 1)

        # Symbols are renamed first, so that labels such as "pass" or "in" are not Python keywords
        coded = SYMBOL.sub(rename, text)
        try:
            tree = ast.parse(coded, mode="eval")
        except SyntaxError:
            raise AsmError("bad expression '%s'" % text)
        return self.eval_node(tree.body, strict, names)

    def eval_node(self, node, strict, names):
        if isinstance(node, ast.Constant) and isinstance(node.value, int):
            return node.value
        if isinstance(node, ast.Name) and node.id.startswith("_n"):
            return self.lookup(names[int(node.id[2:])], strict)
        if isinstance(node, ast.UnaryOp):
            value = self.eval_node(node.operand, strict, names)
            if isinstance(node.op, ast.USub):
                return -value
            if isinstance(node.op, ast.UAdd):
                return value
            if isinstance(node.op, ast.Invert):
                return ~value
        if isinstance(node, ast.BinOp) and type(node.op) in ALLOWED_BINOPS:
            left = self.eval_node(node.left, strict, names)
            right = self.eval_node(node.right, strict, names)
            if isinstance(node.op, (ast.Div, ast.FloorDiv, ast.Mod)) and right == 0:
                if not strict:
                    return 0
                raise AsmError("division by zero")
            return ALLOWED_BINOPS[type(node.op)](left, right)
        raise AsmError("unsupported expression '%s'" % ast.unparse(node))

    def lookup(self, name, strict):
        if name in self.symbols:
            return self.symbols[name]
        if name in self.equs:
            if name in self.resolving:
                raise AsmError("recursive .equ %s" % name)
            self.resolving.add(name)
            try:
                return self.evaluate(self.equs[name], strict)
            finally:
                self.resolving.discard(name)
        if strict:
            raise AsmError("undefined symbol '%s'" % name)
        return 0

    def define(self, name, value, pos):
        if name in self.symbols or name in self.equs or name.lower() in REGISTERS:
            self.error(pos, "symbol '%s' defined twice or reserved" % name)
            return
        self.symbols[name] = value

    # pass 1: parse and lay out

    def parse(self, path, source):
        pc = 0
        data_pc = None
        pending_pbit = False
        for file_name, number, raw in source_lines(path, source):
            pos = (file_name, number)
            text = raw.split(";", 1)[0].strip()
            try:
                while True:
                    match = LABEL.match(text)
                    if not match or match.group(1).startswith("."):
                        break
                    self.define(match.group(1), pc if data_pc is None else data_pc, pos)
                    text = text[match.end():].strip()
                if not text:
                    continue
                if text.startswith("."):
                    directive, rest = (re.split(r"\s+", text, maxsplit=1) + [""])[:2]
                    directive = directive.lower()
                    rest = rest.strip()
                    if directive == ".org":
                        pc = self.evaluate(rest, True)
                        data_pc = None
                    elif directive == ".text":
                        data_pc = None
                    elif directive == ".data":
                        data_pc = self.evaluate(rest, True)
                    elif directive == ".equ":
                        name, _, expr = rest.partition(",")
                        name = name.strip()
                        if not re.match(r"^[A-Za-z_][A-Za-z0-9_]*$", name) or not expr.strip():
                            raise AsmError(".equ needs NAME, value")
                        if name in self.symbols or name in self.equs or name.lower() in REGISTERS:
                            raise AsmError("symbol '%s' defined twice or reserved" % name)
                        self.equs[name] = expr.strip()
                    elif directive in (".word", ".fill"):
                        if data_pc is None:
                            raise AsmError("%s outside a .data section" % directive)
                        item = Item(file_name, number, raw, "word", data_pc)
                        values = split_operands(rest)
                        if directive == ".fill":
                            if len(values) != 2:
                                raise AsmError(".fill needs count, value")
                            count = self.evaluate(values[0], True)
                            values = [values[1]] * count
                        item.ops = values
                        self.items.append(item)
                        data_pc += len(values)
                    elif directive == ".byte":
                        if data_pc is not None:
                            raise AsmError(".byte outside program space")
                        item = Item(file_name, number, raw, "raw", pc)
                        item.ops = split_operands(rest)
                        item.length = len(item.ops)
                        item.pbit = pending_pbit
                        pending_pbit = False
                        self.items.append(item)
                        self.previous_program = item
                        pc += item.length
                    elif directive == ".align":
                        if data_pc is not None:
                            raise AsmError(".align outside program space")
                        size = self.evaluate(rest, True)
                        if size <= 0:
                            raise AsmError(".align needs a positive size")
                        padding = (-pc) % size
                        if padding:
                            item = Item(file_name, number, raw, "raw", pc)
                            item.ops = ["0"] * padding
                            item.length = padding
                            self.items.append(item)
                            self.previous_program = item
                            pc += padding
                    elif directive == ".pbit":
                        pending_pbit = True
                    else:
                        raise AsmError("unknown directive %s" % directive)
                    continue
                if data_pc is not None:
                    raise AsmError("instruction inside a .data section (use .org)")
                parts = re.split(r"(\|\||!!)", text)
                if len(parts) not in (1, 3):
                    raise AsmError("a packet holds at most two instructions")
                joiners = [""] + parts[1::2]
                for index, (part, joiner) in enumerate(zip(parts[0::2], joiners)):
                    part = part.strip()
                    if not part:
                        raise AsmError("missing instruction around %s" % (joiner or "joiner"))
                    item = Item(file_name, number, raw, "inst", pc)
                    mnemonic, rest = (re.split(r"\s+", part, maxsplit=1) + [""])[:2]
                    item.mnemonic = mnemonic.lower()
                    item.source = part
                    item.ops = [parse_operand(op) for op in split_operands(rest)]
                    item.joiner = joiner
                    item.pbit = bool(joiner) or (index == 0 and pending_pbit)
                    if index == 0:
                        pending_pbit = False
                    self.items.append(item)
                    self.layout(item)
                    pc += item.length
            except AsmError as exc:
                self.error(pos, str(exc))
        if pending_pbit:
            self.error((path, number if source else 0), ".pbit at the end of the file")

    def layout(self, item):
        # Lengths follow from the syntax alone, so pass 1 encodes with symbols at 0.
        self.link(item)
        encoder = Encoder(self, item, strict=False)
        item.length = len(encoder.encode(item.mnemonic, item.ops))

    def link(self, item):
        previous = self.previous_program
        self.previous_program = item
        item.packet_pc = item.address
        if item.pbit and previous is not None and previous.address + previous.length == item.address:
            item.packet_pc = previous.address
        item.next_packet = item.address + item.length

    # pass 2: encode and check pairs

    def encode(self):
        program = [item for item in self.items if item.kind in ("inst", "raw")]
        for index, item in enumerate(program):
            pos = (item.file, item.line)
            try:
                if item.kind == "raw":
                    item.data = []
                    for text in item.ops:
                        value = self.evaluate(text, True)
                        if not -0x80 <= value <= 0xFF:
                            raise AsmError(".byte value %d does not fit a byte" % value)
                        item.data.append(value & 0xFF)
                    if item.pbit and item.data:
                        item.data[0] |= 0x80
                    continue
                after = program[index + 1] if index + 1 < len(program) else None
                item.next_packet = item.address + item.length
                if after is not None and after.pbit and after.address == item.next_packet and not item.pbit:
                    item.next_packet += after.length
                encoder = Encoder(self, item, strict=True)
                item.data = encoder.encode(item.mnemonic, item.ops)
                item.info = encoder.info
                if len(item.data) != item.length:
                    raise AsmError("internal: length changed between passes")
                if item.pbit:
                    item.data[0] |= 0x80
            except AsmError as exc:
                self.error(pos, str(exc))
        for index, item in enumerate(program):
            if item.kind == "inst" and item.joiner == "||" and item.info is not None:
                first = program[index - 1]
                if first.info is not None:
                    try:
                        self.check_pair(first, item)
                    except AsmError as exc:
                        self.error((item.file, item.line), "illegal pair: %s (use !! to force)" % exc)
        for item in self.items:
            if item.kind != "word":
                continue
            item.data = []
            try:
                for text in item.ops:
                    value = self.evaluate(text, True)
                    if not -0x8000 <= value <= 0xFFFF:
                        raise AsmError(".word value %d does not fit 16 bits" % value)
                    item.data.append(value & 0xFFFF)
            except AsmError as exc:
                self.error((item.file, item.line), str(exc))

    @staticmethod
    def check_pair(first, second):
        a, b = first.info, second.info
        if first.length + second.length > 6:
            raise AsmError("lengths add up to %d" % (first.length + second.length))
        if not a.pairable:
            raise AsmError("%s is not pairable" % first.mnemonic)
        if not b.pairable or b.flow or b.first_only:
            raise AsmError("%s cannot be the second instruction" % second.mnemonic)
        for unit, limit in UNIT_LIMITS.items():
            if a.units.get(unit, 0) + b.units.get(unit, 0) > limit:
                raise AsmError("needs more than %d %s" % (limit, unit))
        if a.reads + b.reads > 2:
            raise AsmError("more than two data reads")
        if a.creads + b.creads > 1:
            raise AsmError("more than one coefficient read")
        if a.writes + b.writes > 2:
            raise AsmError("more than two data writes")
        common = a.dests & b.dests
        if common:
            raise AsmError("both write %s" % ", ".join(sorted(common)))

    # output

    def image(self):
        program = {}
        owner = {}
        for item in self.items:
            if item.kind in ("inst", "raw"):
                for offset, byte in enumerate(item.data):
                    address = item.address + offset
                    if address in program:
                        self.error((item.file, item.line),
                                   "program byte 0x%06x already written at line %d" % (address, owner[address]))
                    if not 0 <= address <= 0xFFFFFF:
                        self.error((item.file, item.line), "program address 0x%x out of range" % address)
                    program[address] = byte
                    owner[address] = item.line
            elif item.kind == "word":
                for offset, word in enumerate(item.data):
                    address = item.address + offset
                    if address in self.words:
                        self.error((item.file, item.line), "data word 0x%04x written twice" % address)
                    if not 0 <= address <= 0xFFFF:
                        self.error((item.file, item.line), "data address 0x%x out of range" % address)
                    self.words[address] = word
        lines = []
        lines += runs(program, 16, "@%06x", "%02x")
        lines += runs(self.words, 8, "D%04x", "%04x")
        return "\n".join(lines) + "\n"

    def listing(self):
        lines = []
        for item in self.items:
            if item.kind == "word":
                text = " ".join("%04x" % word for word in item.data)
                lines.append("D%04x  %-30s %s" % (item.address, text, item.text.rstrip()))
            else:
                text = " ".join("%02x" % byte for byte in item.data)
                source = item.text.rstrip() if item.joiner == "" else "    %s %s" % (item.joiner, item.source)
                lines.append("%06x  %-30s %s" % (item.address, text, source))
        labels = sorted(self.symbols.items(), key=lambda pair: pair[1])
        lines.append("")
        lines += ["%-24s 0x%06x" % (name, value) for name, value in labels]
        return "\n".join(lines) + "\n"


def runs(memory, width, address_format, value_format):
    lines = []
    run_start = None
    values = []
    for address in sorted(memory):
        if run_start is None or address != run_start + len(values) or len(values) == width:
            if values:
                lines.append(" ".join([address_format % run_start] + [value_format % v for v in values]))
            run_start = address
            values = []
        values.append(memory[address])
    if values:
        lines.append(" ".join([address_format % run_start] + [value_format % v for v in values]))
    return lines


# Returns the assembler and the image text, or raises AsmError with every message
def assemble(source, path="<input>", sizes=None):
    assembler = Assembler(sizes)
    assembler.parse(path, source)
    if not assembler.errors:
        assembler.encode()
    text = assembler.image() if not assembler.errors else ""
    if assembler.errors:
        raise AsmError("\n".join(assembler.errors))
    return assembler, text


def main(argv=None):
    parser = argparse.ArgumentParser(description="Hiiumaa-DSP assembler")
    parser.add_argument("source")
    parser.add_argument("-o", "--output", required=True)
    parser.add_argument("-l", "--listing")
    parser.add_argument("-D", dest="sizes", action="append", default=[], metavar="NAME=VALUE",
                        help="a size of the top (%s)" % ", ".join(TOP_SIZES))
    args = parser.parse_args(argv)
    sizes = {}
    for item in args.sizes:
        name, _, value = item.partition("=")
        if name not in TOP_SIZES or not value.isdigit():
            parser.error("-D %s is not one of %s with a decimal value" % (item, ", ".join(TOP_SIZES)))
        sizes[name] = int(value)
    try:
        with open(args.source, encoding="utf-8") as handle:
            source = handle.read()
    except OSError as exc:
        print("%s: error: %s" % (args.source, exc.strerror), file=sys.stderr)
        return 1
    try:
        assembler, text = assemble(source, args.source, sizes)
    except AsmError as exc:
        print(exc, file=sys.stderr)
        return 1
    with open(args.output, "w", encoding="utf-8") as handle:
        handle.write(text)
    if args.listing:
        with open(args.listing, "w", encoding="utf-8") as handle:
            handle.write(assembler.listing())
    return 0


if __name__ == "__main__":
    sys.exit(main())
