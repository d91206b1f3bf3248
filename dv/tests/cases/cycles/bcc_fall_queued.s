; A backward bcc.tc1 that the BTB predicts taken, with TC1 changing every pass. On the passes
; that fall through, fetch on the predicted path has already reached the fall-through packet
; again through the b at hop + 1, and the last word of that copy is still in flight when the
; branch resolves.
        .org 0
        lda r1, #0x200
        ld #24, t0
        ld #0, a2
        b top
        .org 0x440
top:    add #1, a2
        btst #0, a2, tc1
        add a2, a3 || ld #0x66, t3
        ld *r1, t2
        nop
        b start
        .org 0x460
start:  b branch
hop:    nop
        b fall
branch: bcc tc1, hop
fall:   add *(#0x100), a1
        nop
        ld *r1, t2
        sub #1, t0
        bcc.nz t0, top
after:  nop
halt:   b halt
