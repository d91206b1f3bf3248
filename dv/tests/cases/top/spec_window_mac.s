; MAC operands on register-window words, each read from its own register: mac with Xmem on
; XPAGE and the coefficient on an MPU register, both on core registers, one of each, and mac2
; with X, Y and C on three unit registers, on three core registers and mixed.
        .equ XPAGE, 0x8300
        .equ MPU1, 0x8184
        .org 0
        st #0x0111, *(#XPAGE)
        st #0x0222, *(#MPU1)
        st #0x0333, *(#MPU1 + 1)
        st #0x0444, *(#MPU1 + 2)
        st #0x0021, *(#MPU1 + 3)        ; attributes only, bit 15 (enable) clear
        ld #0x0abc, t0
        ld #0x0555, t1
        ld #0x0666, t2
        ld #0x0777, t3

        lda r1, #XPAGE
        ld #MPU1, c
        mac *r1, *c, a0                 ; 0x111 x 0x222
        lda r2, #0x8008                 ; t0
        ld #0x800a, c                   ; t1
        mac *r2, *c, a1                 ; 0xabc x 0x555
        mac *r1, *c, a2                 ; unit x core
        ld #MPU1 + 1, c
        mac *r2, *c, a3                 ; core x unit

        lda r1, #XPAGE
        lda r2, #MPU1
        ld #MPU1 + 1, c
        mpy2 a0, a1, *r1, *r2, *c       ; 0x111 x 0x333 and 0x222 x 0x333
        lda r3, #0x800c                 ; t2
        lda r4, #0x800e                 ; t3
        ld #0x800a, c                   ; t1
        mac2 a0, a1, *r3, *r4, *c
        ld #MPU1 + 2, c
        mac2 a2, a3, *r3, *r2, *c       ; core, unit, unit
        lda r5, #0x8008                 ; t0
        ld #0x800c, c                   ; t2
        mas2 a2, a3, *r1, *r5, *c       ; unit, core, core
        lda r2, #MPU1
        ld #MPU1 + 1, c
        mac2 a0, a1, *r2+, *r3+, *c+    ; pointers step
        mac2 a0, a1, *r2+, *r1, *c+
halt:   b halt
