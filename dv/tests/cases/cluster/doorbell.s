; Doorbells. Each core enables its doorbell line (edge, priority 3) and rings the other core 8
; times, each time waiting until the other core's handler has answered. A handler clears its own
; doorbell, counts the ring and answers with the count, so every ring is entered exactly once.
; bench: +expect_words=3f00:8,3f01:8
        .equ CORE_ID, 0x8330
        .equ DBELL, 0x8332              ; DBELL[k] at DBELL + k
        .equ DBCFG, 0x8146
        .equ VECTORS, 0x4000
        .equ DOORBELL_SLOT, 80
        .equ COUNT, 0x3f00              ; rings taken by core k at COUNT + k
        .equ ANSWER, 0x3f10             ; answer of core k at ANSWER + k
        .equ RINGS, 8
        ld #VECTORS, vbr
        ld *(#CORE_ID), t1
        bcc.ne t1, setup1
        ld #0x7e00, ssp
        lda r2, #COUNT                  ; own count and answer
        lda r3, #ANSWER
        lda r4, #DBELL + 1              ; the other core's doorbell and answer
        lda r5, #ANSWER + 1
        lda r6, #DBELL
        b setup
setup1: ld #0x7d00, ssp
        lda r2, #COUNT + 1
        lda r3, #ANSWER + 1
        lda r4, #DBELL
        lda r5, #ANSWER
        lda r6, #DBELL + 1
setup:  st #0x0033, *(#DBCFG)           ; enable, edge, priority 3
        ei
        ld #1, t0                       ; ring number
        ld #RINGS, t3
ring:   st #1, *r4
answered:
        ld *r5, t2
        sub t0, t2
        bcc.ne t2, answered
        add #1, t0
        add #-1, t3
        bcc.ne t3, ring
taken:  ld *r2, t2                      ; wait for the other core's rings
        add #-RINGS, t2
        bcc.ne t2, taken
        di
        ld *(#CORE_ID), t1
        bcc.eq t1, wait
        st #1, *(#ANSWER + 8)
halt1:  b halt1
wait:   ld *(#ANSWER + 8), t1
        bcc.eq t1, wait
halt:   b halt

handler:
        st #0, *r6                      ; clear the own doorbell
        ld *r2, a1
        add #1, a1
        st a1, *r2
        st a1, *r3
        reti

        .org VECTORS + 8 * DOORBELL_SLOT
        b handler
