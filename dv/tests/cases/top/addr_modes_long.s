; Smem modes 8 to 12 (k16 forms) on every long opcode 0x40 to 0x48 and 0x51
        .data 0x1300
d:      .word 0x1001, 0x1002, 0x1003, 0x1004, 0x1005, 0x1006, 0x1007, 0x1008
        .org 0
        lda r1, #d
        ld #0x1400, sp
        ld *r1(#3), t0                  ; mode 8
        ld *+r1(#2), t1                 ; mode 9, r1 = d+2
        ld *r1+(#-1), t2                ; mode 10, r1 = d+1
        ld *(#d+7), t3                  ; mode 11
        ld *sp(#-0x100), a0             ; mode 12, address 0x1300
        ldh *r1(#1), a1
        st t3, *r1(#0x100)
        st t2, *+r1(#0x101)
        st t1, *r1+(#1)
        st t0, *(#0x1410)
        st a0, *sp(#0x11)
        sth a1, *r1(#0x10), #-1
        lda r1, #d+1
        ldl *r1(#1), a2
        stl a2, *sp(#0x20)
        add *r1(#2), a2
        sub2 *sp(#-0x0fe), a3
        mac *r1(#3), t0, a2
        btst #0, *(#d), tc1
        bset #4, *r1+(#2), tc2
        bnot #12, *sp(#0x11), tc1
        st #0x7777, *sp(#0x30)
        st #0x8888, *+r1(#-2)
        st #0x9999, *(#0x1431)
halt:   b halt
