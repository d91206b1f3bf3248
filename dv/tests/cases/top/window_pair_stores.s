; Packets with two stores into the register window, or a load and a store: two unit registers,
; two core registers, one of each, both halves of one accumulator, halves of two accumulators,
; and 32-bit pairs. Single loads read every register back.
        .equ MPU, 0x8180
        .equ XPAGE, 0x8300
        .org 0
        ld #0x1111, t0
        st t0, *(#XPAGE)
        ld #0x2468, t2
        ld #0x1357, t3
        lda r4, #MPU
        lda r5, #MPU + 1
        st t2, *r4 || st t3, *r5        ; MPU_LO0 and MPU_HI0
        ld *(#MPU), t0
        ld *(#MPU + 1), t1
        lda r4, #0x8026
        lda r5, #0x8028
        st t2, *r4 || st t3, *r5        ; trn0 and trn1
        ld #0x0aaa, t2
        lda r4, #MPU + 5
        lda r5, #0x8026
        st t2, *r4 || st t3, *r5        ; MPU_HI1 and trn0
        st t3, *r5 || st t2, *r4
        ld *(#MPU + 5), t0

        ldl #0x91223344, a0
        ldl #0x55667788, a1
        ldl #0x99aabbcc, a2
        lda r4, #0x8000
        lda r5, #0x8001
        st t2, *r4 || st t3, *r5        ; both halves of a0
        lda r4, #0x8002
        lda r5, #0x8005
        st t2, *r4 || st t3, *r5        ; a1 low, a2 high
        st t3, *r5 || st t2, *r4
        lda r4, #0x8000
        st t2, *r4 || st t3, *r4        ; one word twice, the second is kept

        ldl #0x0bad1234, a3
        lda r4, #0x8004
        lda r5, #MPU
        stl a3, *r4 || stl a1, *r5      ; a2 and the MPU_LO0 pair
        ldl *r5, a0
        lda r4, #MPU + 4
        stl a0, *r5 || stl a3, *r4      ; region 0 and region 1 pairs
        ldl *r4, a1
        ldl *r5, a0
        lda r4, #0x8006
        lda r5, #0x8000
        stl a1, *r4 || stl a0, *r5      ; a3 and a0

        ; a load and a store of one packet
        lda r1, #XPAGE
        lda r4, #MPU
        ld #0x4321, t3
        ld *r1, t0 || st t3, *r4
        st t0, *r4 || ld *r4, t1        ; the load sees the value before the packet
        lda r5, #0x800e                 ; t3
        lda r6, #0x800c                 ; t2
        ld *r5, t2 || st t1, *r6        ; both name t2: the store is kept
        ld *r4, t2 || st t0, *r5
        ld *r4, t0
halt:   b halt
