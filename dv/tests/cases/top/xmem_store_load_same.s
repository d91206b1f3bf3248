; A store and a load of the same external word at distances of 0 to 3 packets, 16 and 32 bits,
; a narrow store into a pair read wide and a wide store read narrow: every load waits for the
; write response of the older store
        .org 0
        lda r1, #0xc400
        ld #0x0101, t0
        st t0, *(#0xc400)
        ld *(#0xc400), t1               ; next packet
        add #1, t0
        st t0, *(#0xc401)
        nop
        ld *(#0xc401), t2               ; one packet between
        add #1, t0
        st t0, *(#0xc402)
        nop
        nop
        ld *(#0xc402), t3               ; two packets between
        add #1, t0
        st t0, *(#0xc403)
        nop
        nop
        nop
        ld *(#0xc403), r2               ; three packets between
        ldl #0x89abcdef, a0
        stl a0, *(#0xc404)
        ldl *(#0xc404), a1              ; wide after wide
        st t0, *(#0xc405)
        ldl *(#0xc404), a2              ; wide after narrow into its high half
        stl a0, *(#0xc406)
        ld *(#0xc407), r3               ; narrow after wide
        ld #0x0202, t1
        st t0, *r1 || add t1, t0
        ld *r1, r4                      ; pointer address
        lda r2, #0xc410
        lda r3, #0xc411
        st t0, *r2 || st t1, *r3        ; two stores of one packet
        ldl *(#0xc410), a3
        lda r3, #0xc410
        st t1, *r2 || st t0, *r3        ; one word twice: the second value is kept
        ld *(#0xc410), r5
        st t2, *r2 || ld *r3, r6        ; a packet reads before it writes
        ld *(#0xc410), r7
halt:   b halt
