; Breakpoints on wrong paths of mispredicted branches, which must never halt the core. A forward
; bcc that is always taken is predicted not taken while the BTB has no entry for it, and a
; backward bcc that is never taken is predicted taken, so both fetch a path that never runs.
; isync in every pass discards what the front end has learnt. The table at PCS gives the
; testbench the addresses it sets breakpoints on. The testbench writes STOP over JTAG when it
; is done.
        .equ STOP, 0x3f00
        .equ PCS, 0x3f80
        .equ PASSES, 0x0100

        ld #1, t1
        ld #0, t0
        b start
back:   ld #0xbad, t3                   ; wrong path of the backward branch
        b halt
start:  ld #0, a0
loop:   isync
        add #1, t0
        bcc.nz t1, over                 ; forward, always taken
ahead:  ld #0xdead, t3                  ; wrong path of the forward branch
        add #1, t2
over:   add #3, a0
        st t0, *(#PASSES)
        bcc.z t1, back                  ; backward, never taken
after:  add #2, t2
        ld *(#STOP), t3
        bcc.z t3, loop
halt:   b halt

        .data PCS
        .word ahead, back, over, after
