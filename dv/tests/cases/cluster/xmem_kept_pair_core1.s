; Core 1 runs the FIFO pair of xmem_kept_pair_second while core 0 waits: level line 3, enabled
; at core 1 only, rises with the AR handshake of core 1's second read. The replay reads the
; first FIFO again and takes the second word from the kept answer, so that FIFO is read once.
; bench: +xmem_latency=3c:3c
; bench: +irq_on_ar_core1=3:40000040:1:20
; bench: +xfifo=40000020:3:1,40000040:2:0
        .equ CORE_ID, 0x8330
        .equ VECTORS, 0x4000
        .equ ICFG, 0x8100
        .equ DONE1, 0x3f00
        ld #VECTORS, vbr
        ld *(#CORE_ID), t1
        bcc.eq t1, wait
        ld #0x7d00, ssp
        lda r1, #0xc010                 ; AXI 0x4000_0020
        lda r2, #0xc020                 ; AXI 0x4000_0040
        st #0x0031, *(#ICFG + 3)        ; enable, level, priority 3
        ei
        ld *r1, t1 || ld *r2, t2
        ld *r1, t3                      ; next element of each FIFO
        ld *r2, t0
        di
        st #1, *(#DONE1)
halt1:  b halt1
wait:   ld *(#DONE1), t1
        bcc.eq t1, wait
halt:   b halt

handler:
        rpt 120
        nop
        reti

        .org VECTORS + 8 * (16 + 3)
        b handler
