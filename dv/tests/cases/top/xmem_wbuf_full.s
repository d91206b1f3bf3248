; The write buffer full: runs of five to ten posted stores of 16 and 32 bits with a slow
; memory, each followed by loads that must wait until every store has its write response,
; stores from a repeated packet, and DTCM work that goes on while the buffer drains
; bench: +xmem_latency=14:28
        .equ XPAGE, 0x8300
        .org 0
        lda r1, #0xc600
        ld #0x0a00, t0
        ld #1, t1
        st t0, *r1+
        add t1, t0
        st t0, *r1+
        add t1, t0
        st t0, *r1+
        add t1, t0
        st t0, *r1+
        add t1, t0
        st t0, *r1+                     ; fifth store: waits for buffer space
        ld *(#0xc600), r2
        ld *(#0xc604), r3
        ldl #0x11112222, a0
        lda r1, #0xc610
        stl a0, *r1+
        stl a1, *r1+
        stl a0, *r1+
        stl a1, *r1+
        stl a0, *r1+
        stl a1, *r1+
        ldl *(#0xc61a), a2              ; behind six wide stores
        lda r1, #0xc620
        rpt 9
        st t0, *r1+                     ; ten stores from one repeated packet
        ld *(#0xc629), r4
        lda r1, #0xc630
        lda r5, #0x0700
        rpt 7
        st t0, *r1+ || st t1, *r5+      ; external and DTCM stores in one packet
        ld *(#0x0705), r6               ; DTCM loads do not wait for the buffer
        add #1, a3
        add #1, a3
        ld #1, t2
        st t2, *(#XPAGE)
        st t0, *(#0xc600)               ; page 1
        st t0, *(#0xc601)
        st t0, *(#0xc602)
        st t0, *(#0xc603)
        st t0, *(#0xc604)
        ld #0, t2
        st t2, *(#XPAGE)                ; ordered behind the buffered stores
        ld *(#0xc600), r7               ; page 0
        ld #1, t2
        st t2, *(#XPAGE)
        ld *(#0xc603), t3               ; page 1
halt:   b halt
