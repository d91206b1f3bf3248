; Masking by st1.INTM: a pending edge line waits while INTM is set and is entered after ei, after
; st1 writes through ld and through the register window, and around an ei followed by di
; bench: +irq_expect=8:4
        .equ VECTORS, 0x4000
        .equ ICFG, 0x8100
        .equ IRQ_RAISE, 0x7fc0          ; bench: bits 5:0 line, bit 6 pulse, bits 15:8 delay
        .equ ST1_LOW, 0x802c
        .equ COUNT, 0x0100
        ld #0x7e00, ssp
        ld #VECTORS, vbr
        st #0x0013, *(#ICFG + 8)        ; enable, edge, priority 1
        st #0x0148, *(#IRQ_RAISE)       ; masked since reset
        rpt 40
        nop
        ld *(#COUNT), t0                ; still 0
        ei
        rpt 20
        nop
        di
        st #0x0148, *(#IRQ_RAISE)
        rpt 40
        nop
        ld #0x0010, st1                 ; SXMD set, INTM clear
        rpt 20
        nop
        di
        st #0x0148, *(#IRQ_RAISE)
        rpt 40
        nop
        st #0x0000, *(#ST1_LOW)         ; INTM clear through the window
        rpt 20
        nop
        di
        st #0x0148, *(#IRQ_RAISE)
        rpt 40
        nop
        ei
        di                              ; the entry may come between them or after the last ei
        rpt 40
        nop
        ei
        rpt 20
        nop
        di
        ld *(#COUNT), t1
halt:   b halt

handler8:
        ld *(#COUNT), t2
        add #1, t2
        st t2, *(#COUNT)
        reti

        .org VECTORS + 8 * (16 + 8)
        b handler8
