; Back-to-back MACs on one accumulator (X/W forwarding), and MAC results consumed at once
        .data 0x3400
x:      .word 0x1000, 0x2000, 0x3000, 0x4000, 0x7fff, 0x8000, 0x0100, 0xff00
        .data 0x5400
h:      .word 0x0800, 0x1000, 0x7fff, 0x8000, 0x0001, 0xffff, 0x4000, 0xc000
        .org 0
        lda r1, #x
        ld #h, c
        ld #0x1234, t0
        ld #0x4321, t1
        mpy t0, t1, a0
        mac t0, t1, a0
        mac t1, t0, a0
        mas t0, t0, a0
        mac *r1+, *c+, a1
        mac *r1+, *c+, a1
        macr *r1+, *c+, a1
        add a1, a0                      ; ALU right after a MAC
        mac t0, t1, a0
        sth a0, *(#0x3420)              ; store right after a MAC
        mac t0, t1, a0
        bcc.le a0, bad                  ; condition right after a MAC
        lda r2, #x
        lda r3, #x+1
        ld #h, c
        mpy2 a2, a3, *r2+, *r3+, *c+
        mac2 a2, a3, *r2+, *r3+, *c+
        mac2 a3, a2, *r2+, *r3+, *c+
        mas2 a2, a3, *r2-, *r3-, *c-
        cmpsel a2, a3, t0
        ld #0x4005, st1                 ; FRCT, SATD
        mac t0, t1, a0 || mac t1, t0, a1
        mac t0, t1, a0 || mac t1, t0, a1
        rpt 15
        mac t1, t1, a0                  ; saturates on the way
        sfta a0, #-8, a1
halt:   b halt
bad:    ld #0xbad, t3
        b halt
