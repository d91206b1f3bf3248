; A conditional call taken on the first 4 passes of a loop and not taken on the last 12
        .org 0
        ld #0x7f00, sp
        ld #16, t0
        ld #4, t2
        lda r1, #0x0200
        nop
        nop
loop:   sub #1, t2
        add #1, t1
        st t1, *r1+
        sub #1, t0
call:   ccall.ge t2, func
        nop
        nop
branch: bcc.nz t0, loop
after:  nop
        nop
halt:   b halt
func:   add #1, t3
        ret
