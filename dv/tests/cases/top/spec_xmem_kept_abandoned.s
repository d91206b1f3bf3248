; A load flushed by an interrupt while its read is on the bus, whose handler moves reta past the
; load (as a time-out would) and returns after the answer has arrived. The load then runs again
; at the same pc and must read the bus: after a store changes the memory word, after a handler
; changes XPAGE (same offset, other page), and on FIFO A, which must pop a new element.
; bench: +xmem_latency=3c:3c
; bench: +xmem_kept_min=3
; bench: +irq_expect=5:3
        .equ VECTORS, 0x4000
        .equ ICFG, 0x8100
        .equ XPAGE, 0x8300
        .equ IRQ_RAISE, 0x7fc0          ; bench: bits 5:0 line, bit 6 pulse, bits 15:8 delay
        .equ FIFO_A, 0xc008
        .equ LOG, 0x0a00
        ld #0x7e00, ssp
        ld #VECTORS, vbr
        lda r2, #LOG
        st #0x0033, *(#ICFG + 5)        ; enable, edge, priority 3
        ld #0x1845, t1                  ; line 5 pulse 24 cycles after the store

        st #0x1111, *(#0xc010)          ; memory word changed by a store
        lda r1, #0xc010
        ld #changed, r6
        rpt 120
        nop
        ei
        st t1, *(#IRQ_RAISE)
run1:   ld *r1, t0
        st t0, *r2+
        b part2
changed:
        st #0x2222, *(#0xc010)
        b run1

part2:  st #0x3333, *(#0xc020)          ; same offset on XPAGE 0 and 1
        st #1, *(#XPAGE)
        st #0x4444, *(#0xc020)
        st #0, *(#XPAGE)
        lda r1, #0xc020
        ld #paged, r6
        rpt 120
        nop
        st t1, *(#IRQ_RAISE)
run2:   ld *r1, t0
        st t0, *r2+
        b part3
paged:  st #1, *(#XPAGE)
        b run2

part3:  st #0x100, *(#XPAGE)
        lda r1, #FIFO_A
        ld #popped, r6
        rpt 120
        nop
        st t1, *(#IRQ_RAISE)
run3:   ld *r1, t0
        st t0, *r2+
        b done
popped: nop
        b run3

done:   di
        ld *r1, t0                      ; the next element
        st t0, *r2+
        st #0, *(#XPAGE)
halt:   b halt

handler5:
        mov r6, reta
        rpt 120
        nop
        reti

        .org VECTORS + 8 * (16 + 5)
        b handler5
