; Edge interrupts on line 0 land at a different packet of a loop of not-taken and taken ccalls
; on every pass: at a ccall that falls through, at a taken one and its frame push, inside the
; subroutine and at its ret. Each entry returns into the sequence with sp, reta and cfct as the
; ccalls left them, and the handler counts its entries.
; bench: +irq_expect=0:40
        .equ VECTORS, 0x4000
        .equ ICFG, 0x8100
        .equ IRQ_RAISE, 0x7fc0          ; bench: bits 5:0 line, bit 6 pulse, bits 15:8 delay
        .equ COUNT, 0x0100
        .org 0
        ld #0x7e00, ssp
        ld #VECTORS, vbr
        ld #0x7f00, sp
        st #0x0073, *(#ICFG)            ; enable, edge, priority 7
        lda r1, #0x3000
        ld #1, t1
        ld #40, t2
        ld #0x0140, t0                  ; line 0 pulse after 1 cycle, three more on every pass
        ei
loop:   st t0, *(#IRQ_RAISE)
        add #0x0300, t0
        ccall.z t1, bad                 ; not taken
        st t2, *r1+
        ccall.nz t1, sub                ; taken
        ccall.z t1, bad                 ; not taken
        add #1, a0
        ccall.nz t1, sub                ; taken
        ccall.z t1, bad                 ; not taken
        rpt 5
        add #1, a1
        sub #1, t2
        bcc.nz t2, loop
        rpt 200                         ; the last pulse is entered before di
        nop
        di
        mov reta, a2
        mov cfct, t3
        ld *(#COUNT), r6
halt:   b halt

sub:    st sp, *r1+
        add #1, r4
        ret

bad:    ld #0x0bad, t3
        b halt

handler0:
        ld *(#COUNT), r7
        add #1, r7
        st r7, *(#COUNT)
        reti

        .org VECTORS + 8 * 16
        b handler0
