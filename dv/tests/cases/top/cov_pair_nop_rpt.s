; Legal pairs with nop first or second and with rpt first, for every unit and port group
        .data 0x1800
d:      .word 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16
        .data 0x2800
h:      .word 0x100, 0x200, 0x300, 0x400
        .org 0
        lda r1, #d
        lda r2, #d+1
        lda r3, #0x1820
        lda r6, #0x1840
        ld #h, c
        ld #2, t0
        ld #3, t1
        ld #4, t2

; nop first
        nop || nop
        nop || add a0, a1
        nop || sfta a1, #1, a2
        nop || mac t0, t1, a0
        nop || mac2 a2, a3, *r1+, *r2+, *c+
        nop || add t0, r4
        nop || bset #1, *r1, tc1
        nop || mov *r1+, *r3+
        nop || lda r5, #0x1830
        nop || ld *r1+, t3
        nop || st t1, *r3+
        nop || mov.reg t0, t2

; nop second
        add a0, a1 || nop
        sfta a2, t0, a3 || nop
        mac *r1+, t0, a0 || nop
        add t1, r4 || nop
        bclr #1, *r1, tc1 || nop
        mov *r2+, *r3+ || nop
        amov r6, r7 || nop
        st t0, *r3+ || nop
        mov.reg t1, t3 || nop

; rpt first: the packet after the pair runs k + 1 times
        rpt 1 || nop
        add #1, a2
        rpt 2 || sftl a0, #-2, a1
        add #1, a2
        rpt 1 || mac t0, t1, a3
        add #1, a2
        rpt 1 || sub t0, r4
        add #1, a2
        rpt 1 || bnot #2, *r2, tc2
        add #1, a2
        rpt 1 || mov *r1+, *r6+
        add #1, a2
        rpt 1 || ld *r2+, t3
        add #1, a2
        rpt 1 || st t2, *r6+
        add #1, a2
        rpt 1 || mov.reg t3, t2
        add #1, a2
halt:   b halt
