; A packet reads memory word 0xC010 and FIFO word 0xC020 on XPAGE 0, one read at a time. A
; level line rises with the AR handshake of the second read, so the entry flushes the packet after
; its first answer and keeps the answer of the second read. The handler drops the line and
; returns to the packet once that answer has arrived. The replay reads 0xC010 again and must take
; 0xC020 from the kept entry, so the FIFO at AXI 0x4000_0040 is read once.
; bench: +xmem_latency=3c:3c
; bench: +xmem_kept_min=1
; bench: +xfifo=40000040:1:0
; bench: +irq_on_ar=3:40000040:1:0
; bench: +irq_expect=3:1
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
        st #0x1111, *r1
        ld *(#FIRST + 2), t0            ; waits for the store's write response
        st #0x0031, *(#ICFG + 3)        ; enable, level, priority 3
        ei
        ld *r1, t1 || ld *r2, t2
        st t1, *r3+
        st t2, *r3+
        di
halt:   b halt

handler:
        st #1, *(#IRQ_ACK + 3)
        rpt 120
        nop
        reti

        .org VECTORS + 8 * (16 + 3)
        b handler
