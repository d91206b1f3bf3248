; Packet semantics: every read sees the state before the packet, two stores to one word keep the second
        .data 0x1900
d:      .word 0x1111, 0x2222, 0x3333, 0x4444
        .org 0
        lda r1, #d
        lda r2, #d+2
        ld #0xaaaa, t0
        ld #0xbbbb, t1
        st t0, *r1 || st t1, *r1               ; d = 0xbbbb
        st t1, *r2 || st t0, *r2               ; d+2 = 0xaaaa
        ld *r1+, t2 || st t2, *r1              ; st uses r1 and t2 from before the packet
        ld *r1, t0 || st t0, *r2               ; st stores the old t0
        mov *r1+, *r2+ || ld *r2, t3           ; ld reads d+2 before the mov writes it
        ldl *(#0x1900), a0
        ldl *(#0x1902), a1
        add a0, a1 || mov.reg a1, a0           ; mov copies a1 from before the add
halt:   b halt
