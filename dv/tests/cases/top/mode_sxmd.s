; Sign extension of 16-bit operands into the DU with SXMD clear and set
        .data 0x1700
v:      .word 0x8000, 0xffff, 0x7fff, 0x8000
        .org 0
        ld *(#v), a0
        ldh *(#v), a1
        ld #0, a2
        add *(#v+1), a2
        addh *(#v+1), a3
        ldl *(#v+2), a0
        ld #0xffff, t0
        mov t0, a3
        and *(#v+1), a2                 ; logical ops always zero-extend
        ld #0x4010, st1                 ; SXMD set
        ld *(#v), a0
        ldh *(#v), a1
        ld #0, a2
        add *(#v+1), a2
        addh *(#v+1), a3
        ldl *(#v+2), a0
        mov t0, a3
        and *(#v+1), a2
        or #0x8000, a2
        add #0x8000, a2
        sub #-1, a2
halt:   b halt
