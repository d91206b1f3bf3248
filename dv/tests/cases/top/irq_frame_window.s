; An edge interrupt on line 5 taken with ssp at 0x8004, so that its frame would lie on the
; register window's words of a0 and a1. An entry frame must lie in the DTCM, so the entry pushes
; nothing and goes to slot 14 without an acknowledge: a0 and a1 keep their values and the line
; stays pending. The slot-14 handler moves ssp into the DTCM and enables interrupts again, and
; the line is then entered once through its own vector.
; bench: +irq_expect=5:1
        .equ VECTORS, 0x4000
        .equ ICFG, 0x8100
        .equ IRQ_RAISE, 0x7fc0          ; bench: bits 5:0 line, bit 6 pulse, bits 15:8 delay
        .equ COUNT, 0x0100
        ld #VECTORS, vbr
        ldl #0x11112222, a0
        ldl #0x33334444, a1
        ld #0x8004, ssp
        st #0x0033, *(#ICFG + 5)        ; enable, edge, priority 3
        ei
        st #0x0445, *(#IRQ_RAISE)       ; line 5 pulse after 4 cycles
        ld #0, t0
        rpt 40
        add #1, t0
        ld #0x0bad, t3                  ; not reached: slot 14 does not return here
halt:   b halt

fallback:
        mov ssp, r2
        mov reta, r3
        mov st1, r4
        mov a0, a2
        mov a1, a3
        ld #0x7e00, ssp
        ei
        ld #0, t1
        rpt 40
        add #1, t1
        di
        ld *(#COUNT), t2
        b halt

handler5:
        mov ssp, r5
        ld *(#COUNT), t2
        add #1, t2
        st t2, *(#COUNT)
        reti

        .org VECTORS + 8 * 14
        b fallback
        .org VECTORS + 8 * (16 + 5)
        b handler5
