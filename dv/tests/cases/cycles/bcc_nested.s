; An outer loop around an inner loop of three passes. The outer bcc.nz lies in the first
; three words after the inner branch, which its alternate fill keeps from pass to pass, at
; 0 to 3 nops behind the outer counter's sub.
        .org 0
        .align 4
        ld #24, t1
outer0: ld #3, t3
inner0: nop
        sub #1, t3
        nop
        bcc.nz t3, inner0
        sub #1, t1
branch0:
        bcc.nz t1, outer0
        nop
        nop

        .align 4
        ld #24, t1
outer1: ld #3, t3
inner1: nop
        sub #1, t3
        nop
        bcc.nz t3, inner1
        sub #1, t1
        nop
branch1:
        bcc.nz t1, outer1
        nop
        nop

        .align 4
        ld #24, t1
outer2: ld #3, t3
inner2: nop
        sub #1, t3
        nop
        bcc.nz t3, inner2
        sub #1, t1
        nop
        nop
branch2:
        bcc.nz t1, outer2
        nop
        nop

        .align 4
        ld #24, t1
outer3: ld #3, t3
inner3: nop
        sub #1, t3
        nop
        bcc.nz t3, inner3
        sub #1, t1
        nop
        nop
        nop
branch3:
        bcc.nz t1, outer3
        nop
        nop
halt:   b halt
