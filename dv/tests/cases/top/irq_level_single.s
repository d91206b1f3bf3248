; One level interrupt on line 2, held until its handler acknowledges it, entered exactly once
; bench: +irq_expect=2:1
        .equ VECTORS, 0x4000
        .equ ICFG, 0x8100
        .equ IRQ_RAISE, 0x7fc0          ; bench: bits 5:0 line, bit 6 pulse, bits 15:8 delay
        .equ IRQ_ACK, 0x7f80            ; bench: a write to IRQ_ACK + n drops line n
        .equ COUNT, 0x0100
        ld #0x7e00, ssp
        ld #VECTORS, vbr
        st #0x0051, *(#ICFG + 2)        ; enable, level, priority 5
        ei
        st #0x0202, *(#IRQ_RAISE)       ; line 2 held from 2 cycles on
        ld #0, t0
        rpt 60
        add #1, t0
        di
        ld *(#COUNT), t3
halt:   b halt

; The line falls a few cycles after the acknowledge, so the handler runs on before its reti
handler2:
        st #1, *(#IRQ_ACK + 2)
        ld *(#COUNT), t2
        add #1, t2
        st t2, *(#COUNT)
        rpt 11
        nop
        reti

        .org VECTORS + 8 * (16 + 2)
        b handler2
