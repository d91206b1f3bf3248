; rst_ni while the write buffer drains: six posted stores to a slow memory, then rst_ni a few
; cycles after the last one retires. The stores still buffered are lost, and stores already on
; the bus may have landed; the testbench takes the device's words for them. After reset the
; first packet is an external load and the second an external store, and the program reads
; the six words back.
; bench: +xmem_latency=1e:28
; bench: +xmem_reset=100:30
        .equ FLAG, 0x0a00
        .org 0
        ld *(#0xc700), t0               ; first packet after reset
        st #0x0c0c, *(#0xc701)
        ld *(#FLAG), t1
        bcc.nz t1, second
        st #1, *(#FLAG)
        ld #0x7100, t2
        lda r1, #0xc710
        b.l stores
second: ld *(#0xc710), r0
        ld *(#0xc711), r2
        ld *(#0xc712), r3
        ldl *(#0xc714), a0
        ld *(#0xc716), r4
        ld *(#0xc717), r5
        ld *(#0xc701), r6
halt:   b halt

        .org 0xf0
stores: st t2, *r1+
        st t2, *r1+
        st t2, *r1+
        nop
        stl a1, *r1+
        st t2, *r1+
        .org 0x100
        st t2, *r1+                     ; the reset follows this packet
spin:   add #1, a3
        b spin
