; A register-window load and a store in one packet, in either order: unit and core registers in
; every mix, one register read and written by the packet (the load gets the value before the
; packet), and 32-bit loads and stores on unit and core pairs.
        .equ XPAGE, 0x8300
        .equ MPU1, 0x8184
        .org 0
        st #0x1111, *(#XPAGE)
        st #0x2222, *(#MPU1)
        st #0x3333, *(#MPU1 + 1)
        st #0x0021, *(#MPU1 + 3)        ; attributes only, bit 15 (enable) clear
        ld #0x0abc, t2
        ld #0x0555, t3
        ld #0x1357, trn0
        ld #0x2468, trn1
        ldl #0x89abcdef, a2
        ldl #0x01234567, a3

        lda r1, #XPAGE
        lda r2, #MPU1
        lda r3, #MPU1 + 1
        lda r4, #0x8026                 ; trn0
        lda r5, #0x8028                 ; trn1
        ld *r1, t0 || st t2, *r2        ; unit read, unit write
        st t3, *r3 || ld *r2, t1        ; unit write, unit read
        ld *r4, t0 || st t3, *r5        ; core read, core write
        st t2, *r4 || ld *r5, t1
        ld *r1, t0 || st t2, *r4        ; unit read, core write
        st t3, *r1 || ld *r5, t1        ; unit write, core read
        ld *r2, t0 || st t3, *r1
        ld *r1, t1

        ld #0x0777, t2
        ld *r1, t0 || st t2, *r1        ; one unit register read and written
        st t3, *r2 || ld *r2, t1
        ld *r1, t2
        ld *r2, t3
        ld *r4, t0 || st t3, *r4        ; one core register read and written
        st t2, *r5 || ld *r5, t1
        mov trn0, r6
        mov trn1, r7

        lda r1, #MPU1
        lda r3, #0x8004                 ; a2
        lda r4, #0x8006                 ; a3
        ldl *r1, a0 || stl a3, *r1      ; unit pair read and written
        ldl *r1, a1
        stl a2, *r3 || ldl *r3, a0      ; core pair read and written
        ldl *r4, a1 || stl a0, *r1
        stl a1, *r4 || ldl *r1, a0
        ld *r1, t0 || stl a2, *r3
        ldl *r3, a1 || st t3, *r1
        ldl *r1, a3
halt:   b halt
