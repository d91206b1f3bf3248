; Every 40-bit ALU function on two accumulators (opcode 0x08)
        ld #0x1234, a0
        ldl #0x7fff0000, a1
        ld #-5, a2                      ; zero-extended, SXMD clear
        ld #0x4010, st1                 ; SXMD set
        ld #-5, a3                      ; sign-extended
        add a0, a1
        sub a3, a2
        and a1, a0
        or a2, a0
        xor a3, a0
        min a3, a2
        max a1, a3
        neg a2, a1
        abs a1, a2
        not a0, a3
        rnd a0, a1
        sat a1, a2
        mov a3, a0
        cmpeq a0, a3
        cmplt a2, a1
        cmple a1, a1
        ld #0x8000, a0                  ; sign-extended to -32768
        neg a0, a0
        abs a0, a1
        not a1, a1
        min a0, a1
        max a1, a0
halt:   b halt
