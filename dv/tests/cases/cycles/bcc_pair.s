; Conditional branches close together. The second branch waits in D until its alternate fill
; can end before it resolves in R, and then costs no more than any mispredict. Each second
; branch is mispredicted to a packet of 6 bytes at byte 3 of its word, beyond the bytes the
; queue holds, so that the restart needs all three alternate words.
        ld #1, a0
        ld #0, a1
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        .align 4
        nop
        nop
        nop
; adjacent, the second predicted not taken
adj_first:
        bcc.z a0, adj_bad
adj_second:
        bcc.nz a0, adj_target
        ld #0xdead, t3
        ld #0xdead, t3
        ld #0xdead, t3
        ld #0xdead, t3
        ld #0xdead, t3
        ld #0xdead, t3
        ld #0xdead, t3
        ld #0xdead, t3
        ld #0xdead, t3
        ld #0xdead, t3
        ld #0xdead, t3
        ld #0xdead, t3
        ld #0xdead, t3
        ld #0xdead, t3
        ld #0xdead, t3
        ld #0xdead, t3
        ld #0xdead, t3
        ld #0xdead, t3
        ld #0xdead, t3
        ld #0xdead, t3
        ld #0xdead, t3
        ld #0xdead, t3
        .align 4
        nop
        nop
        nop
adj_target:
        add a2, a3 || ld #0x66, t3
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        nop
; one packet between
gap_first:
        bcc.z a0, gap_bad
        nop
gap_second:
        bcc.nz a0, gap_target
        ld #0xdead, t3
        ld #0xdead, t3
        ld #0xdead, t3
        ld #0xdead, t3
        ld #0xdead, t3
        ld #0xdead, t3
        ld #0xdead, t3
        ld #0xdead, t3
        ld #0xdead, t3
        ld #0xdead, t3
        ld #0xdead, t3
        ld #0xdead, t3
        ld #0xdead, t3
        ld #0xdead, t3
        ld #0xdead, t3
        ld #0xdead, t3
        ld #0xdead, t3
        ld #0xdead, t3
        ld #0xdead, t3
        ld #0xdead, t3
        ld #0xdead, t3
        ld #0xdead, t3
        .align 4
        nop
        nop
        nop
gap_target:
        add a2, a3 || ld #0x66, t3
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        nop
; adjacent, the second followed by a jump on the path it predicts, which would restart fetch
; ahead of the second's fill
jump_first:
        bcc.z a0, jump_bad
jump_second:
        bcc.nz a0, jump_target
        b bad
        ld #0xdead, t3
        ld #0xdead, t3
        ld #0xdead, t3
        ld #0xdead, t3
        ld #0xdead, t3
        ld #0xdead, t3
        ld #0xdead, t3
        ld #0xdead, t3
        ld #0xdead, t3
        ld #0xdead, t3
        ld #0xdead, t3
        ld #0xdead, t3
        ld #0xdead, t3
        ld #0xdead, t3
        ld #0xdead, t3
        ld #0xdead, t3
        ld #0xdead, t3
        ld #0xdead, t3
        ld #0xdead, t3
        ld #0xdead, t3
        ld #0xdead, t3
        ld #0xdead, t3
        .align 4
        nop
        nop
        nop
jump_target:
        add a2, a3 || ld #0x66, t3
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        b back_skip
back_taken:
        ld #0xdead, t3
        b bad
back_skip:
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        .align 4
        nop
        nop
        nop
; adjacent, the second backward and predicted taken in D, which redirects fetch
back_first:
        bcc.z a0, back_bad
back_second:
        bcc.z a0, back_taken
back_target:
        add a2, a3 || ld #0x66, t3
        nop
        nop
        nop
        nop
halt:   b halt
; a target of its own for each first branch, so that no alternate fill finds its words kept
adj_bad:
        ld #0xbad, t3
        b halt
gap_bad:
        ld #0xbad, t3
        b halt
jump_bad:
        ld #0xbad, t3
        b halt
back_bad:
        ld #0xbad, t3
bad:    ld #0xbad, t3
        b halt
