; btst, bset, bclr, bnot on memory words (short and long forms) and btst on accumulators
        .data 0x0a00
w:      .word 0x8001, 0x0000, 0xffff
        .org 0
        lda r1, #w
        btst #0, *r1, tc1
        btst #15, *r1, tc2
        btst #1, *r1, tc1
        bset #1, *r1, tc1
        bclr #15, *r1+, tc2
        bnot #7, *r1, tc1
        bnot #7, *r1, tc2
        bset #3, *r1(#1), tc1
        bclr #3, *(#w+2), tc2
        btst #3, *(#w+2), tc1
        ldl #0x80000001, a0             ; zero-extended, SXMD clear
        ld #0x4010, st1
        ldl #0x80000001, a1             ; sign-extended: bits 39:31 set
        btst #39, a1, tc1
        btst #0, a1, tc2
        btst #32, a0, tc1
        btst #31, a1, tc2
        btst #16, a1, tc1
halt:   b halt
