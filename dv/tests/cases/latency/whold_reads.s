; As whold, with a DTCM read in every packet, so that AC1, AC2 and R read while W holds
        .equ DELAY, 0
        .equ VECTORS, 0x4000
        .equ ICFG, 0x8100
        .equ IRQ_RAISE, 0x7fc0          ; bench: bits 5:0 line, bit 6 pulse, bits 15:8 delay
        .equ IRQ_ACK, 0x7f80            ; bench: a write to IRQ_ACK + n drops line n
        .data 0x0200
source: .word 0x0300, 0x0301, 0x0302, 0x0303, 0x0304, 0x0305, 0x0306, 0x0307
        .word 0x0308, 0x0309, 0x030a, 0x030b, 0x030c, 0x030d, 0x030e, 0x030f
        .word 0x0310, 0x0311, 0x0312, 0x0313, 0x0314, 0x0315, 0x0316, 0x0317
        .word 0x0318, 0x0319, 0x031a, 0x031b, 0x031c, 0x031d, 0x031e, 0x031f
        .word 0x0320, 0x0321, 0x0322, 0x0323, 0x0324, 0x0325, 0x0326, 0x0327
        .word 0x0328, 0x0329, 0x032a, 0x032b, 0x032c, 0x032d, 0x032e, 0x032f
        .org 0
        ld #0x7e00, ssp
        ld #VECTORS, vbr
        st #0x0071, *(#ICFG + 3)        ; enable, level, priority 7
        lda r1, #0x1000
        lda r3, #0x1040
        lda r5, #source
        ei
        st #(DELAY * 256 + 3), *(#IRQ_RAISE)
        mov *r5+, *r1+ || st t1, *r3+   ; read, then two writes on one bank
        mov *r5+, *r1+ || st t1, *r3+
        mov *r5+, *r1+ || st t1, *r3+
        mov *r5+, *r1+ || st t1, *r3+
        mov *r5+, *r1+ || st t1, *r3+
        mov *r5+, *r1+ || st t1, *r3+
        mov *r5+, *r1+ || st t1, *r3+
        mov *r5+, *r1+ || st t1, *r3+
        mov *r5+, *r1+ || st t1, *r3+
        mov *r5+, *r1+ || st t1, *r3+
        mov *r5+, *r1+ || st t1, *r3+
        mov *r5+, *r1+ || st t1, *r3+
        mov *r5+, *r1+ || st t1, *r3+
        mov *r5+, *r1+ || st t1, *r3+
        mov *r5+, *r1+ || st t1, *r3+
        mov *r5+, *r1+ || st t1, *r3+
        mov *r5+, *r1+ || st t1, *r3+
        mov *r5+, *r1+ || st t1, *r3+
        mov *r5+, *r1+ || st t1, *r3+
        mov *r5+, *r1+ || st t1, *r3+
        mov *r5+, *r1+ || st t1, *r3+
        mov *r5+, *r1+ || st t1, *r3+
        mov *r5+, *r1+ || st t1, *r3+
        mov *r5+, *r1+ || st t1, *r3+
        mov *r5+, *r1+ || st t1, *r3+
        mov *r5+, *r1+ || st t1, *r3+
        mov *r5+, *r1+ || st t1, *r3+
        mov *r5+, *r1+ || st t1, *r3+
        mov *r5+, *r1+ || st t1, *r3+
        mov *r5+, *r1+ || st t1, *r3+
        mov *r5+, *r1+ || st t1, *r3+
        mov *r5+, *r1+ || st t1, *r3+
        mov *r5+, *r1+ || st t1, *r3+
        mov *r5+, *r1+ || st t1, *r3+
        mov *r5+, *r1+ || st t1, *r3+
        mov *r5+, *r1+ || st t1, *r3+
        mov *r5+, *r1+ || st t1, *r3+
        mov *r5+, *r1+ || st t1, *r3+
        mov *r5+, *r1+ || st t1, *r3+
        mov *r5+, *r1+ || st t1, *r3+
        mov *r5+, *r1+ || st t1, *r3+
        mov *r5+, *r1+ || st t1, *r3+
        mov *r5+, *r1+ || st t1, *r3+
        mov *r5+, *r1+ || st t1, *r3+
        mov *r5+, *r1+ || st t1, *r3+
        mov *r5+, *r1+ || st t1, *r3+
        mov *r5+, *r1+ || st t1, *r3+
        mov *r5+, *r1+ || st t1, *r3+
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
