; Dual-MAC reads with one operand denied: X, Y or the coefficient word outside the user's read
; regions faults the packet with slot 5, so no accumulator, flag or pointer (r2, r3, c) changes
        .equ VECTORS, 0x4000
        .equ MPU, 0x8180
        .data 0x1000
x:      .word 0x1000, 0x2000, 0x3000, 0x4000
        .data 0x2000
y:      .word 0x0100, 0x0200, 0x0300, 0x0400
        .data 0x3000
h:      .word 0x0010, 0x0020, 0x0030, 0x0040
        .org 0
        ld #0x7e00, ssp
        ld #VECTORS, vbr
        st #0, *(#MPU)                  ; region 0: code
        st #0x0fff, *(#MPU+1)
        st #0, *(#MPU+2)
        st #0x8009, *(#MPU+3)
        st #0x1000, *(#MPU+4)           ; region 1: x, words 0 to 2
        st #0x1002, *(#MPU+5)
        st #0, *(#MPU+6)
        st #0xc004, *(#MPU+7)
        st #0x2000, *(#MPU+8)           ; region 2: y, words 0 to 1
        st #0x2001, *(#MPU+9)
        st #0, *(#MPU+10)
        st #0xc004, *(#MPU+11)
        st #0x3000, *(#MPU+12)          ; region 3: h, words 0 to 2
        st #0x3002, *(#MPU+13)
        st #0, *(#MPU+14)
        st #0xc004, *(#MPU+15)
        lda r2, #x
        lda r3, #y
        ld #h, c
        isync
        ld #0xc000, st1
        mpy2 a0, a1, *r2+, *r3+, *c+    ; x0, y0, h0
        mac2 a0, a1, *r2+, *r3+, *c+    ; x1, y1, h1
        mac2 a0, a1, *r2+, *r3+, *c+    ; y2 denied: slot 5
        lda r3, #y+1
        mac2 a0, a1, *r2+, *r3-, *c+    ; x2, y1, h2
        lda r2, #x
        mac2 a0, a1, *r2+, *r3, *c      ; h3 denied: slot 5
        ld #h+2, c
        lda r2, #x+3
        mas2 a2, a3, *r2-, *r3+, *c-    ; x3 denied: slot 5
        lda r2, #x+2
        mas2 a2, a3, *r2-, *r3+, *c-    ; x2, y0, h2
        ld #0x600d, t3
halt:   b halt

        .org VECTORS + 8 * 5
        add #1, r6
        b skip
        .org VECTORS + 8 * 4
        ld #4, trn1
        b stop
        .org VECTORS + 8 * 2
        ld #2, trn1
        b stop
        .org VECTORS + 8 * 6
        ld #6, trn1
        b stop

; every faulting packet above is four bytes long
        .org 0x4100
skip:   mov reta, t2
        add #4, t2
        mov t2, reta
        reti
stop:   b stop
