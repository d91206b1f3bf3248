; DR-8 for the write buffer: an interrupt rises while a packet waits in W for buffer space
; behind four posted stores to a slow memory. The entry must flush the waiting packet and
; enter within the latency bound; the packet posts its store once, after reti.
; bench: +xmem_latency=28:30
; bench: +irq_expect=5:3
        .equ VECTORS, 0x4000
        .equ ICFG, 0x8100
        .equ IRQ_RAISE, 0x7fc0          ; bench: bits 5:0 line, bit 6 pulse, bits 15:8 delay
        .equ COUNT, 0x0100
        ld #0x7e00, ssp
        ld #VECTORS, vbr
        st #0x0033, *(#ICFG + 5)        ; enable, edge, priority 3
        ei
        lda r1, #0xcb00
        ld #0x0100, t0
        ld #0x0a45, t1                  ; line 5 pulse, first after 10 cycles
        ld #0x1400, t2                  ; 20 cycles more each pass
        rptb 2, pass_end
        st t1, *(#IRQ_RAISE)
        st t0, *r1+
        st t0, *r1+
        st t0, *r1+
        st t0, *r1+
        st t0, *r1+                     ; waits in W for buffer space
        st t0, *r1+
pass_end:
        add t2, t1
        di
        ld *(#0xcb00), t3
        ld *(#COUNT), r2
halt:   b halt

handler5:
        ld *(#COUNT), t3
        add #1, t3
        st t3, *(#COUNT)
        reti

        .org VECTORS + 8 * (16 + 5)
        b handler5
