; External code with the cache enabled: a straight run across several lines, then a counted
; loop whose body crosses a line boundary, and back to the ITCM
        .equ ICCTRL, 0x8310
        ld #2, t0
        st t0, *(ICCTRL)                ; cache enable
        b.l ext
halt:   b halt

        .org 0x100000
ext:    ld #0x11, a0
        add #1, a0
        ld #0x22, a1
        add a0, a1
        ld #3, t1
        add #5, t1
        ld #0x1234, a2
        sub #0x34, a2
        mov a2, t2
        add a2, a3
        ld #7, r1
        add #2, r1
        add a1, a0
        ld #0x55, t3
        add #1, t3
        ld #12, t0
loop:   add #3, a3
        add #1, r2
        add a0, a1
        sub #1, t0
        bcc.nz t0, loop
        add #1, r3
        b.l halt
