; A pair straddles the end of the user program region: the first instruction and the first byte
; of the second lie in the last allowed fetch word and the rest in the next, so the lowest denied
; byte faults the whole packet (slot 4) and the first instruction's pointer step and load do not
; happen
        .equ VECTORS, 0x4000
        .equ MPU, 0x8180
        .data 0x1000
d:      .word 0x1234, 0x5678
        .org 0
        ld #0x7e00, ssp
        ld #VECTORS, vbr
        st #0, *(#MPU)                  ; region 0: code up to the first byte of the second instruction
        st #pair+3, *(#MPU+1)
        st #0, *(#MPU+2)
        st #0x8009, *(#MPU+3)
        st #0x1000, *(#MPU+4)           ; region 1: user data
        st #0x10ff, *(#MPU+5)
        st #0, *(#MPU+6)
        st #0xc006, *(#MPU+7)
        lda r1, #d
        isync
        ld #0xc000, st1
        ld *r1+, t0
        .align 4
pair:   ld *r1+, t1 || mov t0, t2       ; bytes pair+3 to pair+5, the last two denied
        ld #0xbad, t3
halt:   b halt

        .org VECTORS + 8 * 4
        mov reta, a3
        b stop
stop:   b stop
