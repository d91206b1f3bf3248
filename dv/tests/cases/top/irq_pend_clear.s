; IPEND write-1-clear: a cleared edge of line 17 is never entered, a later edge is; the same
; write leaves the level line 18 pending, and a 1 for line 19, which has no edge, changes nothing
; bench: +irq_expect=17:1,18:1,19:0
        .equ VECTORS, 0x4000
        .equ ICFG, 0x8100
        .equ IPEND1, 0x8141             ; lines 16 to 31
        .equ IRQ_RAISE, 0x7fc0          ; bench: bits 5:0 line, bit 6 pulse, bits 15:8 delay
        .equ IRQ_ACK, 0x7f80            ; bench: a write to IRQ_ACK + n drops line n
        .equ LOG, 0x0200
        ld #0x7e00, ssp
        ld #VECTORS, vbr
        lda r5, #LOG
        st #0x0033, *(#ICFG + 17)       ; enable, edge, priority 3
        st #0x0031, *(#ICFG + 18)       ; enable, level, priority 3
        st #0x0033, *(#ICFG + 19)
        st #0x0151, *(#IRQ_RAISE)       ; line 17 pulse
        rpt 30
        nop
        st #0x000e, *(#IPEND1)          ; clears line 17, not the level line 18 (not raised yet)
        ei
        ld #0, t0
        rpt 60
        add #1, t0
        di
        st #0x0151, *(#IRQ_RAISE)       ; line 17 again
        st #0x0112, *(#IRQ_RAISE)       ; line 18 held
        rpt 30
        nop
        st #0x0004, *(#IPEND1)          ; line 18 is level: no effect
        ei
        rpt 60
        add #1, t0
        di
halt:   b halt

handler17:
        st #17, *r5+
        reti

handler18:
        st #1, *(#IRQ_ACK + 18)
        st #18, *r5+
        rpt 11
        nop
        reti

handler19:
        st #19, *r5+
        reti

        .org VECTORS + 8 * (16 + 17)
        b handler17
        .org VECTORS + 8 * (16 + 18)
        b handler18
        .org VECTORS + 8 * (16 + 19)
        b handler19
