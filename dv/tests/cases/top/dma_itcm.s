; DMA loads code into the ITCM while the core runs. The code right after isync is fetched into
; the queue while the core repeats a nop, DMA overwrites it meanwhile, and it runs new after
; isync. A routine that was never fetched runs new without isync. The testbench copies each new
; version from its staging area.
        .equ READY, 0x3f00              ; written here: 1 and 2 ask for the two loads
        .equ LOADED, 0x3f01             ; written by DMA after each load
        .equ RESULT, 0x3f10
        .equ NEAR, 0x0100
        .equ NEAR_NEW, 0x0400
        .equ FAR, 0x2000
        .equ FAR_NEW, 0x2400

        ld #0x7000, sp
        ld #0xffff, t3                  ; pass count, -1 on the first pass
        ld #0x1111, a2
        b NEAR

        ; 768 cycles for the load, with the old code queued
        .org NEAR - 32
wait:   st #1, *(#READY)
        ld *(#LOADED), t2               ; must still be 0
        rpt 255
        nop
        rpt 255
        nop
        rpt 255
        nop
        ld *(#LOADED), t0
        bcc.z t0, late
        isync

        ; old code, run on the first pass
        .org NEAR
        ld #0x0101, t1
        st t1, *(#RESULT)
        add #1, a2
        b.l cont

        ; new code for NEAR, at most 64 bytes and position-independent
        .org NEAR_NEW
        ld #0x2222, t1
        st t1, *(#RESULT)
        mpy t1, t1, a3
        stl a3, *(#RESULT+2)
        ldl #0x12345678, a2
        add #0x0100, a2
        stl a2, *(#RESULT+4)
        b.l cont

        .org 0x0200
cont:   add #1, t3
        bcc.z t3, wait

        ; second load: a routine that has never been fetched
        st #2, *(#READY)
poll2:  ld *(#LOADED), t0
        sub #2, t0
        bcc.nz t0, poll2
        call.l FAR
        mov t2, t1
        st t1, *(#RESULT+8)
halt:   b halt

late:   st #0xdead, *(#RESULT+12)      ; the load did not finish in time
        b halt

        ; old code at FAR, never run
        .org FAR
        ld #0x0bad, t2
        st t2, *(#RESULT+6)
        ret

        ; new code for FAR
        .org FAR_NEW
        ld #0x3333, t2
        st t2, *(#RESULT+6)
        ldl #0x0badcafe, a1
        stl a1, *(#RESULT+10)
        ret
