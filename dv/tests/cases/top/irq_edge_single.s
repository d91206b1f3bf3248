; One edge interrupt on line 5, raised while an rpt runs, entered exactly once
; bench: +irq_expect=5:1
        .equ VECTORS, 0x4000
        .equ ICFG, 0x8100
        .equ IRQ_RAISE, 0x7fc0          ; bench: bits 5:0 line, bit 6 pulse, bits 15:8 delay
        .equ COUNT, 0x0100
        ld #0x7e00, ssp
        ld #VECTORS, vbr
        st #0x0033, *(#ICFG + 5)        ; enable, edge, priority 3
        ei
        st #0x0445, *(#IRQ_RAISE)       ; line 5 pulse after 4 cycles
        ld #0, t0
        rpt 40
        add #1, t0
        ld #0, t1
        rpt 40
        add #1, t1
        di
        ld *(#COUNT), t3
halt:   b halt

handler5:
        ld *(#COUNT), t2
        add #1, t2
        st t2, *(#COUNT)
        reti

        .org VECTORS + 8 * (16 + 5)
        b handler5
