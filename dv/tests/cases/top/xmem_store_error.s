; Error responses on posted stores: a 16-bit store answered SLVERR, a 32-bit store answered
; SLVERR, and a store on XPAGE 0x123 answered DECERR. Each raises the error NMI through
; NMI_STATUS bit 2, counts in CNT_AXI and is captured with kind 5 and FE_ADDR = bits 24:1 of
; its AXI address. The handler logs the registers, clears them and sets a flag that the main
; program polls. Stores behind a failed one are still written.
; bench: +xmem_error=40000300:40000307
; bench: +xmem_decerr=40918000:40918003
        .equ VECTORS, 0x4000
        .equ LOG, 0x0900
        .equ FLAG, 0x08ff
        .equ XPAGE, 0x8300
        .equ FE_STATUS, 0x8200
        .equ FE_ADDR_LO, 0x8201
        .equ FE_ADDR_HI, 0x8202
        .equ FE_CLEAR, 0x8204
        .equ CNT_AXI, 0x8215
        .equ NMI_STATUS, 0x8243
        ld #0x7e00, ssp
        ld #VECTORS, vbr
        lda r4, #LOG
        ld #0x1234, t0
        st t0, *(#0xc17f)
        st t0, *(#0xc180)               ; SLVERR
        st t0, *(#0xc184)               ; behind the failed store
wait1:  ld *(#FLAG), t1
        bcc.z t1, wait1
        st #0, *(#FLAG)
        ldl #0x55667788, a0
        stl a0, *(#0xc182)              ; SLVERR on a pair
        stl a0, *(#0xc186)
wait2:  ld *(#FLAG), t1
        bcc.z t1, wait2
        st #0, *(#FLAG)
        ld #0x123, t2
        st t2, *(#XPAGE)
        st t0, *(#0xc001)               ; DECERR
        ld #0, t2
        st t2, *(#XPAGE)
wait3:  ld *(#FLAG), t1
        bcc.z t1, wait3
        ld *(#0xc17f), r0
        ld *(#0xc184), r1
        ldl *(#0xc186), a1
        ld *(#CNT_AXI), r2
halt:   b halt

nmi:    ld *(#NMI_STATUS), t3
        st t3, *r4+
        ld *(#FE_STATUS), t3
        st t3, *r4+
        ld *(#FE_ADDR_LO), t3
        st t3, *r4+
        ld *(#FE_ADDR_HI), t3
        st t3, *r4+
        ld *(#CNT_AXI), t3
        st t3, *r4+
        st #4, *(#NMI_STATUS)
        st #1, *(#FE_CLEAR)
        st #1, *(#FLAG)
        reti

        .org VECTORS + 8 * 1
        b nmi
        .org VECTORS + 8 * 2
        ld #2, trn1
        b halt
        .org VECTORS + 8 * 8
        ld #8, trn1
        b halt
        .org VECTORS + 8 * 12
        ld #12, trn1
        b halt
