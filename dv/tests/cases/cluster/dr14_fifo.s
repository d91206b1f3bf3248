; Design review DR-14: both cores read FIFO A of the device, each flushed by interrupts while its
; load waits for a slow response. Core 0 serves line 5 and core 1 line 6, each raised by its own
; core at eight delays so that entries land before, during and after the wait, and each handler
; loads the FIFO too. A kept answer belongs to the core whose load was flushed, so every
; element the device pops must be taken by exactly one load of one core.
; bench: +xmem_latency=28:30
; bench: +xmem_kept_min=3
; bench: +irq_expect=5:8
        .equ CORE_ID, 0x8330
        .equ VECTORS, 0x4000
        .equ ICFG, 0x8100
        .equ XPAGE, 0x8300
        .equ IRQ_RAISE, 0x7fc0          ; bench: bits 5:0 line, bit 6 pulse, bits 15:8 delay
        .equ FIFO_A, 0xc008
        .equ DONE1, 0x3f00
        ld #VECTORS, vbr
        ld #0x100, t0
        st t0, *(#XPAGE)
        lda r1, #FIFO_A
        ld *(#CORE_ID), t1
        bcc.ne t1, setup1
        ld #0x7e00, ssp
        lda r2, #0x0a00                 ; main log
        lda r3, #0x0b00                 ; handler log
        st #0x0033, *(#ICFG + 5)        ; enable, edge, priority 3
        ld #0x0045, t1                  ; line 5 pulse
        b run
setup1: ld #0x7d00, ssp
        lda r2, #0x0c00
        lda r3, #0x0d00
        st #0x0033, *(#ICFG + 6)
        ld #0x0046, t1                  ; line 6 pulse
run:    ei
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
        ld *(#CORE_ID), t1
        bcc.eq t1, wait
        st #1, *(#DONE1)
halt1:  b halt1
wait:   ld *(#DONE1), t1
        bcc.eq t1, wait
halt:   b halt

handler:
        ld *(#FIFO_A), t3
        st t3, *r3+
        reti

        .org VECTORS + 8 * (16 + 5)
        b handler
        .org VECTORS + 8 * (16 + 6)
        b handler
