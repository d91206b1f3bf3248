; The error NMI flushes a FIFO pair after its first answer: with the AR handshake of the second
; read the bench reads an uncorrectable DTCM word by DMA. The answer is kept at level 8, and
; the replay reads the first FIFO again and takes the second word from the kept answer.
; bench: +xmem_latency=3c:3c
; bench: +irq_on_ar=nmi:40000040:1:3000
; bench: +xfifo=40000020:3:1,40000040:2:0
        .equ VECTORS, 0x4000
        .equ NMI_STATUS, 0x8243
        ld #0x7e00, ssp
        ld #VECTORS, vbr
        lda r1, #0xc010                 ; AXI 0x4000_0020
        lda r2, #0xc020                 ; AXI 0x4000_0040
        ld *r1, t1 || ld *r2, t2
        ld *r1, t3                      ; next element of each FIFO
        ld *r2, t0
halt:   b halt

nmi:    st #2, *(#NMI_STATUS)           ; bit 1, uncorrectable error outside a packet
        rpt 120
        nop
        reti

        .org VECTORS + 8
        b nmi
