; Address-stage AU ops (0x1F, 0x33) and lda, each pointer used by the very next packet
        .data 0x0b00
v:      .word 10, 11, 12, 13, 14, 15, 16, 17
        .org 0
        lda r1, #v
        ld *r1+, t0
        lda r2, #v+7
        ld *r2-, t1
        amov r1, r3
        ld *r3, t2
        aadd #2, r3
        ld *r3, t3
        asub #1, r3
        ld *r3+, a0
        ld #3, t0
        aadd t0, r3
        ld *r3, a1
        aand #0xfffc, r3
        ld *r3, a2
        aor #1, r3
        ld *r3, a3
        axor #3, r3
        ld *r3, t0
        amov #v, c
        mpy *r1, *c+, a0
        aneg r1, r4
        aneg r4, r4
        ld *r4, t1
        amov #2, r5
        asfta r5, r4
        asftl #-2, r4
        ld *r4, t2
        amov #v+8, sp
        aadd #-4, sp
        ld *sp(#0), t0
        amov sp, r6
        st t0, *r6
halt:   b halt
