; Debug reads of DTCM and ITCM words with two flipped bits: error status, counted, captured as
; kind 6, and the error NMI, whose handler clears NMI_STATUS and counts its entries. The
; testbench writes STOP over JTAG when it is done.
        .equ STOP, 0x3f00
        .equ NMI_COUNT, 0x3f10
        .equ VECTORS, 0x4000
        .equ NMI_STATUS, 0x8243

        ld #0x7e00, ssp
        ld #VECTORS, vbr
        ld #0, t1
loop:   add #1, t1
        st t1, *(#0x0100)
        ld *(#STOP), t3
        bcc.z t3, loop
halt:   b halt

nmi:    st #2, *(#NMI_STATUS)           ; bit 1, uncorrectable error outside a packet
        ld *(#NMI_COUNT), t2
        add #1, t2
        st t2, *(#NMI_COUNT)
        reti

        .org VECTORS + 8
        b nmi

        .data 0x2234
        .word 0x5a5a, 0xa5a5
