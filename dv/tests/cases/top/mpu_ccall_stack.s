; A conditional call in user mode while sp points at read-only words: a call that is not taken
; stores no frame, so it runs on, and one that is taken faults with slot 6 and keeps sp
        .equ VECTORS, 0x4000
        .equ MPU, 0x8180
        ld #0x7e00, ssp
        ld #VECTORS, vbr
        st #0, *(#MPU)                  ; region 0: code
        st #0x0fff, *(#MPU+1)
        st #0, *(#MPU+2)
        st #0x8009, *(#MPU+3)
        st #0x6f00, *(#MPU+4)           ; region 1: stack, user read only
        st #0x6fff, *(#MPU+5)
        st #0, *(#MPU+6)
        st #0xc004, *(#MPU+7)
        ld #0x6f80, sp
        ld #1, t0
        isync
        ld #0xc000, st1
        ccall.z t0, sub                 ; not taken: no frame, no fault
        ld #0x0011, t1
        ccall.nz t0, sub                ; taken: the frame is denied, slot 6
        ld #0x600d, a3
halt:   b halt

sub:    ld #0xbad, t3
        ret

        .org VECTORS + 8 * 6
        add #1, r7
        b skip
        .org VECTORS + 8 * 5
        ld #5, trn1
        b stop
        .org VECTORS + 8 * 4
        ld #4, trn1
        b stop

; the faulting call is four bytes long
        .org 0x4100
skip:   mov reta, t2
        add #4, t2
        mov t2, reta
        reti
stop:   b stop
