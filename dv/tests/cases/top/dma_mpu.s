; DMA writes the MPU registers while this program polls, and the program runs isync after each
; map. The first map denies supervisor execute of a routine (slot 4 at its first packet) and
; supervisor writes of a data region (slot 6) while reads there stay allowed. The second map
; grants both, and the same call and store run.
        .equ VECTORS, 0x4000
        .equ READY, 0x3f00              ; written here: 1 and 2 ask for the two maps
        .equ LOADED, 0x3f01             ; written by DMA after each map
        .equ WORDS, 0x2000              ; data region 1
        .equ LOG, 0x3f10

        .data WORDS
        .word 0x0a0a, 0x0b0b, 0x0c0c
        .data LOADED
        .word 0

        .org 0
        ld #0x7e00, ssp
        ld #VECTORS, vbr
        ld #0x7000, sp
        lda r5, #LOG
        ld #0x1234, t0
        st t0, *(#WORDS)                ; no region yet
        call routine
        st #1, *(#READY)
poll1:  ld *(#LOADED), t1
        bcc.z t1, poll1
        isync
        ld *(#WORDS), t2                ; supervisor read allowed
        add #1, t0
        st t0, *(#WORDS+1)              ; slot 6, skipped
        call routine                    ; slot 4 at routine
after_denied:
        st #2, *(#READY)
poll2:  ld *(#LOADED), t1
        sub #2, t1
        bcc.nz t1, poll2
        isync
        add #1, t0
        st t0, *(#WORDS+2)              ; granted
        call routine
        st #0x600d, *r5+
halt:   b halt

        .org 0x0800
routine:
        add #1, a0
        mov a0, t1
        st t1, *r5+
        ret

; the skipped store is five bytes long
        .org 0x0900
store_fault:
        st #6, *r5+
        mov reta, r6
        add #5, r6
        mov r6, reta
        reti

fetch_fault:
        st #4, *r5+
        ld #after_denied, reta
        reti

        .org VECTORS + 8 * 4
        b fetch_fault
        .org VECTORS + 8 * 6
        b store_fault
        .org VECTORS + 8 * 2
        ld #2, trn1
        b halt
        .org VECTORS + 8 * 5
        ld #5, trn1
        b halt
