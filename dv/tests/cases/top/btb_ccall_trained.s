; A conditional call taken on every pass but the last, so the BTB learns it as taken and is
; wrong on the last pass: the packets after the call must then come from the sequential path
        ld #0x7f00, sp
        lda r1, #0x0100
        ld #6, t0
loop:   mov t0, a0
        sub #1, a0
        ccall.nz a0, func               ; taken while t0 > 1
        ld #0x55, t2
        st t2, *r1+
        sub #1, t0
        bcc.nz t0, loop
        st t3, *r1+
halt:   b halt
func:   add #1, t3
        st t3, *r1+
        ret
