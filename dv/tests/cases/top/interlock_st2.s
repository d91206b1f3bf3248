; DR-5: st2 written in W (constant, memory, register window, pop) and read in AD by the next access
        .data 0x2000
buf:    .word 0x1000, 0x1001, 0x1002, 0x1003
        .data 0x2010
mask:   .word 0x0004, 0x0000
        .org 0
        ld #0x7f00, sp
        ld #buf, bsa2
        ld #4, bk2
        lda r2, #buf+3
        ld #0x0004, st2                 ; r2 circular
        ld *r2+, t0                     ; wraps to buf
        ld #0, st2
        lda r2, #buf+3
        ld *r2+, t1                     ; linear
        ld *(#mask), st2
        lda r2, #buf+3
        ld *r2+, t2                     ; circular again
        ld *(#mask+1), st2
        lda r2, #buf+3
        ld *r2+, t3
        bset #2, *(#0x802e), tc1        ; st2 bit 2 through the register window
        lda r2, #buf+3
        ld *r2+, a0
        ld #0x0000, t0
        mov t0, st2
        lda r2, #buf+3
        ld *r2+, a1
        ld #0x0004, t1
        push t1
        pop st2
        lda r2, #buf+3
        ld *r2+, a2
        st #0x0000, *(#0x802e)          ; window store clears st2
        lda r2, #buf+3
        ld *r2+, a3
halt:   b halt
