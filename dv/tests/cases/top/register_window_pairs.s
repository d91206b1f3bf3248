; 32-bit accesses to unit registers. One stl configures interrupt lines 16 and 17 through an ICFG
; pair, and both are entered later, the higher priority first. An stl to the IPEND pair clears the
; pending edge of line 17 through its high half, so that edge is never entered. XPAGE takes the low
; half of an stl and the word above it ignores the high half. After each load bus error the handler
; reads error-unit pairs with ldl (FE_STATUS with FE_ADDR_LO, FE_ADDR_HI with FE_SYND, CNT_REG with
; CNT_AXI) and clears the capture with an stl to FE_CLEAR. An stl then clears both counters.
; bench: +irq_expect=16:1,17:1
; bench: +xmem_error=40000100:4000010d
        .equ VECTORS, 0x4000
        .equ ICFG, 0x8100
        .equ IPEND0, 0x8140
        .equ FE_STATUS, 0x8200
        .equ FE_ADDR_HI, 0x8202
        .equ FE_CLEAR, 0x8204
        .equ CNT_REG, 0x8214
        .equ XPAGE, 0x8300
        .equ IRQ_RAISE, 0x7fc0          ; bench: bits 5:0 line, bit 6 pulse, bits 15:8 delay
        .equ LOG, 0x0200
        .equ ERR_LOG, 0x0300
        ld #0x7e00, ssp
        ld #VECTORS, vbr
        lda r5, #LOG
        lda r4, #ERR_LOG
        ldl #0x00530033, a0             ; line 16 edge priority 3, line 17 edge priority 5
        stl a0, *(#ICFG + 16)
        st #0x0151, *(#IRQ_RAISE)       ; line 17 pulse while INTM is set
        rpt 30
        nop
        ldl #0x00020000, a1             ; line 17 is bit 1 of IPEND1
        stl a1, *(#IPEND0)
        ei
        ld #0, t0
        rpt 40
        add #1, t0
        di
        st #0x0150, *(#IRQ_RAISE)       ; both lines
        st #0x0151, *(#IRQ_RAISE)
        rpt 30
        nop
        ei
        rpt 60
        add #1, t0
        di

        ldl #0xffff0005, a2
        stl a2, *(#XPAGE)
        ldl *(#XPAGE), a3               ; 0x00000005
        ldl #0x00000000, a2
        stl a2, *(#XPAGE)
        ld #resume1, r7
        ldl *(#0xc082), a0              ; SLVERR on the pair
resume1:
        ld #resume2, r7
        ld *(#0xc080), t1               ; SLVERR
resume2:
        ldl *(#CNT_REG), a3             ; CNT_AXI 2 in the high half
        ldl #0x00000000, a2
        stl a2, *(#CNT_REG)
        ldl *(#CNT_REG), a3
        ldl *(#FE_STATUS), a1
halt:   b halt

slot8:  ldl *(#FE_STATUS), a1
        stl a1, *r4+
        ldl *(#FE_ADDR_HI), a2
        stl a2, *r4+
        ldl *(#CNT_REG), a3
        stl a3, *r4+
        ldl #0xffff0001, a2             ; FE_CLEAR bit 0, nothing at the word above
        stl a2, *(#FE_CLEAR)
        mov r7, reta
        reti

handler16:
        st #16, *r5+
        reti

handler17:
        st #17, *r5+
        reti

        .org VECTORS + 8 * 1
        ld #1, trn1
        b halt
        .org VECTORS + 8 * 2
        ld #2, trn1
        b halt
        .org VECTORS + 8 * 8
        b slot8
        .org VECTORS + 8 * 12
        ld #12, trn1
        b halt
        .org VECTORS + 8 * (16 + 16)
        b handler16
        .org VECTORS + 8 * (16 + 17)
        b handler17
