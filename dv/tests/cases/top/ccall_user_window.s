; User-mode ccalls whose frame would cover the ssp or the vbr word of the register window. One
; that falls through writes no frame, so it runs on with neither slot 3 nor slot 6. The taken
; one faults with slot 3, which outranks the MPU's slot 6, and keeps sp.
        .equ VECTORS, 0x4000
        .equ MPU, 0x8180
        .org 0
        ld #0x7e00, ssp
        ld #VECTORS, vbr
        ld #1, t0
        st #0, *(#MPU)                  ; region 0: code, supervisor and user execute
        st #0x0fff, *(#MPU+1)
        st #0, *(#MPU+2)
        st #0x8009, *(#MPU+3)
        isync
        ld #0xc000, st1                 ; user mode
        ld #0x8028, sp                  ; frame from 0x8024, its first pair on ssp
        ccall.z t0, bad                 ; not taken
        add #1, r7
        ld #0x8054, sp                  ; frame from 0x8050, its second pair on vbr
        ccall.z t0, bad                 ; not taken
        add #1, r7
        ccall.nz t0, sub                ; slot 3
        ld #0x0bad, t3                  ; never reached
halt:   b halt

sub:    ld #0x0bad, t3
        ret

bad:    ld #0x0bad, t3
        b halt

        .include "fault_vectors.inc"
