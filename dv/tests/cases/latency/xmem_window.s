; Line 3 rises while a pair waits on an external load after its other read took XPAGE from the
; register window (bench option +xmem_latency=28:28)
        .equ DELAY, 0
        .equ VECTORS, 0x4000
        .equ ICFG, 0x8100
        .equ XPAGE, 0x8300
        .equ IRQ_RAISE, 0x7fc0          ; bench: bits 5:0 line, bit 6 pulse, bits 15:8 delay
        .equ IRQ_ACK, 0x7f80            ; bench: a write to IRQ_ACK + n drops line n
        ld #0x7e00, ssp
        ld #VECTORS, vbr
        lda r1, #0xc020
        lda r2, #XPAGE
        st #0x0031, *(#ICFG + 3)        ; enable, level, priority 3
        ei
        st #(DELAY * 256 + 3), *(#IRQ_RAISE)
        ld *r2, t2 || ld *r1, t1
        add #1, t0
        ld *r2, t2 || ld *r1, t1
        add #1, t0
        ld *r2, t2 || ld *r1, t1
        add #1, t0
        ld *r2, t2 || ld *r1, t1
        add #1, t0
        ld *r2, t2 || ld *r1, t1
        add #1, t0
        ld *r2, t2 || ld *r1, t1
        add #1, t0
        ld *r2, t2 || ld *r1, t1
        add #1, t0
        ld *r2, t2 || ld *r1, t1
        add #1, t0
        di
halt:   b halt

handler:
        st #1, *(#IRQ_ACK + 3)
        add #1, t3
        reti

        .org VECTORS + 8 * (16 + 3)
        b handler
