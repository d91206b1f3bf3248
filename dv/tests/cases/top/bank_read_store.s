; A read in AC1 against a store in W on the same bank, at distances 1 to 5, and two stores on one bank
        .data 0x3100
a:      .word 0x0100, 0x0101, 0x0102, 0x0103, 0x0104, 0x0105, 0x0106, 0x0107
        .word 0x0108, 0x0109, 0x010a, 0x010b, 0x010c, 0x010d, 0x010e, 0x010f
        .org 0
        lda r1, #a
        lda r2, #a+8
        ld #0x5555, t0
        st t0, *r1+                     ; even bank
        ld *r2, t1                      ; distance 1, same bank
        st t0, *r1+
        nop
        ld *r2, t1                      ; distance 2
        st t0, *r1+
        nop
        nop
        ld *r2, t1                      ; distance 3
        st t0, *r1+
        nop
        nop
        nop
        ld *r2, t1                      ; distance 4
        st t0, *r1+
        nop
        nop
        nop
        nop
        ld *r2+, t1                     ; distance 5
        lda r3, #a+10
        st t0, *r1+ || st t1, *r3+      ; two stores in one even bank
        ld *r2, t2 || ld *r3, t3
        stl a0, *r1+ || st t0, *r3      ; 32-bit store and a store in the even bank
        ld *r2+, t2
        rpt 4
        st t0, *r2+                     ; alternating banks
        mac *r2-, t0, a1
halt:   b halt
