; A checksum loop that the TAP tests run beside: IDCODE, BYPASS, unknown instructions and
; trst_ni, none of which may disturb the core. The testbench writes STOP over JTAG.
        .equ STOP, 0x3f00
        .equ TABLE, 0x1000
        .equ SUMS, 0x1100

        ld #0x0101, t1
loop:   lda r1, #TABLE
        ld #0, a0
        rptb 15, sum_end
sum_end:
        add *r1+, a0
        add #0x0203, t1
        stl a0, *(#SUMS)
        st t1, *(#SUMS+2)
        ld *(#STOP), t3
        bcc.z t3, loop
halt:   b halt

        .data TABLE
        .word 0x0011, 0x0022, 0x0033, 0x0044, 0x0055, 0x0066, 0x0077, 0x0088
        .word 0x1001, 0x2002, 0x3003, 0x4004, 0x5005, 0x6006, 0x7007, 0x8008
