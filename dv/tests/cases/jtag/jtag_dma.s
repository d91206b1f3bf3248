; The core reads one bank in every cycle it can while a DMA burst and debug accesses go to
; the same bank. The testbench writes STOP over JTAG when both are done.
        .equ STOP, 0x3f00
        .equ HOT, 0x2010                ; even bank of the bank pair that DMA and debug use
        .equ SUMS, 0x3f10

        lda r1, #HOT
        ld #0, a1
loop:   rpt 31
        add *r1, a1
        ld *(#STOP), t3
        bcc.z t3, loop
        stl a1, *(#SUMS)
halt:   b halt

        .data HOT
        .word 0x0003
