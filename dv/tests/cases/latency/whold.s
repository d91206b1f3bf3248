; Line 3 rises while packets of two stores on one bank keep W two cycles each, and DMA
; writes to the same banks take forced cycles from W
        .equ DELAY, 0
        .equ VECTORS, 0x4000
        .equ ICFG, 0x8100
        .equ IRQ_RAISE, 0x7fc0          ; bench: bits 5:0 line, bit 6 pulse, bits 15:8 delay
        .equ IRQ_ACK, 0x7f80            ; bench: a write to IRQ_ACK + n drops line n
        ld #0x7e00, ssp
        ld #VECTORS, vbr
        st #0x0071, *(#ICFG + 3)        ; enable, level, priority 7
        lda r1, #0x1000
        lda r3, #0x1040
        lda r5, #0x0200
        ei
        st #(DELAY * 256 + 3), *(#IRQ_RAISE)
        st t0, *r1+ || st t1, *r3+      ; one bank
        st t0, *r1+ || st t1, *r3+
        st t0, *r1+ || st t1, *r3+
        st t0, *r1+ || st t1, *r3+
        st t0, *r1+ || st t1, *r3+
        st t0, *r1+ || st t1, *r3+
        st t0, *r1+ || st t1, *r3+
        st t0, *r1+ || st t1, *r3+
        st t0, *r1+ || st t1, *r3+
        st t0, *r1+ || st t1, *r3+
        st t0, *r1+ || st t1, *r3+
        st t0, *r1+ || st t1, *r3+
        st t0, *r1+ || st t1, *r3+
        st t0, *r1+ || st t1, *r3+
        st t0, *r1+ || st t1, *r3+
        st t0, *r1+ || st t1, *r3+
        st t0, *r1+ || st t1, *r3+
        st t0, *r1+ || st t1, *r3+
        st t0, *r1+ || st t1, *r3+
        st t0, *r1+ || st t1, *r3+
        st t0, *r1+ || st t1, *r3+
        st t0, *r1+ || st t1, *r3+
        st t0, *r1+ || st t1, *r3+
        st t0, *r1+ || st t1, *r3+
        st t0, *r1+ || st t1, *r3+
        st t0, *r1+ || st t1, *r3+
        st t0, *r1+ || st t1, *r3+
        st t0, *r1+ || st t1, *r3+
        st t0, *r1+ || st t1, *r3+
        st t0, *r1+ || st t1, *r3+
        st t0, *r1+ || st t1, *r3+
        st t0, *r1+ || st t1, *r3+
        st t0, *r1+ || st t1, *r3+
        st t0, *r1+ || st t1, *r3+
        st t0, *r1+ || st t1, *r3+
        st t0, *r1+ || st t1, *r3+
        st t0, *r1+ || st t1, *r3+
        st t0, *r1+ || st t1, *r3+
        st t0, *r1+ || st t1, *r3+
        st t0, *r1+ || st t1, *r3+
        st t0, *r1+ || st t1, *r3+
        st t0, *r1+ || st t1, *r3+
        st t0, *r1+ || st t1, *r3+
        st t0, *r1+ || st t1, *r3+
        st t0, *r1+ || st t1, *r3+
        st t0, *r1+ || st t1, *r3+
        st t0, *r1+ || st t1, *r3+
        st t0, *r1+ || st t1, *r3+
        rpt 255                         ; the bench's model takes the DMA writes
        nop
        rpt 255
        nop
        di
halt:   b halt

handler:
        st #1, *(#IRQ_ACK + 3)
        add #1, t3
        reti

        .org VECTORS + 8 * (16 + 3)
        b handler
