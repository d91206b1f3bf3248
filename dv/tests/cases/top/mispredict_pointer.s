; DR-1: mispredicted branches right after pointer-modifying packets (mac2 with circular steps,
; AD ops, loads) at distances 0 to 3 packets, and wrong-path packets that step pointers
        .data 0x3800
x:      .word 0x0101, 0x0202, 0x0303, 0x0404, 0x0505, 0x0606, 0x0707, 0x0808
        .data 0x5800
h:      .word 0x1000, 0x2000, 0x3000, 0x4000
        .org 0
        ld #8, bk2
        ld #x, bsa2
        ld #8, bk3
        ld #x, bsa3
        ld #4, bkc
        ld #h, bsac
        lda r2, #x+6
        lda r3, #x+7
        ld #h+3, c
        ld #1, a1
        mac2 a0, a1, *r2+%, *r3+%, *c+% ; pointer steps, packet in X at resolution
        bcc.nz a1, out1                 ; forward taken: mispredicted
        mac2 a0, a1, *r2+%, *r3+%, *c+% ; wrong path
        aadd #5, r2
out1:   mac2 a2, a3, *r2+%, *r3+%, *c+%
        nop
        bcc.nz a2, out2                 ; distance 1
        ld *r2+%, t0
out2:   mac2 a2, a3, *r2+%, *r3+%, *c+%
        nop
        nop
        bcc.nz a3, out3                 ; distance 2
        ld *r3+%, t1
out3:   aadd #1, r4
        bcc.z a3, back                  ; not taken, backward: predicted taken
        lda r4, #0x3900                 ; AD write right before the branch
        bcc.nz a2, out4
        amov #0x3901, r4
out4:   ld *r4+, t2
        mac2 a0, a1, *r2+%, *r3+%, *c+%
        ld #0, a0
        bcc.z a0, out5                  ; condition written just before
        ld *r2+%, t3
out5:   mac2 a0, a1, *r2+%, *r3+%, *c+%
        b halt
back:   ld #0xbad, t3
halt:   b halt
