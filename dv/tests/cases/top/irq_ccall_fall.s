; Edge interrupts raised 0 to 23 cycles after a trigger ahead of a conditional call, which falls
; through in the first loop and is taken in the second, with packets right behind it that read
; and step sp: the takes land with the call in every stage, and sp never keeps the step of a
; call that falls through
; bench: +irq_expect=7:48
        .equ VECTORS, 0x4000
        .equ ICFG, 0x8100
        .equ IRQ_RAISE, 0x7fc0          ; bench: bits 5:0 line, bit 6 pulse, bits 15:8 delay
        .equ COUNT, 0x0100
        ld #0x7e00, ssp
        ld #0x7d00, sp
        ld #VECTORS, vbr
        lda r1, #0x0200
        st #0x0023, *(#ICFG + 7)        ; enable, edge, priority 2
        ld #0x0047, t0                  ; line 7 pulse, delay in bits 15:8
        ld #24, t1
        ld #0, t3
        ei
fall:   st t0, *(#IRQ_RAISE)
        nop
        nop
        nop
        nop
        ccall.nz t3, func               ; falls through
        st t1, *sp(#-1)
        push t1
        ld *sp(#0), t2
        pop a1
        st t2, *r1+
        add #0x0100, t0
        sub #1, t1
        bcc.nz t1, fall
        rpt 30                          ; the last pulse of the first loop comes first
        nop
        ld #0x0047, t0
        ld #24, t1
        ld #1, t3
taken:  st t0, *(#IRQ_RAISE)
        nop
        nop
        nop
        nop
        ccall.nz t3, func               ; taken
        st t1, *sp(#-1)
        push t1
        ld *sp(#0), t2
        pop a1
        st t2, *r1+
        add #0x0100, t0
        sub #1, t1
        bcc.nz t1, taken
        rpt 30
        nop
        di
        mov sp, t2
        ld *(#COUNT), t3
halt:   b halt

func:   add #1, r7
        st r7, *sp(#-1)
        ret

handler7:
        ld *(#COUNT), t2
        add #1, t2
        st t2, *(#COUNT)
        reti

        .org VECTORS + 8 * (16 + 7)
        b handler7
