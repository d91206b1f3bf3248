; Design review DR-12: records passed from core 1 to core 0 through slow external memory. First
; under SEM[1]: core 1 writes a record of eight words to the window, marks the mailbox full in
; the DTCM and frees the semaphore; core 0 takes the semaphore, reads the record and empties
; the mailbox. Then by doorbell: core 1 writes a record and rings core 0, whose handler reads it
; and answers. The write responses come late, so a semaphore or doorbell write that overtook
; the record's stores would let core 0 read stale words. Core 0 counts them in ERRORS.
; bench: +xmem_latency=2:60
; bench: +expect_words=3f00:0,3f01:10,3f02:8
        .equ CORE_ID, 0x8330
        .equ DBELL0, 0x8332
        .equ SEM1, 0x8339
        .equ DBCFG, 0x8146
        .equ XPAGE, 0x8300
        .equ VECTORS, 0x4000
        .equ DOORBELL_SLOT, 80
        .equ RECORD, 0xc000             ; window word 0 at XPAGE 0x0010
        .equ STATE, 0x3f10              ; record number in the mailbox, 0 when empty
        .equ ERRORS, 0x3f00
        .equ TAKEN, 0x3f01              ; records taken under the semaphore
        .equ RUNG, 0x3f02               ; records taken by doorbell
        .equ RECORDS, 16
        .equ RINGS, 8
        ld #VECTORS, vbr
        ld #0x0010, t0
        st t0, *(#XPAGE)
        ld *(#CORE_ID), t1
        bcc.ne t1, producer

; CONSUMER, CORE 0
        ld #0x7e00, ssp
        ld #0x7c00, sp
        st #0x0033, *(#DBCFG)           ; doorbell: enable, edge, priority 3
        ld #0, a2                       ; errors
        ld #1, t0                       ; next record
        ld #RECORDS, t3
take:   ld *(#SEM1), t1
        bcc.eq t1, take
        ld *(#STATE), t1
        bcc.ne t1, full
        st #0, *(#SEM1)
        b take
full:   sub t0, t1                      ; the expected record
        bcc.eq t1, right
        add #1, a2
right:  call read_record
        st #0, *(#STATE)
        st t0, *(#TAKEN)
        st #0, *(#SEM1)
        add #1, t0
        add #-1, t3
        bcc.ne t3, take
        ei
rung:   ld *(#RUNG), t1                 ; the doorbell records
        add #-RINGS, t1
        bcc.ne t1, rung
        di
        st a2, *(#ERRORS)
halt:   b halt

; compares the record in the window with record t0
read_record:
        lda r1, #RECORD
        mov t0, a0
        lda r7, #8
compare:
        ld *r1+, a1
        sub a0, a1
        bcc.eq a1, same
        add #1, a2
same:   add #0x100, a0
        add #-1, r7
        bcc.ne r7, compare
        ret

handler:
        st #0, *(#DBELL0)
        call read_record
        ld *(#RUNG), a3
        add #1, a3
        st a3, *(#RUNG)
        add #1, t0
        reti

; PRODUCER, CORE 1
producer:
        ld #0x7d00, ssp
        ld #0x7b00, sp
        ld #1, t0
        ld #RECORDS, t3
give:   ld *(#SEM1), t1
        bcc.eq t1, give
        ld *(#STATE), t1
        bcc.eq t1, empty
        st #0, *(#SEM1)
        b give
empty:  call write_record
        st t0, *(#STATE)
        st #0, *(#SEM1)
        add #1, t0
        add #-1, t3
        bcc.ne t3, give
drained:
        ld *(#STATE), t1                ; core 0 has read the last record
        bcc.ne t1, drained
        ld #RINGS, t3
        ld #0, t2                       ; doorbell records answered
ring:   call write_record
        st #1, *(#DBELL0)
        add #1, t2
answer: ld *(#RUNG), t1
        sub t2, t1
        bcc.ne t1, answer
        add #1, t0
        add #-1, t3
        bcc.ne t3, ring
halt1:  b halt1

; writes record t0 to the window: word i holds t0 + 0x100 * i
write_record:
        lda r1, #RECORD
        mov t0, a0
        lda r7, #8
fill:   st a0, *r1+
        add #0x100, a0
        add #-1, r7
        bcc.ne r7, fill
        ret

        .org VECTORS + 8 * DOORBELL_SLOT
        b handler
