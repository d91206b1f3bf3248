; Fetch from the ITCM in almost every cycle while DMA and debug write and read ITCM words that
; no packet runs. The loop body is too long for the queue to keep and its packets average five
; bytes, more than one fetch word a cycle, so fetch keeps asking. The testbench writes STOP over
; JTAG when it is done.
        .equ STOP, 0x3f00
        .equ OUT, 0x0100

        ld #0, t0
loop:
        add #0x0101, t0
        st #0x1111, *(#OUT + 0)
        add #0x0202, t0
        st #0x2222, *(#OUT + 1)
        add #0x0303, t0
        st #0x3333, *(#OUT + 2)
        add #0x0404, t0
        st #0x4444, *(#OUT + 3)
        add #0x0505, t0
        st #0x5555, *(#OUT + 4)
        add #0x0606, t0
        st #0x6666, *(#OUT + 5)
        add #0x0707, t0
        st #0x7777, *(#OUT + 6)
        add #0x0808, t0
        st #0x8888, *(#OUT + 7)
        add #0x0909, t0
        st #0x9999, *(#OUT + 8)
        add #0x0a0a, t0
        st #0xaaaa, *(#OUT + 9)
        ld *(#STOP), t3
        bcc.z t3, loop
halt:   b halt
