; Semaphores around a shared counter. Each core adds 1 to COUNT 100 times, each time under
; SEM[0]: it reads the semaphore until it gets it, reads, increments and writes the counter,
; and frees it. The final count must be exactly 200. Core 0 first checks the owner rules on
; SEM[2]: a second read by the owner returns 0, and a write by core 1 does not free it.
; bench: +expect_words=3f00:c8,3f02:0,3f03:1
        .equ CORE_ID, 0x8330
        .equ SEM0, 0x8338
        .equ SEM2, 0x833a
        .equ COUNT, 0x3f00
        .equ OWNER_AGAIN, 0x3f02
        .equ HELD, 0x3f03
        .equ STEP, 0x3f04
        .equ DONE1, 0x3f05
        .equ TIMES, 100
        ld *(#CORE_ID), t1
        bcc.ne t1, core1

; CORE 0: SEM[2] owner rules, then the counter
        ld *(#SEM2), t0                 ; free: 1, now owned by core 0
        ld *(#SEM2), t0                 ; owned: 0, also for the owner
        st t0, *(#OWNER_AGAIN)
        st #1, *(#STEP)                 ; core 1 writes SEM[2] now
step0:  ld *(#STEP), t0
        add #-2, t0
        bcc.ne t0, step0
        ld *(#SEM2), t0                 ; still owned: 0
        add #1, t0
        st t0, *(#HELD)                 ; 1 when it was still owned
        st #0, *(#SEM2)                 ; freed by its owner
        b count

core1:
step1:  ld *(#STEP), t0
        bcc.eq t0, step1
        st #0, *(#SEM2)                 ; not the owner: ignored
        st #2, *(#STEP)

; BOTH CORES
count:  ld #TIMES, t3
acquire:
        ld *(#SEM0), t0
        bcc.eq t0, acquire
        ld *(#COUNT), a0
        add #1, a0
        st a0, *(#COUNT)
        st #0, *(#SEM0)
        add #-1, t3
        bcc.ne t3, acquire
        ld *(#CORE_ID), t1
        bcc.eq t1, wait
        st #1, *(#DONE1)
halt1:  b halt1
wait:   ld *(#DONE1), t1
        bcc.eq t1, wait
halt:   b halt
