; Smem modes 0 to 7 on loads and stores: no change, +, -, +t0, -t0, +t1, -t1, bit-reversed +t0
        .data 0x1200
d:      .word 0x00, 0x01, 0x02, 0x03, 0x04, 0x05, 0x06, 0x07
        .word 0x08, 0x09, 0x0a, 0x0b, 0x0c, 0x0d, 0x0e, 0x0f
        .org 0
        lda r0, #d
        lda r1, #d+15
        ld #3, t0
        ld #2, t1
        ld *r0, a0
        ld *r0+, a1
        ld *r0+, a2
        ld *r0-, a3
        ld *r0+t0, t2
        ld *r0-t0, t3
        ld *r0+t1, t2
        ld *r0-t1, t3
        ld *r1-, a0
        ld *r1-t0, a1
        ld *r1-t1, a2
        ld *r1+t1, a3
        ld #4, t0
        lda r7, #d
        ld *r7+t0b, t2
        ld *r7+t0b, t3
        ld *r7+t0b, t2
        lda r4, #0x1280
        lda r5, #0x1290
        st r0, *r4+
        st r1, *r4+t1
        st r7, *r4-
        st t0, *r4-t0
        st t1, *r5
        st a0, *r5+t0
        st a1, *r5-t1
        st a2, *r5+t0b
        lda r6, #d+8
        add *r6+t0, a0
        sub *r6-t1, a0
        mac *r6-, t1, a1
halt:   b halt
