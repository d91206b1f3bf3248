; idle with INTM set: the core sleeps until level line 4 rises, then continues after idle
; without an entry; the line, still high, is entered after ei
; bench: +irq_expect=4:1
        .equ VECTORS, 0x4000
        .equ ICFG, 0x8100
        .equ IRQ_RAISE, 0x7fc0          ; bench: bits 5:0 line, bit 6 pulse, bits 15:8 delay
        .equ IRQ_ACK, 0x7f80            ; bench: a write to IRQ_ACK + n drops line n
        .equ LOG, 0x0200
        ld #0x7e00, ssp
        ld #VECTORS, vbr
        lda r5, #LOG
        st #0x0011, *(#ICFG + 4)        ; enable, level, priority 1
        st #0x3004, *(#IRQ_RAISE)       ; line 4 held from 48 cycles on
        idle
        st #0x00a0, *r5+                ; after idle, before the entry
        rpt 20
        nop
        ei
        rpt 30
        nop
        di
halt:   b halt

handler4:
        st #1, *(#IRQ_ACK + 4)
        st #4, *r5+
        rpt 11
        nop
        reti

        .org VECTORS + 8 * (16 + 4)
        b handler4
