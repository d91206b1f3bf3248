; Line 3 rises while the core sleeps in idle with INTM clear
        .equ DELAY, 0
        .equ VECTORS, 0x4000
        .equ ICFG, 0x8100
        .equ IRQ_RAISE, 0x7fc0          ; bench: bits 5:0 line, bit 6 pulse, bits 15:8 delay
        .equ IRQ_ACK, 0x7f80            ; bench: a write to IRQ_ACK + n drops line n
        ld #0x7e00, ssp
        ld #VECTORS, vbr
        st #0x0071, *(#ICFG + 3)        ; enable, level, priority 7
        ei
        st #((DELAY + 24) * 256 + 3), *(#IRQ_RAISE)
        idle
        add #1, t0
        add #1, t0
        di
halt:   b halt

handler:
        st #1, *(#IRQ_ACK + 3)
        add #1, t3
        reti

        .org VECTORS + 8 * (16 + 3)
        b handler
