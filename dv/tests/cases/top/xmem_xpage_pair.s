; XPAGE written in the packet that also stores or loads through the window: the store is posted
; and the load issued with the previous page, and the next packet uses the new one
        .equ XPAGE, 0x8300
        .org 0
        lda r5, #XPAGE
        lda r1, #0xca00
        ld #0x1111, t0
        ld #3, t2
        st t0, *r1 || st t2, *r5        ; store on page 0, XPAGE = 3
        st t2, *r1                      ; page 3
        ld #7, t2
        ld *r1, t1 || st t2, *r5        ; load on page 3, XPAGE = 7
        ld *r1, t3                      ; page 7, never written
        st t2, *r5 || ld *r1, r2        ; XPAGE = 7 again, load on page 7
        ld #0, t2
        st t2, *r5
        ld *r1, r3                      ; page 0
        ld #3, t2
        st t2, *r5
        ld *r1, r4                      ; page 3
halt:   b halt
