; Window loads and stores from external code, so refills (ID 0) and loads (ID 1) wait for the
; bus together: first with the cache disabled, where every fetch refills, then enabled
        .equ ICCTRL, 0x8310
        ld #0x7f00, sp
        call.l ext
        ld #2, t0
        st t0, *(#ICCTRL)               ; cache enable
        call.l ext
        call.l ext
halt:   b halt

        .org 0x100000
ext:    lda r1, #0xc900
        ld #4, t0
loop:   ld *r1, t1
        add #1, t1
        st t1, *r1+
        ldl *r1, a0
        add #1, a0
        stl a0, *r1+
        sub #1, t0
        bcc.nz t0, loop
        ld *(#0xc900), t2
        ret
