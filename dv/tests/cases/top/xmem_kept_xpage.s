; A level line flushes a load at window word 0xC010 while its read on XPAGE 0 is on the bus,
; so the answer 0x1111 is kept. The handler moves XPAGE to 1, where that word holds 0x3333,
; and returns to the load. The replay's load is under another XPAGE, so it must read 0x3333
; from the bus.
; bench: +xmem_latency=3c:3c
; bench: +xmem_kept_min=1
; bench: +irq_expect=3:1
        .equ VECTORS, 0x4000
        .equ ICFG, 0x8100
        .equ XPAGE, 0x8300
        .equ IRQ_RAISE, 0x7fc0          ; bench: bits 5:0 line, bit 6 pulse, bits 15:8 delay
        .equ IRQ_ACK, 0x7f80            ; bench: a write to IRQ_ACK + n drops line n
        .equ WORD, 0xc010
        ld #0x7e00, ssp
        ld #VECTORS, vbr
        lda r1, #WORD
        st #1, *(#XPAGE)
        st #0x3333, *r1
        st #0, *(#XPAGE)
        st #0x1111, *r1
        ld *(#WORD + 2), t0             ; waits for the stores' write responses
        st #0x0031, *(#ICFG + 3)        ; enable, level, priority 3
        ei
        st #(8 * 256 + 3), *(#IRQ_RAISE)
        ld *r1, t1
        di
halt:   b halt

handler:
        st #1, *(#IRQ_ACK + 3)
        rpt 99
        nop
        st #1, *(#XPAGE)
        reti

        .org VECTORS + 8 * (16 + 3)
        b handler
