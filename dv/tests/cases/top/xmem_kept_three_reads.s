; A dual MAC reads three FIFOs, its coefficient on port B, then Xmem on C and Ymem on D, and a
; level line that rises with the AR handshake of the Ymem read flushes it. Only that read is
; kept, so the replay reads the coefficient and Xmem FIFOs again.
; bench: +xmem_latency=3c:3c
; bench: +irq_on_ar=3:40000040:1:20
; bench: +xfifo=40000020:3:1,40000040:2:0,40000060:3:1
; bench: +irq_expect=3:1
        .equ VECTORS, 0x4000
        .equ ICFG, 0x8100
        ld #0x7e00, ssp
        ld #VECTORS, vbr
        lda r1, #0xc010                 ; AXI 0x4000_0020
        lda r2, #0xc020                 ; AXI 0x4000_0040
        lda r3, #0xc030                 ; AXI 0x4000_0060
        ld #0xc030, c
        st #0x0031, *(#ICFG + 3)        ; enable, level, priority 3
        ei
        mac2 a0, a1, *r1, *r2, *c
        ld *r1, t3                      ; next element of each FIFO
        ld *r2, t0
        ld *r3, t1
        di
halt:   b halt

handler:
        rpt 120
        nop
        reti

        .org VECTORS + 8 * (16 + 3)
        b handler
