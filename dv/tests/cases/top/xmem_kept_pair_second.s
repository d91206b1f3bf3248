; A pair of FIFO loads is flushed by a level line that rises with the AR handshake of its
; second read. The replay reads the first FIFO again, which loses the element of the flushed
; read, and takes the second word from the kept answer, so that FIFO is read once.
; bench: +xmem_latency=3c:3c
; bench: +irq_on_ar=3:40000040:1:20
; bench: +xfifo=40000020:3:1,40000040:2:0
; bench: +irq_expect=3:1
        .equ VECTORS, 0x4000
        .equ ICFG, 0x8100
        ld #0x7e00, ssp
        ld #VECTORS, vbr
        lda r1, #0xc010                 ; AXI 0x4000_0020
        lda r2, #0xc020                 ; AXI 0x4000_0040
        st #0x0031, *(#ICFG + 3)        ; enable, level, priority 3
        ei
        ld *r1, t1 || ld *r2, t2
        ld *r1, t3                      ; next element of each FIFO
        ld *r2, t0
        di
halt:   b halt

handler:
        rpt 120
        nop
        reti

        .org VECTORS + 8 * (16 + 3)
        b handler
