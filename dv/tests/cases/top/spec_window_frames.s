; Call, ccall and ret frames on the register window, each frame word on its own register: a call
; with sp at 0x8008 (a2 and a3), a taken ccall on trn0 and trn1 (16-bit, so the high words are
; dropped and ret reads them as zero), a ccall on MPU region 1 (disabled by the st1 word), and a
; ret whose frame on a2 and a3 was set by register moves.
        .equ MPU1, 0x8184
        .org 0
        ldl #0x11112222, a2
        ldl #0x33334444, a3
        ld #0x0077, t0
        mov t0, reta
        ld #0x0000, cfct
        ld #1, t1
        ld #0x8008, sp
        call sub
        mov sp, r4
        mov reta, r5
        mov cfct, r6

        ld #0x1357, trn0
        ld #0x2468, trn1
        ld #0x802a, sp
        ccall.nz t1, sub
        mov sp, r4
        mov reta, r5

        ld #0x8188, sp
        ccall.nz t1, sub
        mov sp, r4
        ld *(#MPU1), t2
        ld *(#MPU1 + 1), t3

        ldl #back, a0
        mov a0, reta
        ldl #0x00000055, a2
        ldl #0x00000000, a3
        ld #0x0000, cfct
        ld #0x8004, sp
        ret
        ld #0x0bad, t3
back:   mov sp, r4
        mov reta, r5
        mov cfct, r6
        ld #0x7f00, sp
halt:   b halt

sub:    add #1, r7
        mov a2, a0
        mov a3, a1
        mov trn0, t2
        mov trn1, t3
        ret
