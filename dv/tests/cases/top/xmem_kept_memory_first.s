; A pair whose first load reads an external memory word and whose second reads a FIFO is
; flushed by a level line that rises with the FIFO read's AR handshake. The replay reads the
; memory word again and takes the FIFO word from the kept answer.
; bench: +xmem_latency=3c:3c
; bench: +irq_on_ar=3:40000040:1:20
; bench: +xfifo=40000040:2:0
; bench: +irq_expect=3:1
        .equ VECTORS, 0x4000
        .equ ICFG, 0x8100
        ld #0x7e00, ssp
        ld #VECTORS, vbr
        lda r1, #0xc100                 ; AXI 0x4000_0200, memory
        lda r2, #0xc020                 ; AXI 0x4000_0040, FIFO
        st #0x1234, *r1
        st #0x0031, *(#ICFG + 3)        ; enable, level, priority 3
        ei
        ld *r1, t1 || ld *r2, t2
        ld *r2, t0                      ; next FIFO element
        di
halt:   b halt

handler:
        rpt 120
        nop
        reti

        .org VECTORS + 8 * (16 + 3)
        b handler
