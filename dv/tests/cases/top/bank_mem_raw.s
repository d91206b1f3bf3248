; Memory RAW: a load of the word an older store is still writing, at distances 1 to 4, all widths
        .data 0x3200
a:      .word 0x1000, 0x1001, 0x1002, 0x1003, 0x1004, 0x1005, 0x1006, 0x1007
        .org 0
        lda r1, #a
        lda r2, #a
        ld #0x1111, t0
        ld #0x2222, t1
        st t0, *r1
        ld *r2, t2                      ; distance 1
        st t1, *r1
        nop
        ld *r2, t3                      ; distance 2
        st t0, *r1
        nop
        nop
        add *r2, a0                     ; distance 3
        st t1, *r1
        nop
        nop
        nop
        ld *r2, a1                      ; distance 4
        ldl #0x33334444, a2
        stl a2, *r1
        ld *r2(#1), t2                  ; high half of a 32-bit store
        st t0, *r1(#1)
        ldl *r2, a3                     ; 32-bit load over a 16-bit store
        bset #4, *r1, tc1
        ld *r2, t3                      ; after a bit-operation write-back
        bnot #4, *r1, tc1
        bnot #4, *r2, tc2               ; read-modify-write after read-modify-write
        lda r3, #a+2
        mov *r1, *r3
        ld *r3, t0                      ; after a mov write
        st t1, *r3 || st t0, *r3        ; second store of the pair wins
        ld *r3, t1
        ld #a+2, c
        st t2, *r3
        mpy *r1, *c, a0                 ; coefficient read after a store
        st #0x7777, *(#a+4)
        ld *(#a+4), a3
halt:   b halt
