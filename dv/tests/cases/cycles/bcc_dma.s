; Adjacent conditional branches while the slave port writes the ITCM (+itcm_dma), so that DMA
; takes fetch cycles from the alternate fills. Each second branch is mispredicted to a packet of
; 6 bytes at byte 3 of its word, beyond the bytes the queue holds.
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
first0:
        bcc.z a0, bad0
second0:
        bcc.nz a0, target0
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
target0:
        add a2, a3 || ld #0x66, t3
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
        nop
first1:
        bcc.z a0, bad1
second1:
        bcc.nz a0, target1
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
target1:
        add a2, a3 || ld #0x66, t3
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
        nop
        nop
first2:
        bcc.z a0, bad2
second2:
        bcc.nz a0, target2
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
target2:
        add a2, a3 || ld #0x66, t3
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
        nop
        nop
        nop
first3:
        bcc.z a0, bad3
second3:
        bcc.nz a0, target3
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
target3:
        add a2, a3 || ld #0x66, t3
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
first4:
        bcc.z a0, bad4
second4:
        bcc.nz a0, target4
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
target4:
        add a2, a3 || ld #0x66, t3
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
        nop
first5:
        bcc.z a0, bad5
second5:
        bcc.nz a0, target5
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
target5:
        add a2, a3 || ld #0x66, t3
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
        nop
        nop
first6:
        bcc.z a0, bad6
second6:
        bcc.nz a0, target6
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
target6:
        add a2, a3 || ld #0x66, t3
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
        nop
        nop
        nop
first7:
        bcc.z a0, bad7
second7:
        bcc.nz a0, target7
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
target7:
        add a2, a3 || ld #0x66, t3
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
first8:
        bcc.z a0, bad8
second8:
        bcc.nz a0, target8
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
target8:
        add a2, a3 || ld #0x66, t3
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
        nop
first9:
        bcc.z a0, bad9
second9:
        bcc.nz a0, target9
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
target9:
        add a2, a3 || ld #0x66, t3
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
        nop
        nop
first10:
        bcc.z a0, bad10
second10:
        bcc.nz a0, target10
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
target10:
        add a2, a3 || ld #0x66, t3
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
        nop
        nop
        nop
first11:
        bcc.z a0, bad11
second11:
        bcc.nz a0, target11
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
target11:
        add a2, a3 || ld #0x66, t3
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        nop
halt:   b halt
; a target of its own for each first branch
bad0:   ld #0xbad, t3
        b halt
bad1:   ld #0xbad, t3
        b halt
bad2:   ld #0xbad, t3
        b halt
bad3:   ld #0xbad, t3
        b halt
bad4:   ld #0xbad, t3
        b halt
bad5:   ld #0xbad, t3
        b halt
bad6:   ld #0xbad, t3
        b halt
bad7:   ld #0xbad, t3
        b halt
bad8:   ld #0xbad, t3
        b halt
bad9:   ld #0xbad, t3
        b halt
bad10:   ld #0xbad, t3
        b halt
bad11:   ld #0xbad, t3
        b halt
