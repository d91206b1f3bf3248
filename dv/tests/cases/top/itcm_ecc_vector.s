; A packet at an ITCM word with an uncorrectable code faults with slot 9, and the first packet
; of the vector slot reads FE_STATUS, before any branch of the handler. The capture and
; CNT_ITCM_U must already hold the word that the faulting packet used.
; bench: +itcm_ecc=2040
        .equ VECTORS, 0x1000
        .equ FE_STATUS, 0x8200
        .equ FE_ADDR_LO, 0x8201
        .equ FE_ADDR_HI, 0x8202
        .equ CNT_ITCM_U, 0x8211
        ld #0x7e00, ssp
        ld #VECTORS, vbr
        b.l 0x2040
halt:   b halt

        .org VECTORS + 8 * 9
        ld *(#FE_STATUS), t0
        b.l ecc

ecc:    ld *(#FE_ADDR_LO), t2
        ld *(#FE_ADDR_HI), t3
        ld *(#CNT_ITCM_U), a0
        b halt
