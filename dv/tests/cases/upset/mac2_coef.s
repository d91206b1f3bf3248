; Double-bit upset on the coefficient word of a mac2 inside an rpt nested in two rptb levels.
; The testbench flips two bits of COEF + 9 before the run, so the tenth run of the mac2 (outer
; pass 1, inner pass 0, rpt run 1) faults with slot 9. The handler stores the pointers and
; repeat registers as the entry left them, rewrites the coefficient through c and halts.
        .equ VECTORS, 0x0800
        .equ SAVE, 0x5000
        .equ COEF, 0x2900
        .data 0x0900
x:      .word 0x0100, 0x0200, 0x0300, 0x0400, 0x0500, 0x0600, 0x0700, 0x0800
        .word 0x0900, 0x0a00, 0x0b00, 0x0c00, 0x0d00, 0x0e00, 0x0f00, 0x1000
        .word 0x1100, 0x1200, 0x1300, 0x1400, 0x1500, 0x1600, 0x1700, 0x1800
        .word 0x1900, 0x1a00, 0x1b00, 0x1c00, 0x1d00, 0x1e00, 0x1f00, 0x2000
        .word 0x2100, 0x2200
        .data COEF
h:      .word 0x0011, 0x0022, 0x0033, 0x0044, 0x0055, 0x0066, 0x0077, 0x0088
        .word 0x0099, 0x5aa5, 0x00bb, 0x00cc, 0x00dd, 0x00ee, 0x00ff, 0x0123
        .org 0
        ld #0x7e00, ssp
        ld #VECTORS, vbr
        lda r2, #x
        lda r3, #x+1
        ld #h, c
        rptb 1, o_end
        add #1, t2
        rptb 1, i_end
        rpt 3
coef_mac:
        mac2 a0, a1, *r2+, *r3+, *c+
i_end:  add #1, t3
o_end:  add #1, t1
        ld #0xbad, t3                   ; reached only when the mac2 does not fault
halt:   b halt

ecc_handler:
        st r0, *(#SAVE)
        st r1, *(#SAVE+1)
        st r2, *(#SAVE+2)
        st r3, *(#SAVE+3)
        st r4, *(#SAVE+4)
        st r5, *(#SAVE+5)
        st r6, *(#SAVE+6)
        st r7, *(#SAVE+7)
        st c, *(#SAVE+8)
        st brc0, *(#SAVE+9)
        st brc1, *(#SAVE+10)
        st cfct, *(#SAVE+11)
        stl reta, *(#SAVE+12)
        stl a0, *(#SAVE+14)
        stl a1, *(#SAVE+16)
        mov c, r7
        st #0x5aa5, *r7                 ; rewrite the word with fresh check bits
        ld #9, trn1
        b halt

        .org VECTORS + 8 * 9
        b ecc_handler
        .org VECTORS + 8 * 2
        ld #2, trn1
        b halt
