; A semaphore read in a packet that faults. Core 0 reads SEM[4] in a packet whose other load is
; outside every region (slot 12); the acquire never commits, so SEM[4] stays free. Core 1 then
; takes SEM[4] at its first read, and core 0's own later read returns 0 until core 1 frees it.
; bench: +expect_words=3f00:1,3f01:0,3f02:1,3f03:c
        .equ CORE_ID, 0x8330
        .equ SEM4, 0x833c
        .equ VECTORS, 0x4000
        .equ CORE1_GOT, 0x3f00          ; core 1's first read of SEM[4]
        .equ CORE0_SAW, 0x3f01          ; core 0's read while core 1 owns it
        .equ CORE0_GOT, 0x3f02          ; core 0's read after core 1 freed it
        .equ SLOT, 0x3f03               ; slot of core 0's fault
        .equ STEP, 0x3f04
        ld #VECTORS, vbr
        ld *(#CORE_ID), t1
        bcc.ne t1, core1
        ld #0x7e00, ssp
        lda r1, #0x9000                 ; outside every region
        lda r2, #SEM4
        ld *r2, t0 || ld *r1, t1
after:  st #1, *(#STEP)                 ; core 1 may take it now
wait0:  ld *(#STEP), t2
        add #-2, t2
        bcc.ne t2, wait0
        ld *(#SEM4), t0
        st t0, *(#CORE0_SAW)
        st #3, *(#STEP)
wait1:  ld *(#STEP), t2
        add #-4, t2
        bcc.ne t2, wait1
        ld *(#SEM4), t0
        st t0, *(#CORE0_GOT)
        st #0, *(#SEM4)
halt:   b halt

core1:  ld #0x7d00, ssp
step1:  ld *(#STEP), t2
        add #-1, t2
        bcc.ne t2, step1
        ld *(#SEM4), t0
        st t0, *(#CORE1_GOT)
        st #2, *(#STEP)
step3:  ld *(#STEP), t2
        add #-3, t2
        bcc.ne t2, step3
        st #0, *(#SEM4)
        st #4, *(#STEP)
halt1:  b halt1

        .org VECTORS + 8 * 12
        st #12, *(#SLOT)
        b after
