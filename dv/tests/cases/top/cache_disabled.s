; External code with the cache disabled (ICCTRL at its reset value): every fetch refills its
; line and nothing is installed, so a loop refetches its body on every pass
        ld #DTCM_WORDS - 0x100, sp
        ld #0x4010, st1                 ; SXMD set
        call.l ext
        add #1, r1
halt:   b halt

        .org 0x100000
ext:    ld #5, t0
        ld #-2, a0
loop:   add #3, a0
        add #1, r2
        sub #1, t0
        bcc.nz t0, loop
        ld #0x7f, a1
        add a0, a1
        ret
