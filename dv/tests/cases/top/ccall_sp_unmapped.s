; ccalls that are not taken while the frame they would push lies outside every data region, in
; whole (sp at 0xa000) and in half (sp at 0xc002, frame from 0xbffe into the external window).
; A ccall that is not taken pushes no frame and makes no data access, so neither faults, while
; the taken ccall behind them faults with slot 12 and keeps sp, reta and cfct.
        .equ VECTORS, 0x4000
        .org 0
        ld #0x7e00, ssp
        ld #VECTORS, vbr
        ld #1, t0
        ldl #0x00123456, a2
        mov a2, reta
        ld #0x0077, cfct
        ld #0xa000, sp
        ccall.z t0, bad                 ; not taken
        add #1, r7
        ld #0xc002, sp
        ccall.z t0, bad                 ; not taken
        add #1, r7
        ccall.nz t0, sub                ; slot 12
        ld #0x0bad, t3                  ; never reached
halt:   b halt

sub:    ld #0x0bad, t3
        ret

bad:    ld #0x0bad, t3
        b halt

        .include "fault_vectors.inc"
