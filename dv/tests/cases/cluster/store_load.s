; Store then load on both cores. In each of 32 rounds, after a barrier, core 0 stores to X and
; loads Y while core 1 stores to Y and loads X. A core can read before its own older store is
; written, so both may read the old value; the bench accepts each read by the rule it names.
; X and Y sit in different banks. Each core logs what it read.
        .equ CORE_ID, 0x8330
        .equ X, 0x1000
        .equ Y, 0x2001
        .equ BAR0, 0x3000
        .equ BAR1, 0x3001
        .equ LOG0, 0x4000
        .equ LOG1, 0x5000
        .equ ROUNDS, 32
        ld *(#CORE_ID), t1
        lda r1, #LOG0
        bcc.eq t1, start
        lda r1, #LOG1
start:  ld #1, t0                       ; round
        ld #ROUNDS, t3
        bcc.ne t1, round1

; CORE 0
round0: st t0, *(#BAR0)
wait0:  ld *(#BAR1), t2                 ; wait until core 1 reached this round
        sub t0, t2
        bcc.lt t2, wait0
        st t0, *(#X)
        ld *(#Y), t2
        st t2, *r1+
        add #1, t0
        add #-1, t3
        bcc.ne t3, round0
done0:  ld *(#BAR1), t2
        sub t0, t2
        bcc.lt t2, done0
halt:   b halt

; CORE 1
round1: st t0, *(#BAR1)
wait1:  ld *(#BAR0), t2
        sub t0, t2
        bcc.lt t2, wait1
        st t0, *(#Y)
        ld *(#X), t2
        st t2, *r1+
        add #1, t0
        add #-1, t3
        bcc.ne t3, round1
        st t0, *(#BAR1)
halt1:  b halt1
