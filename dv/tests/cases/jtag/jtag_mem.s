; Debug reads and writes DTCM words, ITCM words and unit registers while this loop keeps the
; DTCM and the register bus busy. The testbench writes STOP over JTAG when it is done.
        .equ STOP, 0x3f00
        .equ TABLE, 0x1000
        .equ SUMS, 0x1100
        .equ RING, 0x1200               ; 32 words stored round and round

        lda r2, #RING
        ld #32, bk2
        ld #RING, bsa2
        ld #0x0101, t1
loop:   lda r1, #TABLE
        ld #0, a0
        rptb 15, sum_end
        add *r1+, a0
sum_end:
        st t1, *r2+%
        add #0x0203, t1
        ld *(#0x8008), t2               ; t0 through the window
        add t2, t1
        stl a0, *(#SUMS)
        st t1, *(#SUMS+2)
        ld *(#STOP), t3
        bcc.z t3, loop
halt:   b halt

        .data TABLE
        .word 0x0011, 0x0022, 0x0033, 0x0044, 0x0055, 0x0066, 0x0077, 0x0088
        .word 0x1001, 0x2002, 0x3003, 0x4004, 0x5005, 0x6006, 0x7007, 0x8008
