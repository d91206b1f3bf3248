; DMA reads and clears the error unit's and the scrubber's registers while this loop uses the
; register bus for core registers. The testbench writes STOP when it is done.
        .equ STOP, 0x3f00

        ld #0x0101, t0
        ld #0, a0
loop:   ld *(#0x8008), t1               ; t0 through the window
        add #0x0203, t0
        st t1, *(#0x800a)               ; t1 through the window
        ld *(#0x800a), t2
        add t2, t0
        st t0, *(#0x8000)               ; a0 low half
        ld *(#STOP), t3
        bcc.z t3, loop
        stl a0, *(#0x3f10)
halt:   b halt
