; Fetch-bus and cache code errors from external program memory. The beat at 0x100200 answers
; SLVERR. A bcc that is not taken until the testbench writes GO makes its alternate fill read
; that beat in every pass without using it, and the taken branch then faults with slot 7. The
; handler returns to a second loop, whose resident lines the testbench upsets in the cache.
; The testbench writes STOP over JTAG when it is done.
; bench: +fetch_error=100200:100207
        .equ STOP, 0x3f00
        .equ GO, 0x3f01
        .equ VECTORS, 0x4000
        .equ ICCTRL, 0x8310
        .equ FAULTS, 0x0100

        ld #0x7e00, ssp
        ld #VECTORS, vbr
        ld #2, t0
        st t0, *(#ICCTRL)               ; cache enable
        ld #0, t1
        b.l first
second: b.l again
halt:   b halt

fetch_fault:
        ld *(#FAULTS), t2
        add #1, t2
        st t2, *(#FAULTS)
        ld #second, reta
        reti

        .org VECTORS + 8 * 7
        b fetch_fault

        .org 0x100000
first:
        add #0x0101, a0
        add #0x0102, a0
        add #0x0103, a0
        add #0x0104, a0
        add #0x0105, a0
        add #0x0106, a0
        add #0x0107, a0
        add #0x0108, a0
        add #0x0109, a0
        add #0x010a, a0
        add #0x010b, a0
        add #0x010c, a0
        add #0x010d, a0
        add #0x010e, a0
        add #0x010f, a0
        ld *(#GO), t1
        bcc.nz t1, bad                  ; taken once GO is written
        b first

        .org 0x100100
again:
        add #0x0201, a1
        add #0x0202, a1
        add #0x0203, a1
        add #0x0204, a1
        add #0x0205, a1
        add #0x0206, a1
        add #0x0207, a1
        add #0x0208, a1
        add #0x0209, a1
        add #0x020a, a1
        add #0x020b, a1
        add #0x020c, a1
        add #0x020d, a1
        add #0x020e, a1
        add #0x020f, a1
        ld *(#STOP), t3
        bcc.z t3, again
        b.l halt

        .org 0x100200
bad:    ld #0xdead, t3                  ; in the beat that answers SLVERR
        b.l halt
