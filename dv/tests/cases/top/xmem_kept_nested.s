; The handler of a level line that flushed a FIFO pair after its first answer loads a third
; FIFO with interrupts enabled, and a higher line that rises with that read's AR handshake
; flushes the handler's load. Each replay takes its own kept answer after its own reti: the
; handler's load at depth 1, then the pair's second word at depth 0.
; bench: +xmem_latency=3c:3c
; bench: +irq_on_ar=3:40000040:1:20,5:40000080:1:20
; bench: +xfifo=40000020:3:1,40000040:2:0,40000080:2:0
; bench: +irq_expect=3:1,5:1
        .equ VECTORS, 0x4000
        .equ ICFG, 0x8100
        ld #0x7e00, ssp
        ld #VECTORS, vbr
        lda r1, #0xc010                 ; AXI 0x4000_0020
        lda r2, #0xc020                 ; AXI 0x4000_0040
        lda r4, #0xc040                 ; AXI 0x4000_0080
        st #0x0031, *(#ICFG + 3)        ; enable, level, priority 3
        st #0x0051, *(#ICFG + 5)        ; enable, level, priority 5
        ei
        ld *r1, t1 || ld *r2, t2
        ld *r1, t3                      ; next element of each FIFO
        ld *r2, t0
        ld *r4, a1
        di
halt:   b halt

handler3:
        ei
        ld *r4, a0
        rpt 120
        nop
        reti

handler5:
        rpt 100
        nop
        reti

        .org VECTORS + 8 * (16 + 3)
        b handler3
        .org VECTORS + 8 * (16 + 5)
        b handler5
