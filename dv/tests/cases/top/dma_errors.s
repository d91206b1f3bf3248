; The slave answers SLVERR and DECERR while this loop runs. A slave write into the core-register
; window must not reach t0 or t1, whose sums are stored at the end.
        .equ STOP, 0x3f00

        ld #0x0001, t0
        ld #0x0100, t1
loop:   add #3, t0
        add t0, t1
        ld *(#STOP), t3
        bcc.z t3, loop
        st t0, *(#0x3f10)
        st t1, *(#0x3f11)
halt:   b halt
