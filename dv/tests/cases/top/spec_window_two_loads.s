; Two register-window loads in one packet, each from its own register: two unit registers
; (XPAGE and MPU region 1, which stays disabled), two core registers, one of each in either
; order, both halves of one wide register, one word twice, and 32-bit pairs. A pair of loads
; that swaps t0 and t1 through the window shows that both reads see the state before the
; packet.
        .equ XPAGE, 0x8300
        .equ MPU1, 0x8184
        .org 0
        st #0x1111, *(#XPAGE)
        st #0x2222, *(#MPU1)
        st #0x3333, *(#MPU1 + 1)
        st #0x4455, *(#MPU1 + 2)
        st #0x0021, *(#MPU1 + 3)        ; attributes only, bit 15 (enable) clear
        ld #0x0abc, t0
        ld #0x0555, t1
        ld #0x1357, trn0
        ld #0x2468, trn1
        ldl #0x89abcdef, a2

        lda r1, #XPAGE
        lda r2, #MPU1
        ld *r1, t2 || ld *r2, t3        ; 0x1111 and 0x2222
        lda r1, #MPU1 + 1
        ld *r2, t2 || ld *r1, t3        ; 0x2222 and 0x3333
        lda r3, #0x8008                 ; t0
        lda r4, #0x800a                 ; t1
        ld *r3, t2 || ld *r4, t3        ; 0x0abc and 0x0555
        lda r5, #0x8026                 ; trn0
        lda r6, #0x8028                 ; trn1
        ld *r6, t2 || ld *r5, t3
        ld *r1, t2 || ld *r5, t3        ; unit, then core
        ld *r6, t2 || ld *r2, t3        ; core, then unit
        lda r7, #0x8004                 ; a2 bits 15:0
        lda r0, #0x8005                 ; a2 bits 31:16
        ld *r0, t2 || ld *r7, t3
        ld *r2, t2 || ld *r2, t3        ; one word twice

        ld *r3, t1 || ld *r4, t0        ; swap t0 and t1
        mov t0, trn0
        mov t1, trn1

        lda r2, #MPU1 + 2
        ld *r2+, t2 || ld *r5+, t3      ; both pointers step
        ld *r2-, t2 || ld *r5-, t3

        lda r1, #MPU1
        lda r3, #0x8004                 ; a2
        ldl *r1, a0 || ldl *r3, a1
        lda r4, #0x8026                 ; trn0 and trn1
        ldl *r4, a0 || ldl *r1, a1
        lda r2, #MPU1 + 2
        ldl *r1, a0 || ldl *r2, a1
        ldl *r3, a3 || ldl *r4, a0
        ldl *r3, a2 || ld *r4, t2       ; 32-bit and 16-bit
        ld *r1, t3 || ldl *r4, a1
halt:   b halt
