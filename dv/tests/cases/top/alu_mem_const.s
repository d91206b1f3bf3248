; ALU with a memory operand (0x15, long form 0x45) and with a constant (0x31), plain and hi forms
        .data 0x0200
tab:    .word 0x0010, 0xfff0, 0x8001, 0x7fff, 0x00ff, 0x1234
        .org 0
        lda r1, #tab
        ld #0x100, a0
        add *r1+, a0
        sub *r1+, a0                    ; SXMD clear: 0xfff0 is positive
        addh *r1, a1
        ld #0x4010, st1                 ; SXMD set
        sub *r1+, a0                    ; 0x8001 is negative now
        subh *r1-, a1
        and *r1(#3), a0
        or *+r1(#1), a0
        xor *r1+(#2), a2
        min *(#tab+3), a0
        max *(#tab+1), a2
        neg *r1, a3
        abs *r1, a3
        not *r1, a2
        mov *r1-, a1
        movh *r1, a0
        cmpeq *r1, a0
        cmplt *r1, a1
        cmple *r1, a1
        add #0x7fff, a0
        sub #-1, a0
        addh #0x4000, a1
        and #0x0ff0, a0
        or #0xf000, a2
        xor #0xaaaa, a2
        max #100, a3
        min #-100, a3
        mov #0x8000, a3
        movh #0x8000, a2
        cmpeq #0, a0
        rnd #0x1234, a1
        sat #0x7fff, a0
        neg #1, a0
        abs #-7, a1
        not #0, a2
halt:   b halt
