; Design review DR-11: both cores store and load 32-bit values in one shared array of 16 pairs
; in block 1 (banks 2 and 3), at even and at odd addresses, while the DMA host reads the array
; and writes the words above it in the same banks. Every value stored has equal halves, so a
; load that sees half of one store and half of another is torn. Each core counts torn loads in
; TORN + k, and both must finish (no deadlock of the pair grant).
; bench: +dma_traffic=1000:20:1020:20
; bench: +expect_words=3f00:0,3f01:0,3f02:1,3f03:1
        .equ CORE_ID, 0x8330
        .equ ARRAY, 0x1000
        .equ TORN, 0x3f00
        .equ FINISHED, 0x3f02
        .equ PASSES, 48
        ld *(#CORE_ID), t1
        ld #0x0100, t0                  ; value of the next store, halves equal
        lda r2, #TORN
        lda r3, #FINISHED
        ld #0x7c00, sp
        bcc.eq t1, start
        ld #0x7b00, sp
        ld #0x4100, t0
        lda r2, #TORN + 1
        lda r3, #FINISHED + 1
start:  ld #0, a2                       ; torn loads
        ld #PASSES, t3
        lda r1, #ARRAY                  ; store pointer, one pair up per store
        lda r4, #ARRAY + 15             ; load pointer, one word down per load
pass:   mov t0, a0                       ; {value, value}
        sftl a0, #16, a1
        add a0, a1
        stl a1, *r1                     ; even address
        ldl *r4, a3
        call check
        stl a1, *r1(#1)                 ; odd address, the same pair
        aadd #2, r1
        ldl *r4(#1), a3
        call check
        aadd #-1, r4
        add #1, t0
        amov t0, r7
        and #0x000f, r7
        bcc.ne r7, same_round
        lda r1, #ARRAY                  ; wrap both pointers every 16 passes
        lda r4, #ARRAY + 15
same_round:
        add #-1, t3
        bcc.ne t3, pass
        st a2, *r2
        st #1, *r3
        bcc.eq t1, wait
halt1:  b halt1
wait:   ld *(#FINISHED + 1), t2
        bcc.eq t2, wait
halt:   b halt

; a3 holds a loaded pair; a2 counts it when its halves differ
check:  sftl a3, #-16, a0
        sftl a0, #16, a1
        add a0, a1
        sub a3, a1
        bcc.eq a1, whole
        add #1, a2
whole:  mov t0, a0
        sftl a0, #16, a1
        add a0, a1
        ret
