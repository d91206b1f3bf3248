; A packet reads FIFO words 0xC010 and 0xC020 on XPAGE 0, one read at a time. Line 3 rises
; with the AR handshake of the read of 0xC020, so its entry keeps that answer at level 3. The
; replay reads 0xC010 again, and line 4 rises with the handshake of that read, so the replay is
; flushed again and keeps the answer of 0xC010 at level 4. The second replay must take both
; words from the kept entries, so the FIFO at AXI 0x4000_0020 is read twice, losing its first
; element, and the FIFO at AXI 0x4000_0040 once.
; bench: +xmem_latency=3c:3c
; bench: +xmem_kept_min=2
; bench: +xfifo=40000020:2:1,40000040:1:0
; bench: +irq_on_ar=3:40000040:1:0,4:40000020:2:0
; bench: +irq_expect=3:1,4:1
        .equ VECTORS, 0x4000
        .equ ICFG, 0x8100
        .equ IRQ_ACK, 0x7f80            ; bench: a write to IRQ_ACK + n drops line n
        .equ FIRST, 0xc010
        .equ SECOND, 0xc020
        .equ LOG, 0x0a00
        ld #0x7e00, ssp
        ld #VECTORS, vbr
        lda r1, #FIRST
        lda r2, #SECOND
        lda r3, #LOG
        st #0x0031, *(#ICFG + 3)        ; enable, level, priority 3
        st #0x0041, *(#ICFG + 4)        ; enable, level, priority 4
        ei
        ld *r1, t1 || ld *r2, t2
        st t1, *r3+
        st t2, *r3+
        di
halt:   b halt

handler3:
        st #1, *(#IRQ_ACK + 3)
        rpt 120
        nop
        reti

handler4:
        st #1, *(#IRQ_ACK + 4)
        rpt 120
        nop
        reti

        .org VECTORS + 8 * (16 + 3)
        b handler3
        .org VECTORS + 8 * (16 + 4)
        b handler4
