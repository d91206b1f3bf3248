; Conditional branches: every test on accumulators, t and r registers and flags, taken and not taken
        ld #0x4010, st1                 ; SXMD set
        ld #-3, a0
        ld #0, a1
        ld #5, a2
        ld #-3, t0
        ld #0, t1
        ld #5, t2
        lda r0, #0xfffd
        lda r1, #0
        lda r2, #5
        ldl #0x7fffffff, a3
        sfta a3, #1, a3                 ; sets OV3
        cmpeq a1, a1                    ; TC1 set
        btst #0, a1, tc2                ; TC2 clear
        ld #0, a1
        add a1, a1                      ; C clear
        ld #0, t3
        bcc.eq a0, bad
        add #1, r7
        bcc.eq a1, k2
        ld #0xbad, t3
k2:     add #1, r7
        bcc.eq a2, bad
        add #1, r7
        bcc.ne a0, k4
        ld #0xbad, t3
k4:     add #1, r7
        bcc.ne a1, bad
        add #1, r7
        bcc.ne a2, k6
        ld #0xbad, t3
k6:     add #1, r7
        bcc.lt a0, k7
        ld #0xbad, t3
k7:     add #1, r7
        bcc.lt a1, bad
        add #1, r7
        bcc.lt a2, bad
        add #1, r7
        bcc.le a0, k10
        ld #0xbad, t3
k10:     add #1, r7
        bcc.le a1, k11
        ld #0xbad, t3
k11:     add #1, r7
        bcc.le a2, bad
        add #1, r7
        bcc.gt a0, bad
        add #1, r7
        bcc.gt a1, bad
        add #1, r7
        bcc.gt a2, k15
        ld #0xbad, t3
k15:     add #1, r7
        bcc.ge a0, bad
        add #1, r7
        bcc.ge a1, k17
        ld #0xbad, t3
k17:     add #1, r7
        bcc.ge a2, k18
        ld #0xbad, t3
k18:     add #1, r7
        bcc.eq t0, bad
        add #1, r7
        bcc.eq t1, k20
        ld #0xbad, t3
k20:     add #1, r7
        bcc.eq t2, bad
        add #1, r7
        bcc.ne t0, k22
        ld #0xbad, t3
k22:     add #1, r7
        bcc.ne t1, bad
        add #1, r7
        bcc.ne t2, k24
        ld #0xbad, t3
k24:     add #1, r7
        bcc.lt t0, k25
        ld #0xbad, t3
k25:     add #1, r7
        bcc.lt t1, bad
        add #1, r7
        bcc.lt t2, bad
        add #1, r7
        bcc.le t0, k28
        ld #0xbad, t3
k28:     add #1, r7
        bcc.le t1, k29
        ld #0xbad, t3
k29:     add #1, r7
        bcc.le t2, bad
        add #1, r7
        bcc.gt t0, bad
        add #1, r7
        bcc.gt t1, bad
        add #1, r7
        bcc.gt t2, k33
        ld #0xbad, t3
k33:     add #1, r7
        bcc.ge t0, bad
        add #1, r7
        bcc.ge t1, k35
        ld #0xbad, t3
k35:     add #1, r7
        bcc.ge t2, k36
        ld #0xbad, t3
k36:     add #1, r7
        bcc.eq r0, bad
        add #1, r7
        bcc.eq r1, k38
        ld #0xbad, t3
k38:     add #1, r7
        bcc.eq r2, bad
        add #1, r7
        bcc.ne r0, k40
        ld #0xbad, t3
k40:     add #1, r7
        bcc.ne r1, bad
        add #1, r7
        bcc.ne r2, k42
        ld #0xbad, t3
k42:     add #1, r7
        bcc.lt r0, k43
        ld #0xbad, t3
k43:     add #1, r7
        bcc.lt r1, bad
        add #1, r7
        bcc.lt r2, bad
        add #1, r7
        bcc.le r0, k46
        ld #0xbad, t3
k46:     add #1, r7
        bcc.le r1, k47
        ld #0xbad, t3
k47:     add #1, r7
        bcc.le r2, bad
        add #1, r7
        bcc.gt r0, bad
        add #1, r7
        bcc.gt r1, bad
        add #1, r7
        bcc.gt r2, k51
        ld #0xbad, t3
k51:     add #1, r7
        bcc.ge r0, bad
        add #1, r7
        bcc.ge r1, k53
        ld #0xbad, t3
k53:     add #1, r7
        bcc.ge r2, k54
        ld #0xbad, t3
k54:     add #1, r7
        bcc.z a1, k55
        ld #0xbad, t3
k55:     add #1, r7
        bcc.nz a1, bad
        add #1, r7
        bcc.ov a3, k57
        ld #0xbad, t3
k57:     add #1, r7
        bcc.nov a3, bad
        add #1, r7
        bcc.ov a2, bad
        add #1, r7
        bcc.nov a2, k60
        ld #0xbad, t3
k60:     add #1, r7
        bcc tc1, k61
        ld #0xbad, t3
k61:     add #1, r7
        bcc ntc1, bad
        add #1, r7
        bcc tc2, bad
        add #1, r7
        bcc ntc2, k64
        ld #0xbad, t3
k64:     add #1, r7
        bcc c, bad
        add #1, r7
        bcc nc, k66
        ld #0xbad, t3
k66:     add #1, r7
        lda r5, #3
loop:   aadd #-1, r5
        bcc.nz r5, loop                 ; backward, taken twice
        bcc.nz r5, loop                 ; backward, not taken
        b halt
bad:    ld #0xbad, t3
halt:   b halt
