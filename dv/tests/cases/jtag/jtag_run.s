; Halt, step and resume over JTAG, with registers read and written while the core is halted.
; The loop depends on t0 to t3, so a register written over JTAG shows in the stores. The
; testbench writes STOP over JTAG when it is done. The ccall in the loop falls through, and the
; second watchpoint on its frame address must never match.
        .equ STOP, 0x3f00
        .equ OUT, 0x1600
        .equ WATCH, 0x1680              ; stored once per round, the watchpoint's word
        .equ FRAME, 0x1690              ; frame of the ccall, were it taken

        lda r1, #OUT
        ld #32, bk1
        ld #OUT, bsa1
        ld #0x0100, t0
        ld #0x0203, t1
        ld #0x0405, t2
        ld #0, a0
        ld #0, r7
        ld #FRAME+4, sp
loop:   add t0, t1
        add t1, t2
        st t1, *r1+%
        st t2, *r1+%
        mov t2, t3
        add #1, t0
        ccall.nz r7, bad                ; falls through, right before the watched store
        st t0, *(#WATCH)
        add *(#OUT), a0
        ld *(#STOP), t3
        bcc.z t3, loop
        stl a0, *(#OUT+0x40)
halt:   b halt

bad:    ld #0x0bad, t3
        b halt
