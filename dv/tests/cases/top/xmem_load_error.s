; Error responses on external loads: SLVERR on 16- and 32-bit loads, a 32-bit load whose high
; half alone is in the error range, DECERR, a paired packet, a bit operation and MACs whose
; first external read fails, which ends the packet's reads. Each load faults precisely with
; slot 8 and the packet commits nothing; the handler logs FE_STATUS, FE_ADDR and CNT_AXI,
; clears the capture and resumes after the packet. Loads beside the range answer normally.
; bench: +xmem_error=40000100:4000010d
; bench: +xmem_decerr=40000110:40000111
        .equ VECTORS, 0x4000
        .equ LOG, 0x0900
        .equ FE_STATUS, 0x8200
        .equ FE_ADDR_LO, 0x8201
        .equ FE_ADDR_HI, 0x8202
        .equ FE_CLEAR, 0x8204
        .equ CNT_AXI, 0x8215
        ld #0x7e00, ssp
        ld #VECTORS, vbr
        lda r4, #LOG
        ld #0x5555, t0
        ld #resume1, r7
        ld *(#0xc080), t0               ; SLVERR
resume1:
        ld #resume2, r7
        ldl *(#0xc082), a0              ; SLVERR on the pair
resume2:
        ld #resume3, r7
        ldl *(#0xc086), a1              ; only the high half's bytes are beside the range
resume3:
        ld #resume4, r7
        ld *(#0xc088), t1               ; DECERR
resume4:
        lda r1, #0xc081
        ld #3, t2
        ld #resume5, r7
        ld *r1+, t0 || add t2, r5       ; the add and the pointer step are not committed
resume5:
        ld #resume6, r7
        bset #1, *(#0xc080), tc1        ; the read answers SLVERR: no write-back is posted
resume6:
        lda r2, #0xc07e
        ld #0xc080, c
        ld #resume7, r7
        mac *r2, *c, a2                 ; port B reads first and fails, so no read through C
resume7:
        lda r3, #0xc07c
        ld #0x0400, c
        ld #resume8, r7
        mac2 a2, a3, *r1, *r3, *c       ; C fails after the DTCM coefficient, so no read through D
resume8:
        ld *(#0xc07f), t2               ; beside the range
        ld *(#0xc087), t3
        ld *(#CNT_AXI), r0
halt:   b halt

slot8:  ld *(#FE_STATUS), t3
        st t3, *r4+
        ld *(#FE_ADDR_LO), t3
        st t3, *r4+
        ld *(#FE_ADDR_HI), t3
        st t3, *r4+
        ld *(#CNT_AXI), t3
        st t3, *r4+
        st #1, *(#FE_CLEAR)
        add #1, r6
        mov r7, reta
        reti

        .org VECTORS + 8 * 8
        b slot8
        .org VECTORS + 8 * 1
        ld #1, trn1
        b halt
        .org VECTORS + 8 * 2
        ld #2, trn1
        b halt
        .org VECTORS + 8 * 12
        ld #12, trn1
        b halt
