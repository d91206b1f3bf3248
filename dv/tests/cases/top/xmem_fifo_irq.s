; Design review R2-2: a FIFO load waits in R for a slow response and an interrupt entry flushes
; it; the handler loads the same FIFO. The replay after reti must take the response of the
; first read, the handler the next element, and the FIFO must pop once per load. Raised at
; eight delays so that entries land before, during and after the wait.
; bench: +xmem_latency=28:30
; bench: +xmem_kept_min=3
; bench: +irq_expect=5:8
        .equ VECTORS, 0x4000
        .equ ICFG, 0x8100
        .equ XPAGE, 0x8300
        .equ IRQ_RAISE, 0x7fc0          ; bench: bits 5:0 line, bit 6 pulse, bits 15:8 delay
        .equ FIFO_A, 0xc008
        .equ MAIN_LOG, 0x0a00
        .equ HANDLER_LOG, 0x0b00
        ld #0x7e00, ssp
        ld #VECTORS, vbr
        ld #0x100, t0
        st t0, *(#XPAGE)
        lda r1, #FIFO_A
        lda r2, #MAIN_LOG
        lda r3, #HANDLER_LOG
        st #0x0033, *(#ICFG + 5)        ; enable, edge, priority 3
        ei
        ld #0x0045, t1                  ; line 5 pulse
        ld #0x0400, t2                  ; delay step of 4 cycles
        rptb 7, pass_end
        st t1, *(#IRQ_RAISE)
        ld *r1, t0                      ; FIFO A
        st t0, *r2+
pass_end:
        add t2, t1
        di
        ld *r1, t0
        st t0, *r2+
halt:   b halt

handler5:
        ld *(#FIFO_A), t3
        st t3, *r3+
        reti

        .org VECTORS + 8 * (16 + 5)
        b handler5
