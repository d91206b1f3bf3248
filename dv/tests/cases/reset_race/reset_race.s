; Traffic for rst_ni cutting memory writes: the core stores into the DTCM in every packet, and
; its code runs from three external blocks that fall on the same cache sets, so that the two ways
; miss on every line and the cache refills all the time. The bench adds DMA writes into the ITCM
; and the DTCM, and asserts rst_ni again and again; every run starts here.
        .equ ICCTRL, 0x8310
        .equ RUNS, 0x7f00

        ld #2, t0
        st t0, *(ICCTRL)                ; cache enable
        ld *(#RUNS), t1
        add #1, t1
        st t1, *(#RUNS)
        ld #0x1234, a0
        ld #0x5678, a1
        b.l block_a

        .org 0x100000
block_a:
        lda r1, #0x0100
        st t1, *r1+
        add #0x1111, t1
        st t1, *r1+
        stl a0, *r1+
        add #1, a0
        st t1, *r1+
        add #0x0707, t1
        stl a1, *r1+
        st t1, *r1+
        add #3, a1
        st t1, *r1+
        stl a0, *r1+
        b.l block_b

        .org 0x101000
block_b:
        lda r2, #0x2200
        st t1, *r2+
        add #0x2222, t1
        stl a1, *r2+
        st t1, *r2+
        add #5, a0
        stl a0, *r2+
        st t1, *r2+
        add #0x0303, t1
        st t1, *r2+
        stl a1, *r2+
        st t1, *r2+
        b.l block_c

        .org 0x102000
block_c:
        lda r3, #0x4401
        st t1, *r3+
        add #0x3333, t1
        st t1, *r3+
        stl a0, *r3+
        add #7, a1
        st t1, *r3+
        stl a1, *r3+
        add #0x0505, t1
        st t1, *r3+
        st t1, *r3+
        st t1, *(#RUNS + 1)
        b.l block_a
