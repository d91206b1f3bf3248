; Single MAC forms: Smem x t (0x17), t x t (0x18), Xmem x Cmem (0x19), with and without rounding
        .data 0x0800
x:      .word 0x4000, 0xc000, 0x7fff, 0x8000, 0x0123
        .data 0x1800
h:      .word 0x2000, 0xe000, 0x0100, 0x7fff
        .org 0
        lda r1, #x
        ld #h, c
        ld #0x3000, t0
        ld #-3, t1
        mpy *r1+, t0, a0
        mac *r1+, t0, a0
        mas *r1, t1, a0
        mpyr *r1+, t1, a1
        macr *r1+, t0, a1
        masr *r1, t0, a1
        mpy t0, t1, a2
        mac t1, t1, a2
        mas t0, t0, a2
        mpyr t0, t1, a3
        macr t0, t0, a3
        masr t1, t0, a3
        lda r1, #x
        mpy *r1+, *c+, a0
        mac *r1+, *c+, a0
        mas *r1+, *c+, a0
        macr *r1-, *c-, a0
        mpyr *r1, *c, a1
        mas *r1(#1), t0, a1
        mpy *(#x+4), t1, a2
halt:   b halt
