; Design review R2-2 and DR-8, nested: a FIFO A load in the main program is flushed by line 5,
; whose handler enables interrupts and loads FIFO B, which line 6 (higher priority) flushes in
; turn. The line 6 handler loads both FIFOs. Each replay after its reti must take the response
; its own first read got, one kept response per nesting level, and each FIFO must pop once per
; load.
; bench: +xmem_latency=28:30
; bench: +xmem_kept_min=2
; bench: +irq_expect=5:4,6:4
        .equ VECTORS, 0x4000
        .equ ICFG, 0x8100
        .equ XPAGE, 0x8300
        .equ IRQ_RAISE, 0x7fc0          ; bench: bits 5:0 line, bit 6 pulse, bits 15:8 delay
        .equ FIFO_A, 0xc008
        .equ FIFO_B, 0xc00c
        .equ LOG, 0x0a00
        ld #0x7e00, ssp
        ld #VECTORS, vbr
        ld #0x100, t0
        st t0, *(#XPAGE)
        lda r1, #FIFO_A
        lda r4, #LOG
        st #0x0033, *(#ICFG + 5)        ; enable, edge, priority 3
        st #0x0053, *(#ICFG + 6)        ; enable, edge, priority 5
        ei
        ld #0x0445, t1                  ; line 5 pulse after 4 cycles
        rptb 3, pass_end
        st t1, *(#IRQ_RAISE)
        ld *r1, t0                      ; FIFO A, flushed by line 5
pass_end:
        st t0, *r4+
        di
halt:   b halt

handler5:
        st #0x0646, *(#IRQ_RAISE)       ; line 6 pulse after 6 cycles
        ei
        ld *(#FIFO_B), t2               ; flushed by line 6
        st t2, *r4+
        reti

handler6:
        ld *(#FIFO_A), t3
        st t3, *r4+
        ldl *(#FIFO_B), a0
        stl a0, *r4+
        reti

        .org VECTORS + 8 * (16 + 5)
        b handler5
        .org VECTORS + 8 * (16 + 6)
        b handler6
