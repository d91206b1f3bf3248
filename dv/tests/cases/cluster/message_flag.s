; Message passing through a flag. In each of 16 rounds core 0 writes eight data words and then
; the round number to FLAG; core 1 waits for the flag, reads the data, counts every word that is
; not the round's value in ERRORS and answers through ACK. Stores are written in program order
; and reads are made in program order, so no word may be stale.
; bench: +expect_words=3f10:0,3f11:10
        .equ CORE_ID, 0x8330
        .equ DATA, 0x1000
        .equ FLAG, 0x2000
        .equ ACK, 0x3000
        .equ ERRORS, 0x3f10
        .equ ROUNDS_SEEN, 0x3f11
        .equ ROUNDS, 16
        ld *(#CORE_ID), t1
        bcc.ne t1, consumer

; PRODUCER
        ld #1, t0                       ; round
        ld #ROUNDS, t3
send:   lda r1, #DATA
        rpt 7
        st t0, *r1+
        st t0, *(#FLAG)
sent:   ld *(#ACK), t1
        sub t0, t1
        bcc.ne t1, sent
        add #1, t0
        add #-1, t3
        bcc.ne t3, send
halt:   b halt

; CONSUMER
consumer:
        ld #1, t0
        ld #ROUNDS, t3
        ld #0, a2                       ; errors
receive:
        ld *(#FLAG), t1
        sub t0, t1
        bcc.ne t1, receive
        lda r1, #DATA
        lda r7, #8
check:  ld *r1+, t1
        sub t0, t1
        bcc.eq t1, good
        add #1, a2
good:   add #-1, r7
        bcc.ne r7, check
        st a2, *(#ERRORS)
        st t0, *(#ROUNDS_SEEN)
        st t0, *(#ACK)
        add #1, t0
        add #-1, t3
        bcc.ne t3, receive
halt1:  b halt1
