; Both cores run the same 16-tap FIR at once over one sample and coefficient table in blocks 1
; and 2, so their reads meet on every bank; core 0 writes its outputs to block 3 from 0x3000,
; core 1 to the same banks from 0x3100. Core 0 halts after core 1.
        .equ CORE_ID, 0x8330
        .equ DONE1, 0x3f00
        .data 0x1000
x:
        .word 0x0c6a, 0xe2e3, 0x1b18, 0x0d7f, 0xf582, 0xeefc, 0x1f31, 0xe78b
        .word 0xfbee, 0x04ca, 0xf08e, 0xffb1, 0x12ee, 0x120a, 0x1f8d, 0xea50
        .word 0xf54b, 0x197e, 0x1369, 0x0390, 0xf186, 0x171b, 0x03a3, 0x1528
        .data 0x2000
h:
        .word 0x0dec, 0x10b2, 0xfd89, 0xf351, 0xea9f, 0xf68e, 0xf35d, 0xfdb0
        .word 0xfddd, 0xe18b, 0x1e13, 0xf757, 0x01a1, 0x0416, 0xe086, 0xf2a5
        .org 0
        ld *(#CORE_ID), t1
        lda r4, #x + 15
        ld #h, t2
        lda r5, #0x3000
        bcc.eq t1, run
        lda r5, #0x3100
run:
        .include "fir_pair.inc"
        ld *(#CORE_ID), t1
        bcc.eq t1, wait
        st #1, *(#DONE1)
halt1:  b halt1
wait:   ld *(#DONE1), t1
        bcc.eq t1, wait
halt:   b halt
