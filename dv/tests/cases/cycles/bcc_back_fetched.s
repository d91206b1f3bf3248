; A loop of 84 bytes closed by bcc.nz with no BTB entry, longer than the queue, so that its
; start has left the queue when D first predicts the branch taken
        .org 0
        ld #4, a0
        nop
        nop
loop:   sub #1, a0
        add #1, t1
        add #1, t1
        add #1, t1
        add #1, t1
        add #1, t1
        add #1, t1
        add #1, t1
        add #1, t1
        add #1, t1
        add #1, t1
        add #1, t1
        add #1, t1
        add #1, t1
        add #1, t1
        add #1, t1
        add #1, t1
        add #1, t1
        add #1, t1
        add #1, t1
branch: bcc.nz a0, loop
after:  nop
        nop
halt:   b halt
