; rst_ni in the middle of debug commands. The program starts again after every reset and only
; stores values it computes from constants, so each run writes the same words. The testbench
; writes STOP over JTAG when it is done.
        .equ STOP, 0x3f00
        .equ OUT, 0x1400

loop:   lda r1, #OUT
        ld #0x0707, t1
        rptb 15, fill_end
        st t1, *r1+
fill_end:
        add #0x0111, t1
        ld *(#STOP), t3
        bcc.z t3, loop
halt:   b halt
