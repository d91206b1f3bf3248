; Debug writes an MPU map over JTAG while this program polls, and the program runs isync once the
; map is in place. A supervisor store to the read-only region faults (slot 6) and a read there
; runs. User code runs in its program region, reads its data region and faults on a store there
; (slot 6), and a trap brings it back. The testbench writes STOP over JTAG when it is done.
        .equ VECTORS, 0x4000
        .equ STOP, 0x3f00
        .equ LOADED, 0x3f01             ; written over JTAG once the map is in place
        .equ WORDS, 0x2000              ; region 1: supervisor read only
        .equ USER_WORDS, 0x2100         ; region 2: supervisor and user read
        .equ LOG, 0x3f10

        .data WORDS
        .word 0x0a0a
        .data USER_WORDS
        .word 0x0b0b
        .data STOP
        .word 0, 0

        .org 0
        ld #0x7e00, ssp
        ld #VECTORS, vbr
        lda r5, #LOG
poll:   ld *(#LOADED), t1
        bcc.z t1, poll
        isync
        ld #0x1111, t0
        st t0, *(#WORDS)                ; slot 6, skipped
        ld *(#WORDS), t2
        st t2, *r5+
        ld #user, reta
        ld #0, cfct
        st #user, *(#0x7e00)            ; frame: reta, cfct, st1 with UM set
        st #0, *(#0x7e01)
        st #0, *(#0x7e02)
        st #0xc000, *(#0x7e03)
        reti

        .org 0x0600
user:   ld *(#USER_WORDS), t0
        add #1, t0
        st t0, *(#USER_WORDS)           ; no user write: slot 6, skipped
        mov t0, t1
        trap
        ld #0xbad, t3

        .org 0x0800
back:   st t1, *r5+
wait:   ld *(#STOP), t3
        bcc.z t3, wait
halt:   b halt

; the skipped stores are five bytes long
store_fault:
        st #6, *r5+
        mov reta, r6
        add #5, r6
        mov r6, reta
        reti

        .org VECTORS + 8 * 6
        b store_fault
        .org VECTORS + 8 * 11
        b back
        .org VECTORS + 8 * 2
        ld #2, trn1
        b halt
        .org VECTORS + 8 * 3
        ld #3, trn1
        b halt
        .org VECTORS + 8 * 4
        ld #4, trn1
        b halt
        .org VECTORS + 8 * 5
        ld #5, trn1
        b halt
