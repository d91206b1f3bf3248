; Pairs whose second instruction faults on the MPU after the first stepped a pointer: the packet
; commits nothing, so every pointer is as before it, and the handler skips it. Then the reverse
; order, a denied store in a pair, and a pair whose operands are both allowed
        .equ VECTORS, 0x4000
        .equ MPU, 0x8180
        .data 0x1000
ok:     .word 0x0101, 0x0202, 0x0303, 0x0404
        .data 0x1100
no:     .word 0x0bad, 0x0bad
        .org 0
        ld #0x7e00, ssp
        ld #VECTORS, vbr
        st #0, *(#MPU)                  ; region 0: code
        st #0x0fff, *(#MPU+1)
        st #0, *(#MPU+2)
        st #0x8009, *(#MPU+3)
        st #0x1000, *(#MPU+4)           ; region 1: 0x1000 to 0x10ff read and write
        st #0x10ff, *(#MPU+5)
        st #0, *(#MPU+6)
        st #0xc006, *(#MPU+7)
        st #0x1100, *(#MPU+8)           ; region 2: 0x1100 to 0x11ff write only
        st #0x11ff, *(#MPU+9)
        st #0, *(#MPU+10)
        st #0xc002, *(#MPU+11)
        lda r1, #ok
        lda r2, #no
        lda r3, #ok+2
        ld #1, t0
        isync
        ld #0xc000, st1
        ld *r1+, t1 || ld *r2+, t2      ; second read denied: slot 5
        ld *r2+t0, t2 || ld *r1+, t1    ; first read denied: slot 5
        st t0, *r1+ || st t0, *r3-      ; both allowed
        ld *r1+, t1 || st t1, *r2+      ; store allowed (write only region)
        ld *r1+, t3 || ld *r2-, t2      ; slot 5
        st t0, *r1+ || ld *r2-, t2      ; slot 5 after a store
        ld #0x600d, a0
halt:   b halt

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

; every faulting packet above is six bytes long
        .org 0x4100
skip:   mov reta, a3
        add #6, a3
        mov a3, reta
        reti
stop:   b stop
