; A short loop closed by bcc.nz with no BTB entry, entered from straight code, so that the
; queue still holds the loop's start when D first predicts the branch taken
        .org 0
        ld #4, a0
        lda r1, #0x0200
        nop
        nop
loop:   sub #1, a0
        add #1, t1
        st t1, *r1+
branch: bcc.nz a0, loop
after:  nop
        nop
halt:   b halt
