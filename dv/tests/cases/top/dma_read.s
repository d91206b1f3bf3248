; DMA reads the DTCM, the ITCM and the error unit's registers in bursts of every form while this
; loop keeps storing to AREA. The testbench writes STOP when its reads are done.
        .equ AREA, 0x1000               ; 64 words, circular through r1
        .equ STOP, 0x3f00

        lda r1, #AREA
        ld #64, bk1
        ld #AREA, bsa1
        lda r2, #AREA+32
        ld #64, bk2
        ld #AREA, bsa2
        ld #0x1234, t1
        ld #0, a0

loop:   st t1, *r1+%
        add #0x0b1d, t1
        add *r2+%, a0
        st t1, *r1+% || mov a0, a1
        stl a1, *r2+%
        ld *(#STOP), t3
        bcc.z t3, loop
halt:   b halt
