; A MAC reads its coefficient on port B from one FIFO and its operand on port C from another,
; and a level line that rises with the AR handshake of the operand read flushes it. The replay
; reads the coefficient FIFO again and takes the operand from the kept answer.
; bench: +xmem_latency=3c:3c
; bench: +irq_on_ar=3:40000020:1:20
; bench: +xfifo=40000020:2:0,40000040:3:1
; bench: +irq_expect=3:1
        .equ VECTORS, 0x4000
        .equ ICFG, 0x8100
        ld #0x7e00, ssp
        ld #VECTORS, vbr
        lda r1, #0xc010                 ; AXI 0x4000_0020
        lda r2, #0xc020                 ; AXI 0x4000_0040
        ld #0xc020, c
        st #0x0031, *(#ICFG + 3)        ; enable, level, priority 3
        ei
        mac *r1, *c, a1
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
