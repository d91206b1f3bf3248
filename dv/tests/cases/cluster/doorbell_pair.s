; A doorbell ring in the packet of an external store. Core 0 stores record n to the external
; window and rings core 1 in one packet, then waits for the answer. Core 1's handler clears its
; doorbell, loads the record and counts a wrong one in ERRORS. The write responses come 30
; cycles after the data and the memory changes only when it answers, so a ring made before the
; response lets core 1 load the previous record.
; bench: +xmem_latency=1e:1e
; bench: +xmem_write_at_answer=1
; bench: +expect_words=3f00:0,3f01:14,3f02:1,3f03:1
        .equ CORE_ID, 0x8330
        .equ DBELL1, 0x8333
        .equ DBCFG, 0x8146
        .equ XPAGE, 0x8300
        .equ VECTORS, 0x4000
        .equ DOORBELL_SLOT, 80
        .equ RECORD, 0xc010             ; window word 0x10 at XPAGE 0x0010
        .equ ERRORS, 0x3f00
        .equ RUNG, 0x3f01               ; records taken by core 1
        .equ DONE1, 0x3f02
        .equ READY, 0x3f03              ; core 1 takes its doorbell
        .equ ROUNDS, 20
        ld #VECTORS, vbr
        ld #0x0010, t0
        st t0, *(#XPAGE)
        ld *(#CORE_ID), t1
        bcc.ne t1, rung_core

; RINGING CORE 0
        lda r1, #RECORD
        lda r2, #DBELL1
        ld #1, t0
        ld #0, t1                       ; record number
        ld #ROUNDS, t3
ready:  ld *(#READY), t2
        bcc.eq t2, ready
ring:   add #1, t1
        st t1, *r1 || st t0, *r2        ; record and ring
answer: ld *(#RUNG), t2
        sub t1, t2
        bcc.ne t2, answer
        add #-1, t3
        bcc.ne t3, ring
wait:   ld *(#DONE1), t2
        bcc.eq t2, wait
halt:   b halt

; RUNG CORE 1
rung_core:
        ld #0x7d00, ssp
        ld #0x7b00, sp
        st #0x0033, *(#DBCFG)           ; doorbell: enable, edge, priority 3
        ld #0, a2                       ; errors
        ld #0, t0                       ; last record
        ei
        st #1, *(#READY)
taken:  ld *(#RUNG), t1
        add #-ROUNDS, t1
        bcc.ne t1, taken
        di
        st a2, *(#ERRORS)
        st #1, *(#DONE1)
halt1:  b halt1

handler:
        st #0, *(#DBELL1)
        add #1, t0
        ld *(#RECORD), a1
        mov t0, a0
        sub a0, a1
        bcc.eq a1, same
        add #1, a2
same:   ld *(#RUNG), a3
        add #1, a3
        st a3, *(#RUNG)
        reti

        .org VECTORS + 8 * DOORBELL_SLOT
        b handler
