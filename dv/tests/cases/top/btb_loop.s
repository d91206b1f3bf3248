; A backward conditional branch taken 16 times: once the BTB has learned it, the taken branch
; costs no cycle (the testbench measures this from the trace, see the README)
        ld #16, t0
        lda r1, #0x0200
loop:   add #1, t1
        st t1, *r1+
        sub #1, t0
        bcc.nz t0, loop                 ; predicted
halt:   b halt
