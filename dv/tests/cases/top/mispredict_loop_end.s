; DR-1: a mispredicted branch as the first packet after a loop-back (the body's last packet
; steps pointers and decrements the counter), and right after a body's final pass
        .data 0x3a00
x:      .word 1, 2, 3, 4, 5, 6, 7, 8
        .data 0x5a00
h:      .word 0x10, 0x20, 0x30, 0x40
        .org 0
        ld #8, bk2
        ld #x, bsa2
        lda r2, #x
        lda r3, #x+1
        ld #h, c
        ld #0, t0
        rptb 5, last
top:    bcc.nz t0, skip                 ; forward: predicted not taken, taken on odd passes
        add #1, t1
skip:   aadd #1, r5
        xor #1, t0
last:   mac2 a0, a1, *r2+%, *r3+%, *c+  ; last packet: pointer steps and loop-back
        bcc.nz r5, after                ; right after the final pass: mispredicted
        ld #0xbad, t3
after:  rptb 3, last2
        mpy2 a2, a3, *r2+%, *r3+%, *c-
last2:  aadd #-1, r5
        bcc.ge r5, done                 ; r5 = 2 after the loop
        ld #0xbad, t3
done:   rptb 2, last3
        bcc.lt r5, l3skip               ; not taken: predicted not taken
        ld *r2+%, t2
l3skip: nop
last3:  ld *r2+%, t3
halt:   b halt
