Instruction set
===============

Hiiumaa-DSP runs a variable-length instruction set of 1 to 6 bytes. Two instructions can be
issued together as one packet of at most 6 bytes. Operands come from registers, constants and
memory directly, so an arithmetic instruction can read memory without a separate load. The
execution model follows the TI TMS320C55x Platform (sections 2.4 to 2.8): compile-time pairing
with a parallel-enable bit, pointer updates in the address stage, circular and bit-reversed
addressing, a shared coefficient read and a three-level repeat hierarchy. The encodings,
registers and memory map are our own.

Programs are byte-addressed with 24-bit addresses. Data is addressed in 16-bit words with
16-bit addresses. Multi-byte fields are little-endian: the byte at the lower address holds the
low bits.

Registers
---------

Every register has a 6-bit index. The index is used by ``mov``, ``ld``, ``st``, ``push``,
``pop``, by the memory-mapped window (address 0x8000 + 2 x index for bits 15:0 and one above
for the bits above 15) and by the retirement trace.

=========== ============ ======= ==============================================================
Index       Name         Width   Use
=========== ============ ======= ==============================================================
0x00-0x03   a0-a3        40      accumulators
0x04-0x07   t0-t3        16      temporaries, multiplier operands, offsets, shift counts
0x08-0x0F   r0-r7        16      address registers
0x10        c            16      coefficient pointer
0x11        sp           16      stack pointer for calls and data
0x12        ssp          16      supervisor stack pointer for entries (supervisor write only)
0x13-0x14   trn0, trn1   16      transition registers
0x15        st0          16      flags
0x16        st1          16      modes
0x17        st2          16      circular enables
0x18        reta         24      fast-return address
0x19        cfct         16      fast-return control flow context
0x1A-0x1B   brc0, brc1   16      block-repeat counters
0x1C, 0x1E  rsa0, rsa1   24      block-repeat start addresses
0x1D, 0x1F  rea0, rea1   24      block-repeat last-packet addresses
0x20-0x27   bk0-bk7      16      circular buffer sizes of r0-r7
0x28        bkc          16      circular buffer size of c
0x29        vbr          24      vector base, bits 2:0 read as zero (supervisor write only)
0x2A        rptc         8       single-repeat counter (read only)
0x30-0x37   bsa0-bsa7    16      circular buffer starts of r0-r7
0x38        bsac         16      circular buffer start of c
=========== ============ ======= ==============================================================

Other indices are reserved, and an instruction that names one is illegal. Reset clears every
register except st1, which resets to 0x4000 (supervisor mode, interrupts masked).

A write of a narrower value to a wider register zero-extends it, except that a write to an
accumulator extends by st1.SXMD (sign when set, zero when clear) (a register-window store writes
only its half, see the interface specification). A read of a register into a narrower destination
takes the low bits.

Every register holds a parity bit, which is checked wherever the register is read. A packet
that reads a register with a parity error faults with slot 10. A write that replaces only part
of a register reads the rest, so a register-window store of one half, a flag update of st0 and
a step of a repeat count check the register too. A 16-bit register-window store reads the
register it writes even where it replaces the whole register, while a 32-bit store that
replaces a register whole does not read it. Every packet reads the modes in st1, so an st1
parity error faults the next packet.

Slot 10 is also taken by a packet in user mode whose fetch word or data operand the MPU checked
against a region with bad parity (supervisor checks pass over such a region), and by a packet that loads from or stores to the external window while
XPAGE has bad parity. These configuration registers are reported to the error unit by their own
check, so such a packet reports nothing itself (the interface specification, Configuration
parity).

Status words
~~~~~~~~~~~~

======== ======= ===============================================================================
Word     Bits    Meaning
======== ======= ===============================================================================
st0      0       TC1, test flag 1
st0      1       TC2, test flag 2
st0      2       C, carry
st0      7:4     OV0-OV3, sticky overflow flags of a0-a3
st1      0       FRCT, fractional mode: products are shifted left by one
st1      1       RDM, rounding mode: 0 biased, 1 convergent
st1      2       SATD, saturation of DU results
st1      3       M40, 40-bit overflow (0: overflow and carry at bit 31)
st1      4       SXMD, sign extension of 16-bit operands into the DU
st1      5       SATA, saturation of AU results
st1      14      INTM, interrupts masked
st1      15      UM, user mode
st2      7:0     circular addressing enable of r0-r7
st2      8       circular addressing enable of c
======== ======= ===============================================================================

Unlisted bits read as zero and ignore writes. In user mode a write to st1 leaves INTM and UM
unchanged. A write of st1 refetches the next packet under the new mode.

cfct
~~~~

cfct holds the control-flow context saved by a call or an entry: bits 7:0 the remaining
single-repeat count, bit 11 NMI entry, bit 12 line entry, bit 13 rpt active, bit 14 block-repeat
level 0 active, bit 15 block-repeat level 1 active. Bits 11 and 12 say which kind of entry the next
``reti`` ends, and they are set only by an entry (see Entries and returns). Bits 10:8 hold what is
written and have no effect.

Encoding
--------

Bit 7 of the first byte of every instruction is the parallel-enable bit P. Bits 6:0 are the
opcode, and the opcode alone gives the length:

============== ========
Opcode         Length
============== ========
0x00-0x07      1
0x08-0x0F      2
0x10-0x2F      3
0x30-0x3F      4
0x40-0x4F      5
0x50-0x57      6
0x58-0x7F      1 (reserved, illegal)
============== ========

The fields of the following bytes are listed from bit 7 down. A field marked 0 must be zero,
and an instruction with a reserved opcode, a reserved field value or a non-zero 0 field is
illegal.

Operand fields
~~~~~~~~~~~~~~

