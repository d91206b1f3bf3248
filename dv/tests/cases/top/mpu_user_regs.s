; User access to the MPU registers: no region applies to the MPU block, so a user read faults
; with slot 5 and a user write with slot 6 even inside a data region that grants user read and
; write over the whole register window, and the registers keep their values
        .equ VECTORS, 0x4000
        .equ MPU, 0x8180
        ld #0x7e00, ssp
        ld #VECTORS, vbr
        st #0, *(#MPU)                  ; region 0: code
        st #0x0fff, *(#MPU+1)
        st #0, *(#MPU+2)
        st #0x8009, *(#MPU+3)
        st #0x8000, *(#MPU+4)           ; region 1: the register window, user read and write
        st #0x83ff, *(#MPU+5)
        st #0, *(#MPU+6)
        st #0xc006, *(#MPU+7)
        isync
        ld #0xc000, st1
        ld *(#0x8008), t1               ; t0 through the window: allowed
        ld *(#MPU+1), t0                ; slot 5
        ld *(#MPU+7), t0                ; slot 5
        ld *(#MPU+0x7f), t0             ; last word of the block: slot 5
        ld #0x1111, t3
        st t3, *(#MPU+1)                ; slot 6
        st t3, *(#MPU+7)                ; slot 6
        st t3, *(#MPU+0x20)             ; unlisted word of the block: slot 6
        ldl *(#MPU+4), a0               ; slot 5
        trap
        ld #0x600d, a3
halt:   b halt

        .org VECTORS + 8 * 11           ; supervisor reads the registers back
        ld *(#MPU+1), t0
        ld *(#MPU+7), t2
        reti
        .org VECTORS + 8 * 5
        add #1, r6
        b skip
        .org VECTORS + 8 * 6
        add #1, r7
        b skip
        .org VECTORS + 8 * 3
        ld #3, trn1
        b stop
        .org VECTORS + 8 * 4
        ld #4, trn1
        b stop

; every faulting packet above is five bytes long
        .org 0x4100
skip:   mov reta, a2
        add #5, a2
        mov a2, reta
        reti
stop:   b stop
