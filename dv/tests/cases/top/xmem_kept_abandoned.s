; A level line flushes a load of a device word while its read is on the bus, so the answer
; 0x1111 is kept. The handler gives up on the load, as a time-out would: it returns past it
; after the answer has arrived. The word then becomes 0x2222 and the loop runs the same load
; again, which is no replay and must read 0x2222 from the bus.
; bench: +xmem_latency=3c:3c
; bench: +xmem_kept_min=1
; bench: +irq_expect=3:1
        .equ VECTORS, 0x4000
        .equ ICFG, 0x8100
        .equ IRQ_RAISE, 0x7fc0          ; bench: bits 5:0 line, bit 6 pulse, bits 15:8 delay
        .equ IRQ_ACK, 0x7f80            ; bench: a write to IRQ_ACK + n drops line n
        .equ WORD, 0xc010
        .equ LOG, 0x0a00
        ld #0x7e00, ssp
        ld #VECTORS, vbr
        lda r1, #WORD
        lda r2, #LOG
        st #0x1111, *r1
        ld *(#WORD + 2), t0             ; waits for the store's write response
        st #0x0031, *(#ICFG + 3)        ; enable, level, priority 3
        ei
        ld #1, t3
        st #(8 * 256 + 3), *(#IRQ_RAISE)
again:  ld *r1, t1
after:  st t1, *r2+
        st #0x2222, *r1
        sub #1, t3
        bcc.ge t3, again
        di
halt:   b halt

handler:
        st #1, *(#IRQ_ACK + 3)
        rpt 99
        nop
        ld #after, reta
        reti

        .org VECTORS + 8 * (16 + 3)
        b handler
