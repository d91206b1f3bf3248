; Condition operands written just before the branch: accumulators, t, r (read in AD) and flags
        .data 0x2100
d:      .word 0x0005, 0x0000, 0xffff, 0x2100
        .org 0
        ld *(#d), a0
        bcc.z a0, bad                   ; a0 written in W, read in R
        ld #0, a1
        add a0, a1
        bcc.le a1, bad
        ld *(#d+1), t0
        bcc.nz t0, bad
        ld *(#d+2), t1
        bcc.ge t1, bad
        ld *(#d+3), r3                  ; pointer condition read in AD
        bcc.z r3, bad
        lda r4, #0
        bcc.nz r4, bad                  ; AD write then condition
        aadd #-1, r4
        bcc.ge r4, bad
        add #1, r5                      ; X-stage AU write of a pointer
        bcc.z r5, bad
        cmpeq a0, a1
        bcc ntc1, bad
        btst #0, *(#d), tc2
        bcc ntc2, bad
        ldl #0xffffffff, a2
        ld #1, a3
        add a3, a2
        bcc nc, bad
        mac t1, t1, a3
        bcc.lt a3, bad
        ld #0x4000, st1
        sfta a0, #31, a0
        bcc.nov a0, bad                 ; OV0 just set
        ld #1, t3
        b halt
bad:    ld #0xbad, t3
halt:   b halt
