; Packets with two or three reads of the register window: two unit registers, two core
; registers, one of each, 32-bit pairs, and the X, Y and C operands of the MAC forms. XPAGE,
; MPU_LO0 and MPU_HI0 hold distinct values and region 0 stays disabled. Each load reaches its
; own register.
        .equ MPU, 0x8180
        .equ XPAGE, 0x8300
        .equ DATA, 0x0200
        .org 0
        ld #0x1111, t0
        st t0, *(#XPAGE)
        ld #0x2222, t0
        st t0, *(#MPU)
        ld #0x3333, t0
        st t0, *(#MPU + 1)
        lda r1, #XPAGE
        lda r2, #MPU
        ld *r1, t0 || ld *r2, t1        ; 0x1111, 0x2222
        lda r2, #MPU + 1
        ld *r2, t2 || ld *r1, t3        ; 0x3333, 0x1111
        lda r2, #MPU
        lda r3, #MPU + 1
        ld *r2, t0 || ld *r3, t1        ; 0x2222, 0x3333

        ld #0x0abc, t0
        ld #0x0555, t1
        lda r3, #0x800a
        lda r4, #0x8008
        ld *r4, t2 || ld *r3, t3        ; 0x0abc, 0x0555
        ld *r3, t0 || ld *r4, t1        ; t1 and t0 swap
        ld *r3, t2 || ld *r1, t3        ; core then unit
        ld *r1, t2 || ld *r3, t3        ; unit then core

        ldl #0x12345678, a2
        ldl #0x9abcdef0, a3
        lda r5, #0x8004
        lda r6, #0x8006
        ldl *r5, a0 || ldl *r6, a1      ; a2 and a3 through the window
        lda r2, #MPU
        ldl *r2, a0 || ldl *r5, a1      ; MPU_LO0 and MPU_HI0, then a2
        ldl *r6, a2 || ldl *r2, a3

        ; X and C on unit registers
        lda r1, #XPAGE
        ld #MPU, c
        mpy *r1, *c, a0                 ; 0x1111 x 0x2222
        mac *r1, *c, a0
        ; X, Y and C on unit registers
        lda r2, #MPU
        lda r3, #MPU + 1
        ld #XPAGE, c
        mpy2 a0, a1, *r2, *r3, *c
        mac2 a0, a1, *r3, *r2, *c
        ; X, Y and C on core registers
        ld #0x0123, t0
        ld #0x0456, t1
        ld #0x0789, t2
        lda r2, #0x8008
        lda r3, #0x800a
        ld #0x800c, c
        mpy2 a2, a3, *r2, *r3, *c
        ; one of each, and a DTCM word beside two window reads
        lda r4, #DATA
        ld #0x0101, t3
        st t3, *r4
        lda r2, #MPU + 1
        ld #0x800a, c
        mpy2 a0, a1, *r2, *r4, *c
        mpy2 a2, a3, *r4, *r2, *c
        ld #MPU, c
        mac *r3, *c, a1
        mpy *r4, *c, a2
halt:   b halt
