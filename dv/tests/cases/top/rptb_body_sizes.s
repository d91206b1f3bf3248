; Block-repeat bodies of 4 to 64 bytes (retained up to 56 bytes, refetched above), three passes
; each, with a forward bcc always inside the longer bodies (mispredicted while the BTB misses)
        rptb 2, s0_end                ; body of 4 bytes
s0_end: add #1, r0
        rptb 2, s1_end                ; body of 5 bytes
        nop
s1_end: add #1, r1
        rptb 2, s2_end                ; body of 8 bytes
        add #1, t0
s2_end: add #1, r2
        rptb 2, s3_end                ; body of 13 bytes
        add #1, t0
        add #1, t0
        nop
s3_end: add #1, r3
        rptb 2, s4_end                ; body of 20 bytes
        bcc always, s4_skip
        ld #0xbad, t3
s4_skip: add #1, t1
        add #1, t0
s4_end: add #1, r4
        rptb 2, s5_end                ; body of 32 bytes
        bcc always, s5_skip
        ld #0xbad, t3
s5_skip: add #1, t1
        add #1, t0
        add #1, t0
        add #1, t0
        add #1, t0
s5_end: add #1, r5
        rptb 2, s6_end                ; body of 56 bytes
        bcc always, s6_skip
        ld #0xbad, t3
s6_skip: add #1, t1
        add #1, t0
        add #1, t0
        add #1, t0
        add #1, t0
        add #1, t0
        add #1, t0
        add #1, t0
        add #1, t0
        add #1, t0
        add #1, t0
s6_end: add #1, r6
        rptb 2, s7_end                ; body of 57 bytes
        bcc always, s7_skip
        ld #0xbad, t3
s7_skip: add #1, t1
        add #1, t0
        add #1, t0
        add #1, t0
        add #1, t0
        add #1, t0
        add #1, t0
        add #1, t0
        add #1, t0
        add #1, t0
        add #1, t0
        nop
s7_end: add #1, r7
        rptb 2, s8_end                ; body of 60 bytes
        bcc always, s8_skip
        ld #0xbad, t3
s8_skip: add #1, t1
        add #1, t0
        add #1, t0
        add #1, t0
        add #1, t0
        add #1, t0
        add #1, t0
        add #1, t0
        add #1, t0
        add #1, t0
        add #1, t0
        add #1, t0
s8_end: add #1, r0
        rptb 2, s9_end                ; body of 64 bytes
        bcc always, s9_skip
        ld #0xbad, t3
s9_skip: add #1, t1
        add #1, t0
        add #1, t0
        add #1, t0
        add #1, t0
        add #1, t0
        add #1, t0
        add #1, t0
        add #1, t0
        add #1, t0
        add #1, t0
        add #1, t0
        add #1, t0
s9_end: add #1, r1
halt:   b halt
