; Two register-window stores in one packet, each to its own register: two unit registers
; (XPAGE and MPU region 1, disabled), two core registers, one of each in either order, and
; 32-bit pairs on unit and core registers. Two stores to one word keep the second
; instruction's value. Single loads read every register back.
        .equ XPAGE, 0x8300
        .equ MPU1, 0x8184
        .equ MPU2, 0x8188
        .org 0
        st #0x1111, *(#XPAGE)
        st #0x2222, *(#MPU1)
        st #0x3333, *(#MPU1 + 1)
        st #0x0021, *(#MPU1 + 3)        ; attributes only, bit 15 (enable) clear
        ld #0x0abc, t2
        ld #0x0555, t3
        ld #0x1357, trn0
        ld #0x2468, trn1

        lda r1, #XPAGE
        lda r2, #MPU1
        st t2, *r1 || st t3, *r2
        ld *r1, t0
        ld *r2, t1
        lda r3, #MPU1 + 1
        st t3, *r2 || st t2, *r3
        ld *r2, t0
        ld *r3, t1
        lda r4, #0x8026                 ; trn0
        lda r5, #0x8028                 ; trn1
        st t2, *r4 || st t3, *r5
        mov trn0, t0
        mov trn1, t1
        ld #0x0123, t2
        st t2, *r5 || st t3, *r2        ; core, then unit
        st t3, *r1 || st t2, *r4        ; unit, then core
        ld *r1, t0
        ld *r2, t1
        mov trn0, r6
        mov trn1, r7

        ld #0x0777, t2
        ld #0x0888, t3
        st t2, *r4 || st t3, *r4        ; one word twice, the second kept
        st t3, *r1 || st t2, *r1
        ld *r1, t0
        mov trn0, t1

        lda r6, #0x8008                 ; t0
        lda r7, #0x800a                 ; t1
        st t1, *r6 || st t0, *r7        ; swap t0 and t1
        st t2, *r6+ || st t3, *r2+      ; both pointers step

        ldl #0x5a5a1234, a0
        ldl #0x0f0f4321, a1
        lda r1, #MPU1
        lda r2, #MPU2
        lda r3, #0x8004                 ; a2
        lda r4, #0x8006                 ; a3
        stl a0, *r1 || stl a1, *r2
        ldl *r1, a2
        ldl *r2, a3
        stl a1, *r3 || stl a0, *r4
        stl a0, *r4 || stl a1, *r1      ; core, then unit
        ldl *r1, a2
        lda r5, #0x8026                 ; trn0 and trn1
        stl a1, *r5 || st t2, *r2       ; 32-bit and 16-bit
        st t3, *r1 || stl a0, *r5
        ldl *r1, a0
        ldl *r2, a1
        ld *(#MPU2 + 3), t0
halt:   b halt
