; A taken ccall with sp at 2 and at 3: the frame is 0xfffe, 0xffff, 0x0000 and 0x0001, so reta
; goes to the top pair of the external window on XPAGE 0 and cfct and st1 to the first DTCM
; pair, and ret reads both pairs back. sp ends at 0 and again at 4 after ret.
        .org 0
        ld #1, t0
        ldl #0x00123456, a2
        mov a2, reta
        ld #0x0077, cfct
        ld #0x0002, sp
        ccall.nz t0, sub
        mov sp, r4
        ld *(#0x0000), t1
        ld *(#0x0001), t2
        ldl *(#0xfffe), a1
        ld #0x0003, sp
        ccall.nz t0, sub
        mov sp, r5
        mov reta, a0
        mov cfct, t3
halt:   b halt

sub:    add #1, r7
        mov sp, r6
        ret
