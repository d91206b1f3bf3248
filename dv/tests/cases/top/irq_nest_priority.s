; Nesting by priority: line 3 (priority 2) lets line 9 (priority 5) in; inside line 9, line 4
; (priority 2) and line 10 (priority 5) wait; line 10 nests in line 3 when line 9 returns, and
; line 4 is entered only after line 3 returns. The handlers log their order.
; bench: +irq_expect=3:1,4:1,9:1,10:1
        .equ VECTORS, 0x4000
        .equ ICFG, 0x8100
        .equ IRQ_RAISE, 0x7fc0          ; bench: bits 5:0 line, bit 6 pulse, bits 15:8 delay
        .equ LOG, 0x0200
        ld #0x7e00, ssp
        ld #VECTORS, vbr
        lda r5, #LOG
        st #0x0023, *(#ICFG + 3)        ; enable, edge, priority 2
        st #0x0023, *(#ICFG + 4)
        st #0x0053, *(#ICFG + 9)        ; priority 5
        st #0x0053, *(#ICFG + 10)
        ei
        st #0x0243, *(#IRQ_RAISE)       ; line 3 pulse after 2 cycles
        ld #0, t0
        rpt 200
        add #1, t0
        di
halt:   b halt

handler3:
        st #3, *r5+
        ei
        st #0x0249, *(#IRQ_RAISE)       ; line 9 pulse
        rpt 60
        nop
        di
        st #0x1003, *r5+
        reti

handler9:
        st #9, *r5+
        ei
        st #0x0244, *(#IRQ_RAISE)       ; line 4 pulse
        st #0x024a, *(#IRQ_RAISE)       ; line 10 pulse
        rpt 60
        nop
        di
        st #0x1009, *r5+
        reti

handler4:
        st #4, *r5+
        reti

handler10:
        st #10, *r5+
        reti

        .org VECTORS + 8 * (16 + 3)
        b handler3
        .org VECTORS + 8 * (16 + 4)
        b handler4
        .org VECTORS + 8 * (16 + 9)
        b handler9
        .org VECTORS + 8 * (16 + 10)
        b handler10
