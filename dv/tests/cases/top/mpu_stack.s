; User stack accesses under the MPU: call, push, pop and ret inside a read-write stack region run,
; a call or push whose frame reaches a read-only word faults with slot 6, and a ret or pop from a
; write-only word faults with slot 5. sp is as before every faulting packet
        .equ VECTORS, 0x4000
        .equ MPU, 0x8180
        ld #0x7e00, ssp
        ld #VECTORS, vbr
        st #0, *(#MPU)                  ; region 0: code
        st #0x0fff, *(#MPU+1)
        st #0, *(#MPU+2)
        st #0x8009, *(#MPU+3)
        st #0x6f00, *(#MPU+4)           ; region 1: stack, read and write
        st #0x6f7f, *(#MPU+5)
        st #0, *(#MPU+6)
        st #0xc006, *(#MPU+7)
        st #0x6e00, *(#MPU+8)           ; region 2: read only below it
        st #0x6eff, *(#MPU+9)
        st #0, *(#MPU+10)
        st #0xc004, *(#MPU+11)
        st #0x6f80, *(#MPU+12)          ; region 3: write only above it
        st #0x6fff, *(#MPU+13)
        st #0, *(#MPU+14)
        st #0xc002, *(#MPU+15)
        ld #0x6f80, sp
        ld #0x0123, t0
        isync
        ld #0xc000, st1
        call sub                        ; frame at 0x6f7c
        push t0
        pop t1
        ld #0x6f02, sp
        ld #2, t3
        push a0                         ; 0x6f00 and 0x6f01
        push t0                         ; 0x6eff: slot 6
        ld #3, t3
        call sub                        ; frame from 0x6efc: slot 6
        ld #0x6f7e, sp
        ld #2, t3
        pop a1                          ; 0x6f7e and 0x6f7f
        pop t1                          ; 0x6f80: slot 5
        ld #0x6f7e, sp
        ld #1, t3
        ret                             ; frame to 0x6f81: slot 5
        ld #0x600d, a3
halt:   b halt

sub:    add #1, t0
        ret

        .org VECTORS + 8 * 5
        add #1, r6
        b skip
        .org VECTORS + 8 * 6
        add #1, r7
        b skip
        .org VECTORS + 8 * 4
        ld #4, trn1
        b stop
        .org VECTORS + 8 * 2
        ld #2, trn1
        b stop

; t3 holds the length of the packet that faults
        .org 0x4100
skip:   mov reta, t2
        add t3, t2
        mov t2, reta
        reti
stop:   b stop
