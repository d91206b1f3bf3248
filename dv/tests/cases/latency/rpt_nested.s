; Line 3 rises in and around an rpt nested in two rptb levels, also on its last run
        .equ DELAY, 0
        .equ VECTORS, 0x4000
        .equ ICFG, 0x8100
        .equ IRQ_RAISE, 0x7fc0          ; bench: bits 5:0 line, bit 6 pulse, bits 15:8 delay
        .equ IRQ_ACK, 0x7f80            ; bench: a write to IRQ_ACK + n drops line n
        .data 0x3600
x:      .word 1, 2, 3, 4, 5, 6, 7, 8
        .org 0
        ld #8, bk1
        ld #x, bsa1
        lda r1, #x
        ld #3, t2
        ld #0x7e00, ssp
        ld #VECTORS, vbr
        st #0x0071, *(#ICFG + 3)        ; enable, level, priority 7
        ei
        st #(DELAY * 256 + 3), *(#IRQ_RAISE)
        rptb 1, outer_end
outer:  add #1, r2
        rptb 1, inner_end
        add #1, t1
rpt_pc: rpt 7
        mac *r1+%, t2, a0
after:  add #1, a2
inner_end:
        add #1, a1
outer_end:
        add #1, a3
        rpt 20
        nop
        di
halt:   b halt

handler:
        st #1, *(#IRQ_ACK + 3)
        add #1, t3
        reti

        .org VECTORS + 8 * (16 + 3)
        b handler
