; DMA writes the first word of the last DTCM bank, the last DTCM pair and the last two ITCM
; words (ld #0x5a5a, t2, then nop, nop, nop, ret), then FLAG. The core reads the words, runs the
; code after isync and writes DONE, and the case reads the words back.
        .equ FLAG, 0x0f00
        .equ DONE, 0x0f01
        .equ LAST, DTCM_WORDS - 1
        .equ LAST_BANK, DTCM_WORDS - 2 * (DTCM_WORDS / DTCM_BANKS) + 1
        .equ CODE, ITCM_BYTES - 8

        ld #DTCM_WORDS - 0x100, sp
        ld #0, t2
wait:   ld *(#FLAG), t0
        bcc.z t0, wait
        isync
        ld *(#LAST), t1
        ld *(#LAST_BANK), t3
        ldl *(#LAST - 1), a0
        call.l CODE
        st #1, *(#DONE)
halt:   b halt
