; Line 0 and the highest line of the build (IRQ_LINES - 1), edge triggered: first the highest
; line at priority 5 with line 0 at priority 2 arriving during its handler, then both at
; priority 3 pending together under INTM, where line 0 goes first. Vectors, stack and the
; source model's word are placed to fit the smallest TCMs.
; bench: +irq_expect=0:2,last:2
        .equ VECTORS, 0x1000
        .equ ICFG, 0x8100
        .equ LAST, IRQ_LINES - 1
        .equ IRQ_RAISE, DTCM_WORDS - 0x40   ; bench: bits 5:0 line, bit 6 pulse, bits 15:8 delay
        .equ ORDER, 0x0100
        ld #DTCM_WORDS - 0x200, ssp
        ld #VECTORS, vbr
        lda r5, #ORDER
        st #0x0023, *(#ICFG)            ; line 0: enable, edge, priority 2
        st #0x0053, *(#ICFG + LAST)     ; highest line: enable, edge, priority 5
        ei
        st #0x0440 + LAST, *(#IRQ_RAISE)
        st #0x0840, *(#IRQ_RAISE)       ; line 0 a few cycles later
        ld #0, t0
        rpt 60
        add #1, t0

        ; equal priorities, both pending when INTM clears
        di
        st #0x0033, *(#ICFG)
        st #0x0033, *(#ICFG + LAST)
        st #0x0440 + LAST, *(#IRQ_RAISE)
        st #0x0440, *(#IRQ_RAISE)
        ld #0, t1
        rpt 30
        add #1, t1
        ei
        rpt 60
        add #1, t1
        di
        ld *(#ORDER), t2
        ld *(#ORDER + 3), t3
halt:   b halt

handler_low:
        st #0x1000, *r5+
        reti
handler_last:
        st #0x2000 + LAST, *r5+
        reti

        .org VECTORS + 8 * 16
        b handler_low
        .org VECTORS + 8 * (16 + LAST)
        b handler_last
