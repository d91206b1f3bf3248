; A taken ccall with sp at 0x8004 pushes its frame on the register window's words of a0 and a1:
; reta to bits 31:0 of a0, cfct and st1 to bits 31:0 of a1, as window stores do. ret reads the
; four words back. A ccall that is not taken at the same sp leaves a0 and a1 as they were.
        .org 0
        ld #1, t0
        ldl #0x00123456, a2
        mov a2, reta
        ld #0x0077, cfct
        ldl #0x11112222, a0
        ldl #0x33334444, a1
        ld #0x8004, sp
        ccall.z t0, bad                 ; not taken
        mov a0, a3
        ccall.nz t0, sub
        mov sp, r4
        mov a0, a2
        mov a1, a3
        mov reta, a0
        mov cfct, t3
halt:   b halt

sub:    add #1, r7
        mov a0, a2
        mov a1, a3
        ret

bad:    ld #0x0bad, t3
        b halt
