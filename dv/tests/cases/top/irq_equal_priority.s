; Lines 12, 6 and 20 pending at priority 4 while INTM is set: after ei they are entered lowest
; line first. Line 1 (priority 7) rises too but is disabled and never entered.
; bench: +irq_expect=1:0,6:1,12:1,20:1
        .equ VECTORS, 0x4000
        .equ ICFG, 0x8100
        .equ IRQ_RAISE, 0x7fc0          ; bench: bits 5:0 line, bit 6 pulse, bits 15:8 delay
        .equ IRQ_ACK, 0x7f80            ; bench: a write to IRQ_ACK + n drops line n
        .equ LOG, 0x0200
        ld #0x7e00, ssp
        ld #VECTORS, vbr
        lda r5, #LOG
        st #0x0043, *(#ICFG + 6)        ; enable, edge, priority 4
        st #0x0043, *(#ICFG + 12)
        st #0x0041, *(#ICFG + 20)       ; enable, level, priority 4
        st #0x0072, *(#ICFG + 1)        ; edge, priority 7, disabled
        st #0x014c, *(#IRQ_RAISE)       ; line 12 pulse
        st #0x0114, *(#IRQ_RAISE)       ; line 20 held
        st #0x0146, *(#IRQ_RAISE)       ; line 6 pulse
        st #0x0141, *(#IRQ_RAISE)       ; line 1 pulse
        rpt 30
        nop
        ei
        ld #0, t0
        rpt 120
        add #1, t0
        di
halt:   b halt

handler6:
        st #6, *r5+
        reti

handler12:
        st #12, *r5+
        reti

handler20:
        st #1, *(#IRQ_ACK + 20)
        st #20, *r5+
        rpt 11
        nop
        reti

handler1:
        st #1, *r5+
        reti

        .org VECTORS + 8 * (16 + 1)
        b handler1
        .org VECTORS + 8 * (16 + 6)
        b handler6
        .org VECTORS + 8 * (16 + 12)
        b handler12
        .org VECTORS + 8 * (16 + 20)
        b handler20
