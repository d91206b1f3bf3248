; A FIFO pair on XPAGE 0 is flushed after its first answer, and the handler moves XPAGE to 1.
; The replay's loads are under another XPAGE, so both go to the FIFOs of page 1 and the kept
; answer is not used. Both elements read on page 0 are lost.
; bench: +xmem_latency=3c:3c
; bench: +irq_on_ar=3:40000040:1:20
; bench: +xfifo=40000020:2:1,40000040:2:1,40008020:1:0,40008040:1:0
; bench: +irq_expect=3:1
        .equ VECTORS, 0x4000
        .equ ICFG, 0x8100
        .equ XPAGE, 0x8300
        ld #0x7e00, ssp
        ld #VECTORS, vbr
        lda r1, #0xc010                 ; AXI 0x4000_0020, 0x4000_8020 on page 1
        lda r2, #0xc020                 ; AXI 0x4000_0040, 0x4000_8040 on page 1
        st #0x0031, *(#ICFG + 3)        ; enable, level, priority 3
        ei
        ld *r1, t1 || ld *r2, t2
        st #0, *(#XPAGE)
        ld *r1, t3                      ; next element of each page 0 FIFO
        ld *r2, t0
        di
halt:   b halt

handler:
        st #1, *(#XPAGE)
        rpt 120
        nop
        reti

        .org VECTORS + 8 * (16 + 3)
        b handler
