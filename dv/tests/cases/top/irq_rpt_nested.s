; Edge interrupts on line 0 land at a different point of an rpt nested in two rptb levels on
; every inner pass, among them the last run of the rpt and the loop-back packets; each returns
; into the loops with their counts intact
; bench: +irq_expect=0:12
        .equ VECTORS, 0x4000
        .equ ICFG, 0x8100
        .equ IRQ_RAISE, 0x7fc0          ; bench: bits 5:0 line, bit 6 pulse, bits 15:8 delay
        .equ COUNT, 0x0100
        .data 0x3600
x:      .word 1, 2, 3, 4, 5, 6, 7, 8
        .org 0
        ld #0x7e00, ssp
        ld #VECTORS, vbr
        st #0x0073, *(#ICFG)            ; enable, edge, priority 7
        ld #8, bk1
        ld #x, bsa1
        lda r1, #x
        ld #3, t2
        ld #0x0140, t0                  ; line 0 pulse after 1 cycle, 2 more every pass
        ei
        rptb 3, outer_end
outer:  add #1, r2
        rptb 2, inner_end
        st t0, *(#IRQ_RAISE)
        add #0x0200, t0
        rpt 15
        mac *r1+%, t2, a0
        add #1, t3
inner_end:
        add #1, a1
        add #1, a2
outer_end:
        add #1, a3
        rpt 40
        nop
        di
        ld *(#COUNT), t1
halt:   b halt

handler0:
        ld *(#COUNT), r6
        add #1, r6
        st r6, *(#COUNT)
        reti

        .org VECTORS + 8 * 16
        b handler0
