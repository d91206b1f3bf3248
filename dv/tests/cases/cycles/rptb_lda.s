; A block repeat paired with lda, and a body that addresses through the loaded pointer
        .data 0x3800
buf:    .word 1, 2, 3, 4, 5, 6, 7, 8
        .org 0
        ld #256, bk4
        ld #buf, bsa4
        ld #3, t2
        nop
        nop
        nop
        nop
first:  rptb 255, end || lda r4, #buf
        mac *r4+%, t2, a0
end:    add #1, t1
after:  nop
        nop
halt:   b halt
