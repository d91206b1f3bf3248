; Unconditional branches: b forward and backward, b.l to an absolute address, bcc always
        ld #1, t0
        b fwd1
        ld #0xbad, t3
back1:  add #1, t0
        b fwd2
fwd1:   add #1, t0
        b back1
fwd2:   b.l far
        ld #0xbad, t3
ret1:   bcc always, fwd3
        ld #0xbad, t3
fwd3:   add #1, t0
        b halt
        .org 0x1000
far:    add #1, t0
        b.l ret1
halt:   b halt