Smem, one byte, is a single memory operand: ``mode[3:0] ptr[2:0] pct``. ``ptr`` selects r0-r7
and ``pct`` is the ``%`` suffix that asks for circular addressing. Modes 8 to 12 need a 16-bit
constant k16 and are only allowed in the long forms (opcodes 0x40 to 0x48, 0x51), which carry
k16 in their last two bytes. The long forms allow only modes 8 to 12, and the short forms only
modes 0 to 7. Modes 11 and 12 require ptr and pct to be zero. An instruction whose two operands step the same
pointer is illegal.

===== ================ =========================== ===========================================
Mode  Syntax           Address                     Pointer after
===== ================ =========================== ===========================================
0     ``*rN``          rN                          unchanged
1     ``*rN+``         rN                          rN + 1
2     ``*rN-``         rN                          rN - 1
3     ``*rN+t0``       rN                          rN + t0
4     ``*rN-t0``       rN                          rN - t0
5     ``*rN+t1``       rN                          rN + t1
6     ``*rN-t1``       rN                          rN - t1
7     ``*rN+t0b``      rN                          bit-reversed rN + t0
8     ``*rN(#k)``      rN + k16                    unchanged
9     ``*+rN(#k)``     new rN                      rN + k16
10    ``*rN+(#k)``     rN                          rN + k16
11    ``*(#k)``        k16                         no pointer
12    ``*sp(#k)``      sp + k16                    sp unchanged
===== ================ =========================== ===========================================

For a 32-bit operand (Lmem) the steps of modes 1 and 2 are 2 instead of 1, and address bit 0 is
ignored: the word at the even address holds bits 15:0 and the word above it bits 31:16.

Xmem and Ymem, seven bits ``mode[2:0] ptr[2:0] pct`` padded with a 0 bit, are the two operands
of a dual-operand instruction. They allow modes 0 to 6 of the table only.

Cmem, three bits ``pct mode[1:0]``, is the coefficient operand through c: 0 ``*c``, 1 ``*c+``,
2 ``*c-``, 3 ``*c+t0``.

Circular addressing
~~~~~~~~~~~~~~~~~~~

A pointer update is circular when the operand carries ``%`` or the pointer's bit in st2 is set.
The buffer of rN is bsaN to bsaN + bkN - 1 (bsac and bkc for c). A circular update computes
p + s for the step s and wraps it once: the result is p + s - bk when that sum is at or above
bsa + bk, p + s + bk when it is below bsa, and p + s otherwise. The pointer must lie inside its
buffer and the magnitude of the step must not exceed bk, or the result is the once-wrapped sum
as defined. Modes 0, 8, 11 and 12 do not update a pointer and ignore circular mode. Mode 7
ignores it as well. A bk of 0 disables the wrap.

Bit-reversed addressing
~~~~~~~~~~~~~~~~~~~~~~~

Mode 7 adds t0 to rN with the carry propagating from bit 15 down to bit 0. For an FFT of N
points with t0 = N/2 and a buffer aligned to N words, successive accesses visit the buffer in
bit-reversed order.

Arithmetic
----------

Overflow and saturation
~~~~~~~~~~~~~~~~~~~~~~~

The DU computes every 40-bit result exactly and then checks it against the range of the
overflow mode: -2^31 to 2^31 - 1 when st1.M40 is clear and -2^39 to 2^39 - 1 when it is set.
A result outside the range sets the OV flag of the destination accumulator. When st1.SATD is
set the result is replaced by the nearest limit of the range, sign-extended to 40 bits.
Otherwise the low 40 bits of the exact result are kept. The check applies to add, sub, neg,
abs, rnd, left arithmetic shifts and every MAC result.

The carry of add and sub is the carry out of bit 31 (M40 clear) or bit 39 (M40 set) of the
unsigned addition of the destination and the source (for sub, the source inverted plus one,
so C is set when no borrow occurs).

Rounding
~~~~~~~~

Rounding works on a 40-bit value x. Biased rounding (st1.RDM clear) gives
(x + 0x8000) with bits 15:0 cleared. Convergent rounding gives the same, except that when bits
15:0 of x are exactly 0x8000 bit 16 of the result is also cleared. Rounding is applied before
the overflow check.

16-bit operands
~~~~~~~~~~~~~~~

A 16-bit memory or constant operand of a 40-bit operation is sign-extended when st1.SXMD is set
and zero-extended when it is clear. The logical operations (and, or, xor) always zero-extend.
The ``hi`` forms place the 16-bit operand in bits 31:16, with bits 15:0 zero and the bits above
31 extended as above.

Multiply
~~~~~~~~

A MAC lane forms the 17 x 17 product of its two 16-bit operands, each sign-extended to 17 bits.
In fractional mode (st1.FRCT set) the product is shifted left by one. The 34-bit product is
sign-extended to 40 bits. ``mpy`` gives the product, ``mac`` adds it to the destination and
``mas`` subtracts it. With the ``r`` suffix the sum is rounded. The result then goes through
the overflow check of its destination.

Instructions
------------

In the syntax, ``aS``, ``aD`` are accumulators, ``tN`` a t register, ``rN`` an address
register, ``X`` and ``Y`` any register index, ``#k`` a constant. The packet PC is the address
of the first byte of the packet.

One byte
~~~~~~~~

====== ========== ================================================================================
Opcode Syntax     Operation
====== ========== ================================================================================
0x00   ``nop``    nothing
0x01   ``ret``    return: see Program flow
0x02   ``reti``   return from an entry (supervisor)
0x03   ``idle``   sleep until an enabled interrupt is pending (supervisor)
0x04   ``trap``   software trap, vector slot 11
0x05   ``isync``  discard queued, buffered and cached code and refetch the next packet (supervisor)
0x06   ``ei``     clear st1.INTM (supervisor)
0x07   ``di``     set st1.INTM (supervisor)
====== ========== ================================================================================

Two bytes
~~~~~~~~~

====== ===================================== ==========================================================
Opcode Byte 1                                Syntax and operation
====== ===================================== ==========================================================
0x08   ``fn[3:0] aS[1:0] aD[1:0]``           ALU on accumulators, ``fn aS, aD``: see the ALU table
0x09   ``fn[1:0] aS[1:0] aD[1:0] 0 0``       dual 16-bit ``add2/sub2/addsub/subadd aS, aD``
0x0A   ``aS[1:0] aD[1:0] tN[1:0] trn 0``     ``cmpsel aS, aD, tN[, trn1]``
0x0B   ``kind[1:0] aS[1:0] aD[1:0] tN[1:0]`` ``sfta/sftl/rol aS, tN, aD``: shift by t register
0x0C   ``op aS[1:0] aD[1:0] tN[1:0] 0``      op 0 ``exp aS, tN`` (the aD field is ignored), op 1 ``norm aS, aD, tN``
0x0D   ``0 0 X[5:0]``                        ``push X``
0x0E   ``0 0 X[5:0]``                        ``pop X``
0x0F   ``k[7:0]``                            ``rpt #k``: the next packet runs k + 1 times
====== ===================================== ==========================================================

Three bytes
~~~~~~~~~~~

====== ========================================== ============== =============================================
Opcode Byte 1                                     Byte 2         Syntax and operation
====== ========================================== ============== =============================================
0x10   ``hi 0 X[5:0]``                            Smem           ``ld Smem, X`` (``ldh Smem, aD`` when hi)
0x11   ``0 0 X[5:0]``                             Smem           ``st X, Smem``
0x12   ``aS[1:0] rnd sh[4:0]``                    Smem           ``sth aS, Smem[, #sh][, rnd]``
0x13   ``0 0 X[5:0]``                             Lmem           ``ldl Lmem, X``
0x14   ``0 0 X[5:0]``                             Lmem           ``stl X, Lmem``
0x15   ``fn[3:0] aD[1:0] hi 0``                   Smem           ALU with memory, ``fn Smem, aD``
0x16   ``fn[1:0] aD[1:0] 0 0 0 0``                Lmem           dual 16-bit with a 32-bit memory operand
0x17   ``kind[1:0] rnd tS[1:0] aD[1:0] 0``        Smem           ``mpy/mac/mas[r] Smem, tS, aD``
0x18   ``kind[1:0] rnd tX[1:0] aD[1:0] 0``        ``tY 0..``     ``mpy/mac/mas[r] tX, tY, aD``
0x19   ``kind[1:0] rnd aD[1:0] Cmem[2:0]``        ``Xmem 0``     ``mpy/mac/mas[r] Xmem, Cmem, aD``
0x1A   ``kind[1:0] tc 0 k[3:0]``                  Smem           ``btst/bset/bclr/bnot #k, Smem, TCx``
0x1B   ``kind[1:0] aS[1:0] aD[1:0] 0 0``          ``k[5:0] 0 0`` ``sfta/sftl/rol aS, #k, aD``
0x1C   ``0 0 X[5:0]``                             ``0 0 Y``      ``mov X, Y``
0x1D   ``Xmem 0``                                 ``Ymem 0``     ``mov Xmem, Ymem``
0x1E   ``fn[3:0] d[3:0]``                         ``s 0000``     AU op ``fn s, d`` in X
0x1F   ``fn[3:0] d[3:0]``                         ``s 0000``     AU op ``afn s, d`` in AD
0x20   k16 in bytes 1 and 2                                      ``b label``: PC = packet PC + k16
0x21   k16 in bytes 1 and 2                                      ``call label``
0x22   ``k[7:0]``                                 ``e[7:0]``     ``rptb #k, label``
0x23   ``aS[1:0] tc 0 0 0 0 0``                   ``k[5:0] 0 0`` ``btst #k, aS, TCx`` (k up to 39)
0x28+N k16 in bytes 1 and 2                                      ``lda rN, #k16`` in AD
====== ========================================== ============== =============================================

Four bytes
~~~~~~~~~~

====== ========================================================= ==============================================
Opcode Bytes 1 to 3                                              Syntax and operation
====== ========================================================= ==============================================
0x30   ``0 0 X[5:0]``, k16                                       ``ld #k16, X``
0x31   ``fn[3:0] aD[1:0] hi 0``, k16                             ALU with a constant, ``fn #k16, aD``
0x32   ``fn[3:0] d[3:0]``, k16                                   AU op ``fn #k16, d`` in X
0x33   ``fn[3:0] d[3:0]``, k16                                   AU op ``afn #k16, d`` in AD
0x34   cond[7:0], k16                                            ``bcc.test opnd, label``
0x35   cond[7:0], k16                                            ``ccall.test opnd, label``
0x36   ``rnd aX[1:0] aY[1:0] Cmem[2:0]``, ``Xmem 0``, ``Ymem 0`` ``mac2[r] aX, aY, Xmem, Ymem, Cmem``
0x37   as 0x36                                                   ``mas2[r] ...``
0x38   as 0x36                                                   ``mpy2[r] ...``
0x3A   a24 in bytes 1 to 3                                       ``b.l label``: PC = a24
0x3B   a24 in bytes 1 to 3                                       ``call.l label``
0x3C   Smem, k16                                                 ``st #k16, Smem``
====== ========================================================= ==============================================

Five and six bytes
~~~~~~~~~~~~~~~~~~

Opcodes 0x40 to 0x48 are the long forms of 0x10, 0x11, 0x12, 0x13, 0x14, 0x15, 0x16, 0x17 and
0x1A. They have the bytes of the short form followed by k16 for the Smem or Lmem operand.

====== ========================================= ==============================================
Opcode Bytes                                     Syntax and operation
====== ========================================= ==============================================
0x49   k16, e16                                  ``rptb.l #k16, label``
0x50   ``0 0 X[5:0]``, k32 in bytes 2 to 5       ``ldl #k32, X``
0x51   Smem, k16 offset, k16 value               ``st #k16, Smem`` with a long Smem
====== ========================================= ==============================================

Field values
~~~~~~~~~~~~

========== =====================================================================================
Field      Values
========== =====================================================================================
ALU fn     0 add, 1 sub, 2 and, 3 or, 4 xor, 5 min, 6 max, 7 neg, 8 abs, 9 not, 10 rnd, 11 sat,
           12 mov, 13 cmpeq, 14 cmplt, 15 cmple
dual fn    0 add2, 1 sub2, 2 addsub, 3 subadd
MAC kind   0 mpy, 1 mac, 2 mas (3 reserved)
shift kind 0 sfta, 1 sftl, 2 rol (3 reserved)
bit kind   0 btst, 1 bset, 2 bclr, 3 bnot
AU fn      0 add, 1 sub, 2 and, 3 or, 4 xor, 5 mov, 6 sfta, 7 sftl, 8 neg (others reserved)
AU reg     0-7 r0-r7, 8-11 t0-t3, 12 c, 13 sp (14, 15 reserved)
tc         0 TC1, 1 TC2
trn        0 trn0, 1 trn1
========== =====================================================================================

Operations
----------

ALU
~~~

The 40-bit ALU computes ``aD = aD fn src`` with src an accumulator (0x08), a memory word
(0x15, extended as a 16-bit operand) or k16 (0x31). The unary functions use src alone. The hi
forms are written with an h suffix (``addh *r1, a0``, ``movh #0x1234, a2``).

========== =========================================================================== ==========
fn         Result                                                                      Flags
========== =========================================================================== ==========
add, sub   aD + src, aD - src                                                          C, OVd
and, or,   bitwise on 40 bits                                                          none
xor
min, max   signed 40-bit minimum or maximum of aD and src                              none
neg, abs   -src, abs(src)                                                              OVd
not        bitwise inverse of src                                                      none
rnd        src rounded                                                                 OVd
sat        src saturated to the 32-bit range whatever the modes                        OVd if changed
mov        src                                                                         none
cmpeq      aD unchanged, TC1 = (aD == src)                                             TC1
cmplt      aD unchanged, TC1 = (aD < src), signed                                      TC1
cmple      aD unchanged, TC1 = (aD <= src), signed                                     TC1
========== =========================================================================== ==========

Dual 16-bit operations (0x09, 0x16) treat bits 31:16 and 15:0 of aD and of the source as two
independent 16-bit lanes: ``add2`` adds both, ``sub2`` subtracts both (aD minus source),
``addsub`` adds the high lanes and subtracts the low lanes, ``subadd`` the reverse. With
st1.SATD set each lane saturates to 16 bits, otherwise it wraps. A lane overflow sets OVd. Bits
39:32 of the result are copies of bit 31. The 32-bit memory source has its high lane at the odd
address.

``cmpsel aS, aD, tN`` is the add-compare-select butterfly of a Viterbi decoder. With
m0 = aS[31:16], m1 = aS[15:0] and b = tN, it computes the 16-bit lane values u = m0 + b,
v = m1 - b, w = m0 - b and z = m1 + b (saturated as the dual operations). Then
aD[31:16] = max(u, v) and aD[15:0] = max(w, z), signed, with bits 39:32 copied from bit 31.
The decision bits d1 = (v > u) and d0 = (z > w) are shifted into the selected transition
register: trn = (trn << 2) | (d1 << 1) | d0. A lane overflow sets OVd as for the dual
operations.

Shifts
~~~~~~

The count is a signed 6-bit value, from the instruction or from bits 5:0 of tN, positive to the
left. ``sfta`` shifts the 40-bit value arithmetically, and a left shift goes through the overflow
check. ``sftl`` shifts the 40-bit value logically with zero fill. ``rol`` rotates bits 31:0 by
the count modulo 32 (a negative count rotates right) and clears bits 39:32.

``exp aS, tN`` writes to tN the number of redundant sign bits of the 40-bit aS minus 8, a
value from -8 to 31, and 0 when aS is zero. ``norm aS, aD, tN`` writes the same to tN and aS
shifted arithmetically left by it (right when negative) to aD, without an overflow check.

``sth aS, Smem, #sh, rnd`` shifts aS arithmetically by the signed 5-bit sh, rounds the result
when rnd is set, saturates it to the 32-bit range when st1.SATD is set, and stores bits 31:16.
OV flags are not changed.

Loads, stores and moves
~~~~~~~~~~~~~~~~~~~~~~~

``ld`` writes a memory word to X (extended for an accumulator). ``ldh`` places it in bits 31:16 of
an accumulator. ``ldl`` and ``stl`` move 32 bits. An accumulator takes them sign-extended when
st1.SXMD is set, and a 24-bit register takes bits 23:0. ``st`` stores bits 15:0 of X. ``stl`` of an
accumulator stores bits 31:0. ``ld #k16, X`` and ``ldl #k32, X`` write a constant. ``mov X, Y``
copies X to Y with the width rules above. Between two accumulators the assembler uses the ALU form
and between two AU registers the AU form, and ``mov.reg``, ``mov.alu`` and ``mov.au`` choose one
explicitly. ``mov Xmem, Ymem`` copies a memory word. ``st #k16, Smem`` stores a constant. A
destination of rptc is illegal. A load or pop into the pointer that its own operand steps leaves the
stepped pointer, and the loaded value is lost.

``push X`` of a 16-bit register subtracts 1 from sp and stores X at the new sp. A register
wider than 16 bits (an accumulator, reta, rsa, rea, vbr) is pushed as 32 bits: sp is set to
(sp with bit 0 cleared) - 2 and the pair at sp receives bits 31:0. ``pop X`` reverses this: it
reads the word at sp and adds 1, or for a wide register reads the pair at (sp with bit 0
cleared), extends it as ``ldl`` does and sets sp to that address + 2. A wide push after a
16-bit push at an even sp leaves one word unused, so code that mixes them pushes the wide
registers first and pops in reverse order.

A data address outside the DTCM, the register window (0x8000 to 0x83FF) and the external window
(0xC000 to 0xFFFF) faults with slot 12. Every access to the register window waits until the
older packets have committed, and younger packets wait for it, so the access is ordered with
everything around it.

MAC
~~~

``mpy``, ``mac`` and ``mas`` with an r suffix round. 0x17 multiplies a memory word by tS, 0x18
two t registers and 0x19 a memory word by the coefficient operand. The dual forms 0x36 to 0x38
run both MAC lanes with the one coefficient read: ``aX op= Xmem x Cmem`` and
``aY op= Ymem x Cmem``. aX and aY must differ.

Bit operations
~~~~~~~~~~~~~~

``btst #k, Smem, TCx`` copies bit k of the word to TCx. ``bset``, ``bclr`` and ``bnot`` also
copy the old bit to TCx and write the word back with the bit set, cleared or inverted.
``btst #k, aS, TCx`` tests bit k of an accumulator. k above 39 is reserved.

AU operations
~~~~~~~~~~~~~

The 16-bit AU computes ``d = d fn s`` with s a register (the ``s`` field is an AU register
number in bits 7:4) or k16. ``mov`` copies s and ``neg`` negates it. ``sfta`` and ``sftl``
shift d by the signed value in bits 4:0 of s. With st1.SATA set, add, sub, neg and sfta
saturate to the signed 16-bit range, in both forms. The X form (0x1E, 0x32, mnemonics ``add``, ``sub``, ...)
writes d at W. The address-stage form (0x1F, 0x33, mnemonics prefixed with ``a``: ``aadd``,
``amov``, ...) and ``lda`` write d in AD, so the next packet can use it as a pointer without a
stall. The address-stage form allows only r0-r7, c and sp as d, and only those and t0, t1 as s. Other
values are illegal.

Program flow
------------

Conditions
~~~~~~~~~~

The cond byte is ``opnd[4:0] test[2:0]``. Operands 0-3 are a0-a3 compared with zero as signed
40-bit values, 4-7 t0-t3 and 8-15 r0-r7 compared as signed 16-bit values. Tests are 0 eq
(syntax ``.z`` or ``.eq``), 1 ne (``.nz``, ``.ne``), 2 lt, 3 le, 4 gt, 5 ge, 6 ov and 7 nov.
ov and nov test the accumulator's OV flag and are illegal for t and r. Operand 16 tests flags:
0 tc1, 1 ntc1, 2 tc2, 3 ntc2, 4 c, 5 nc, 6 always. Other values are illegal. Conditions are
evaluated in the read stage with the values of every older packet.

Branches and calls
~~~~~~~~~~~~~~~~~~

Relative targets are the packet PC plus the signed k16. ``b.l`` and ``call.l`` take an absolute
24-bit address.

``call`` and ``ccall`` (when taken) push a four-word frame: sp is set to (sp with bit 0
cleared) - 4, and the words at sp to sp + 3 receive reta bits 15:0, reta bits 23:16, cfct and
st1. Then reta receives the address of the next packet, cfct receives the current repeat flags
and rpt count, and every repeat level is made inactive. ``ret`` jumps to reta, restores the
repeat flags and count from cfct, reloads reta and cfct from the frame at sp (the st1 word is
ignored) and adds 4 to sp.

A ``ccall`` that falls through pushes no frame and makes no data access, whatever sp holds. Its
frame address raises none of the frame's faults (slots 3, 6 and 12, and slot 10 for an MPU
region with bad parity) and matches no watchpoint. A taken ``ccall`` faults on its frame as
``call`` does. The outcome is known only in the read stage, so the interlocks treat the frame as
a store either way (for example, a frame on the register window waits as a window access does).
This costs cycles only.

Repeats
~~~~~~~

``rpt #k`` makes the next packet run k + 1 times. rptc holds the number of runs left after the
current one, so the runs see k, k - 1 down to 0. The
repeated packet must not contain a branch, call, return, repeat, ``idle``, ``trap`` or
``isync``, or it is illegal.

``rptb #k, label`` runs the block from the next packet to the packet at label k + 1 times.
label is the address of the first byte of the last packet of the body. The encoded e is label
minus the address of the packet after the rptb packet (0 to 255 for rptb, 0 to 65535 for
rptb.l). The rptb takes level 0 when level 0 is inactive and level 1 when only level 0 is active.
An rptb with both levels active is illegal. The level's counter brc is loaded with k,
rsa with the start and rea with label.

When a packet at address rea of an active level is dispatched, the level loops back to rsa if
its counter is not zero, decrementing it, and otherwise becomes inactive. Level 1 is checked
first. When it becomes inactive on the same packet, level 0 is checked too. An rpt on the last
packet of a body loops back after its last run. The last packet of a body must not contain a
branch, call, return, repeat, ``idle``, ``trap`` or ``isync``, or it is illegal. A level stays
active when the body is left by a branch, until its last packet is reached again.

Entries and returns
~~~~~~~~~~~~~~~~~~~

An interrupt or exception enters through an entry pseudo-packet. It pushes a four-word frame
on ssp exactly as a call does on sp, loads reta with the return address, loads cfct with the
repeat flags and rpt count, makes every repeat level inactive, sets st1.INTM, clears st1.UM and
continues at vbr + 8 x slot. The return address is the faulting packet for a fault, the next
packet for ``trap``, and for an interrupt the oldest packet that its take flushed (see Timing),
or the packet that would have been dispatched next, after loop-back decisions.

``reti`` jumps to reta, restores the repeat flags and count from cfct, reloads reta, cfct and
the whole of st1 from the frame at ssp and adds 4 to ssp. The new code is fetched in the mode
of the restored st1.UM.

An interrupt is taken in front of AC2. The packets in D, AD and AC1 are flushed, restored as
a mispredict in front of AC2 restores them, and run again after the return, while the older
packets finish. The take, the cases in which an AC1 packet stays, and the latency are given in
the interface document (Interrupt entry).

A ``reti`` ends the newest entry, whichever kind it was. The entry writes its kind into the new
cfct: bit 12 for an interrupt line, bit 11 for the error NMI, and neither for an exception
(a fault, ``trap``, an illegal instruction or pair, a privilege or MPU violation, or slot 14).
``call`` writes neither bit, and ``ret`` and ``reti`` reload both from the frame with the rest of
cfct. A committed ``reti`` whose cfct has bit 11 set releases the error NMI in the interrupt
controller, one with bit 12 set releases the highest running priority level, and one with
neither releases nothing. So a ``reti`` that ends an exception handler taken inside an interrupt
handler leaves the running level as it is, and a pending line of that level or below stays held
off until the interrupt handler's own ``reti``.

An entry reads reta, cfct, st1 and ssp for its frame, rptc and the repeat flags for the new
cfct, and vbr for its vector. When one of these fails its parity check, or ssp is outside the
DTCM, the entry pushes nothing. Note that the parity bit of a block-repeat level's flag also
covers that level's rea, so an upset in rea0 or rea1 takes this path too. The entry goes to
slot 14 instead with reta, cfct, rptc and every brc, rsa and rea cleared, ssp set to the DTCM
size in words (one above the last word) and st1 = 0x4000, so that a handler is always reached
and the part keeps running. If vbr failed its parity check, the entry uses vector base 0, so
it goes to address 0x70, and vbr is cleared. A parity error found by an entry is reported to
the error unit like that of a packet, with the entry's vector as the address.

An interrupt entry that goes to slot 14 in this way is an exception entry. It is not
acknowledged, so the line stays pending (an edge line keeps its pending bit) and the NMI stays
requested, and it writes neither bit 11 nor bit 12. Its handler's ``reti`` releases nothing,
so every release is paired with the acknowledge of the entry that set its bit.

==== ======================================================
Slot Cause
==== ======================================================
1    error NMI
2    illegal instruction or illegal pair
3    privilege (supervisor-only instruction in user mode)
4    MPU fetch violation
5    MPU read violation
6    MPU write violation
7    fetch bus error
8    load bus error
9    uncorrectable ECC error on a consumed word
10   register parity error, or an MPU region or XPAGE with bad parity
11   software trap
12   data access outside every data region
13   fetch outside every program region
14   entry fault
16+n interrupt line n
==== ======================================================

Supervisor-only instructions are ``reti``, ``idle``, ``isync``, ``ei``, ``di`` and any write to
ssp or vbr. In user mode they fault with slot 3.

``idle`` commits and stops the pipeline until an interrupt enabled in the controller is pending
or the error NMI is requested. If the interrupt can be entered (st1.INTM clear and its priority
above the running level, or the NMI) it is entered with the packet after ``idle`` as return
address, otherwise execution continues after ``idle``. An interrupt entered before ``idle``
commits returns to the ``idle``, which then sleeps again.

``isync`` waits until every older packet has committed, discards the instruction queue, both
alternate buffers and the whole instruction cache including the locked way, and refetches from
the next packet.

Packets
-------

A packet is the instruction at the head of the queue and, when the following instruction has P set,
that instruction too. Both run as one: every register and memory read of the packet sees the state
before the packet, and every write happens after them. When both instructions store to one address,
the second instruction's value is kept. When a register-window store and a register write of one
packet name one register, the window store's value is kept.

Whether an instruction pairs is decided by its opcode and the P bit of the byte that follows
it, not by whether the instruction is legal. An instruction that is illegal for a reserved
field value or for the state it meets (an rptb with both levels active) reads the byte after it
like a legal one, forms a packet with a following instruction that has P set, and the whole
packet then faults. A reserved opcode is not pairable, so it ends its packet and the byte after
it is not read.

A packet is an illegal pair, and faults with slot 2 without any effect, when:

- its first instruction has P set (this includes an instruction with P set that follows an
  instruction that is not pairable, which always ends its packet),
- the two lengths add up to more than 6,
- either instruction is not pairable, or a flow instruction is second,
- the two need more of a unit than there is,
- the two need more read or write ports than there are,
- both write the same register or flag, including a pointer stepped by both (a write of st0
  conflicts with any TC, C or OV writer).

An rpt or rptb as the second instruction is a flow instruction second and so illegal.

Decode reads the bytes of the packet and, after a pairable first instruction, the byte that follows
it to see its P bit. When any of these bytes carries a fetch error (an uncorrectable code error, a
bus error, an MPU denial, a region with bad parity or an access fault) the packet faults with that
cause. The error of the lowest byte decides. When the error is in the first byte, the faulting
packet's length is 1, and when it is in a later byte of the first instruction or in the byte after
it, the first instruction's length. A fetch fault takes priority over an illegal instruction or
pair, and that over a privilege fault. An illegal instruction with a pairable opcode whose next byte
carries a fetch error therefore faults with that error's slot, while a reserved opcode in front of
such a byte faults with slot 2. Loads, stores, immediates, register moves and memory-to-memory moves
use no unit, only ports. A 32-bit operand uses one read or write port.

The flow instructions ``b``, ``b.l``, ``bcc``, ``call``, ``call.l``, ``ccall``, ``ret``,
``reti``, ``idle``, ``trap``, ``isync``, ``ei``, ``di`` and ``rptb.l`` are not pairable, nor
are ``push``, ``pop``, ``ldl #k32`` and the six-byte ``st``. ``rpt`` and ``rptb`` can be paired
as the first instruction. An rpt paired this way repeats the packet after its own.

========== ========= ===========================================================================
Unit       Count     Used by
========== ========= ===========================================================================
MAC        2 lanes   single MAC (one lane), dual MAC (both)
ALU        1         ALU, dual 16-bit, cmpsel, ``btst`` on an accumulator
shifter    1         shifts, exp, norm, sth
AU         1         AU op in X, memory bit operations
memory     1         memory-to-memory move and the memory bit operations (btst, bset, bclr,
move                 bnot), which read through the same path
AD unit    1         lda and the address-stage AU op
========== ========= ===========================================================================

Reads use the data read ports C and D (Smem, Lmem, Xmem, Ymem, one each) and the coefficient port B
(Cmem). Writes use ports E and F (a store, a bit operation's write-back, the Ymem of a move). The
first instruction reads on C and writes on E and the second reads on D and writes on F, except that
a memory bit operation or memory move reads on C wherever it stands, which moves the other
instruction's read to D. A packet has at most two data reads, one coefficient read and two writes.

The stage in which each register class is read and written matters for the interlocks
(doc/interface.rst gives the timing).

============================================ ============= ===============
Registers                                    Read in       Written in
============================================ ============= ===============
rptc, brc, rsa, rea, cfct flags, st1.UM      D             D (speculative)
r0-r7, c, sp, ssp, for every use             AD            AD or W
bk, bsa, st2, t0 and t1 as address offsets   AD            W
accumulators, t and flags in a condition     R             W
every other source                           X             W
============================================ ============= ===============

A pointer used as data (a ``mov`` or ``st`` source, an X-stage AU operand, a condition) is also
read in AD, and the value is carried with the packet. Every speculative write made in D or AD
is also made to the committed copy when the packet commits.

Timing
------

D dispatches one packet per cycle. A packet that meets no hold retires in the cycle after the
packet before it, and the table gives the cycles that a case adds to that count. The figures
hold for code in the ITCM and data in the DTCM.

A stage that waits keeps its packet and holds the full stages behind it, towards D, back to the
first empty stage. The stages behind that empty stage move on and fill it, so a bubble ahead of
a held stage is closed while the hold lasts. For example, with W held by a store that has lost
its bank and X empty, the packet in R moves into X and D goes on dispatching until every stage
up to W holds a packet. This holds in both builds. A packet that reads a register in AD still
waits in D for an older writer of it that W keeps.

================================================================ ==============
Case                                                             Cycles added
================================================================ ==============
pointer written in AD (``lda``, address-stage AU op) and used    0
for an address by the next packet
X result used in X by the next packet, such as back-to-back      0
MACs on one accumulator, which take the sum from the X/W
register
each run of a packet under ``rpt``                               0
each register-window read of a packet after its first            1
loop-back of a block-repeat level whose body the queue holds,    0
and the exit from the loop
taken branch predicted by the BTB, up to the second packet at    0
its target
``bcc`` whose target is the next packet, taken or not            0
``bcc`` without a BTB entry that D predicts taken, when the      1
queue holds its target
the same ``bcc`` when its target is fetched                      3, 6 or 8 (below)
conditional branch mispredicted                                  at most 5
conditional branch right after another conditional branch        1
(alternate fill, below)
================================================================ ==============

An interrupt or the error NMI is taken by flushing the packet in D and the packets in AD and
AC1, which run again after the handler returns. The entry and the first packets of the handler
then move through AD and AC1 while older packets still wait in AC2 to W, so a hold there delays
the handler only once it reaches D. The conditions of a take, the cases in which an AC1 packet
is kept and commits, and the latency are given in the interface specification (Interrupt
entry). The mispredict penalty above and the interrupt
latency given there do not change.

The queue holds a block-repeat body whose last packet starts at most 50 bytes after its first byte,
so that the body takes at most 56 bytes. From the second pass of such a body on, fetch only fills
the rest of the queue with the words after the body, and then makes no request until D dispatches
the last packet of the loop. A body that is longer is fetched again on every pass, and fetch jumps
to its start as a prediction.

A loop closed by a backward branch that the BTB predicts taken is kept in the same way when the
branch starts at most 50 bytes after the loop's first byte. When D dispatches the predicted
branch, the queue keeps the loop from the first word at its target, once that word has
arrived. From the next pass on, the queue head returns to the loop's start in the cycle D
dispatches the branch, and fetch stops once the queue is full. The retention ends when the head
leaves the loop, when a block-repeat level becomes active, or at a redirect the queue does not
hold. When the head follows another such branch inside a kept loop, such as the inner branch of
a nest, the inner loop is kept from then on in place of the outer one, because fetch alone cannot
keep up with a body that spans more words than it has packets. A loop closed by a backward branch without a BTB entry is kept in the same way from the
pass on which D finds the loop's start in the queue (below), so that its branch costs 1 cycle on
that pass and none on the passes after it.

Fetch follows the BTB. D predicts a ``bcc`` that has no BTB entry as taken when it jumps
backward and as not taken otherwise, and a ``ccall`` always as not taken, so a ``ccall`` that
falls through adds no cycle. Its frame stores and sp step are made only when the read stage
finds it taken. A BTB mark on a taken branch whose target is the next packet is a correct
prediction and costs nothing. A ``bcc`` whose target is the next packet goes on there on both
paths, so it is never mispredicted and takes no alternate fill.

A ``b``, ``call`` or ``bcc`` that D predicts taken without a BTB entry redirects fetch from D.
The queue keeps the words that D has passed until fetch needs their room, and the redirect only
moves the queue head when the word at the target is still there. This holds at least for the
last ten words that fetch wrote to the queue since fetch last restarted, and while the queue
keeps a loop, for the kept words only. Otherwise fetch restarts at the target, behind the first
word of the branch's alternate fill and ahead of its other two. A ``bcc`` then costs 3 cycles
when the target packet and the byte after it lie in the word at the target, 6 when they reach
into the next word and 8 when they reach into the word after that.

When a ``bcc`` to another address or a ``ccall`` reaches the head of the queue, fetch reads the
first three words of the path that is not predicted into one of two alternate buffers, one word per
cycle, ahead of sequential fetch and after the words of an older fill. While fewer than four words
have been fetched since the last restart, the queue holds too little of the predicted path, so
sequential fetch takes the fetch cycle ahead of the fill in each cycle up to the dispatch of the
branch in which the D hold below leaves the fill a cycle to spare, no older fill has words left and
the branch does not redirect fetch from D. The fill then still has one fetch cycle for each of its
words by the time the branch resolves. When the oldest word fetched through the cache waits for a
refill and is not a fill's own word, and a fill that reads no word of that line has words to read,
fetch drops every word it has requested from the cache, requests the fill's first missing word in
that cycle, and fetches the dropped sequential words again after the fill, so that the fill is not
queued behind that refill. A mispredict restarts the queue from that buffer, unless the queue holds
the three words at the target as well.
A buffer keeps the words that have arrived after its branch has left, with their BTB marks,
and a later fill of the same path, such as the exit of a loop, takes them, makes its first
request and requests only the words it lacks. A fill that a BTB mark ended early is kept as it
was, so the later fill also goes on at that mark's target.
``isync`` and any slave or debug access to the ITCM drop the kept words. So does any change of
the BTB's prediction for a branch whose last byte lies among them (a new entry, an entry that
starts or stops predicting taken, a new target or the eviction of an entry that predicts
taken), so that kept words never carry a prediction the BTB would not give now.

D holds a conditional branch while more than four words of its own fill and of an older fill are
still to be read, so that the last word arrives by the time the branch resolves in R. The limit
is one lower when the branch itself redirects fetch from D (a backward branch without a BTB
entry), and one lower again when a slave or debug access to the ITCM was present in the cycle
before, because each can take one of those fetch cycles. A ``b``, ``bcc``, ``call`` or ``ret``
behind the branch waits in D in the same way while the branch is in AD or AC1 and its fill has
no fetch cycle to spare, because its redirect would restart fetch ahead of the fill. A ``b``,
``bcc`` or ``call`` with a BTB mark does not wait, because D does not redirect fetch for it. A
conditional branch that reaches the head while both buffers belong to older branches waits in D
until one of them resolves. The second of two adjacent conditional branches therefore waits 1
cycle, or 2 when it is a backward branch without a BTB entry, and none when one packet lies
between the two.

Cluster build
-------------

The cluster build has two cores, each running programs from its own ITCM, and both share the
DTCM (the interface specification, Cluster build). Both run this instruction set unchanged. A
program finds the core it runs on in CORE_ID (0x8330), which reads 0 or 1, and 0 in the default
build, so both cores can start one image at address 0 of their ITCMs::

           ld *(#0x8330), t0        ; CORE_ID
           bcc.nz t0, core1_main

The cores share work through eight semaphores, SEM0 to SEM7 at 0x8338 to 0x833F. A read of a
semaphore is a test-and-set. It returns 1 when it took the semaphore and 0 when either core
owns it, and a store of any value by the owner releases it. An ``ldl`` reads two semaphores and
can take both::

    take:  ld *(#0x8338), t0        ; SEM0, 1 when taken
           bcc.z t0, take
           ...                      ; work on the shared data
           st t0, *(#0x8338)        ; release

The take becomes final when the ``ld`` commits. A packet that faults after its read, or is
flushed, releases what it took, so a fault inside the loop never leaves the semaphore owned. A
bit operation that writes back (``bset``, ``bclr``, ``bnot``) reads and then stores the
semaphore, so it releases what its own read took. The cluster registers exist only with
CORES = 2. In the default build a semaphore read returns 0 and takes nothing, so the loop above
never ends there. A core rings the other core's doorbell, an interrupt line of the other core,
by storing 1 to DBELL1 (0x8333) for core 1 or DBELL0 (0x8332) for core 0, and the rung core
stores 0 to its own doorbell in its handler before it looks for the message (core 0 also reads
it back, see the interface specification, Cluster registers).

Every access to these registers waits until every older packet of its core has committed and
every external store of the core has its write response, and younger packets wait for it. A
store to them also waits for the write response of an external store in its own packet, while a
read is made before the stores of its own packet, as every read is. A semaphore or doorbell
access therefore orders all memory accesses of its core, external ones included. Without one, a
store followed by a load is not ordered against the other core, as the interface specification
states with examples (Requests that meet, Between the cores).

Examples
--------

========================================== =========================================================
Source                                     Meaning
========================================== =========================================================
``mac2 a0, a1, *r2+%, *r3+%, *c+``         a0 += x[r2] * h[c], a1 += y[r3] * h[c], circular steps
``rptb 255, end || lda r4, #buf``          256 passes of the block to end, r4 loaded in AD
``rpt 63``                                 the next packet runs 64 times
``cmpsel a2, a3, t0``                      ACS butterfly, two decision bits into trn0
``bcc.nz a0, loop``                        branch to loop when a0 is not zero
``bcc tc1, label``                         branch when TC1 is set (also ntc1, tc2, ntc2, c, nc)
``add2 *r2, a1``                           dual 16-bit add of a 32-bit memory operand
``idle``                                   sleep until an enabled interrupt
========================================== =========================================================
