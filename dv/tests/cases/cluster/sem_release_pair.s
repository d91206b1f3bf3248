; A semaphore release in the packet of an external store. Core 0 takes SEM[0], writes the next
; record number to the mailbox and then, in one packet, stores the record to the external window
; and frees the semaphore. Core 1 takes SEM[0], and when the mailbox is full it loads the record
; and counts a wrong one in ERRORS. The write responses come 30 cycles after the data and the
; memory changes only when it answers, so a release made before the response lets core 1 load
; the previous record.
; bench: +xmem_latency=1e:1e
; bench: +xmem_write_at_answer=1
; bench: +expect_words=3f00:0,3f01:14,3f02:1,3f10:0
        .equ CORE_ID, 0x8330
        .equ SEM0, 0x8338
        .equ XPAGE, 0x8300
        .equ RECORD, 0xc010             ; window word 0x10 at XPAGE 0x0010
        .equ ERRORS, 0x3f00
        .equ TAKEN, 0x3f01
        .equ DONE1, 0x3f02
        .equ STATE, 0x3f10              ; record number in the mailbox, 0 when empty
        .equ ROUNDS, 20
        ld #0x0010, t0
        st t0, *(#XPAGE)
        ld *(#CORE_ID), t1
        bcc.ne t1, consumer

; PRODUCER, CORE 0
        lda r1, #RECORD
        lda r2, #SEM0
        ld #0, t1                       ; record number
        ld #ROUNDS, t3
give:   ld *(#SEM0), t0
        bcc.eq t0, give
        ld *(#STATE), a0
        bcc.eq a0, empty
        st #0, *(#SEM0)
        b give
empty:  add #1, t1
        st t1, *(#STATE)
        st t1, *r1 || st t0, *r2        ; record and release
        add #-1, t3
        bcc.ne t3, give
wait:   ld *(#DONE1), a0
        bcc.eq a0, wait
halt:   b halt

; CONSUMER, CORE 1
consumer:
        ld #0, a2                       ; errors
        ld #0, a3                       ; records taken
        ld #ROUNDS, t3
take:   ld *(#SEM0), t0
        bcc.eq t0, take
        ld *(#STATE), t1
        bcc.ne t1, full
        st #0, *(#SEM0)
        b take
full:   ld *(#RECORD), a1
        mov t1, a0
        sub a0, a1
        bcc.eq a1, right
        add #1, a2
right:  add #1, a3
        st a3, *(#TAKEN)
        st #0, *(#STATE)
        st #0, *(#SEM0)
        add #-1, t3
        bcc.ne t3, take
        st a2, *(#ERRORS)
        st #1, *(#DONE1)
halt1:  b halt1
