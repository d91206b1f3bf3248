; idle with INTM set: sleeps until interrupt line 0 (enabled, level) is pending, then continues after
; idle without entering. The testbench must raise interrupt line 0 some cycles after idle commits,
; or the program never leaves idle.
        .equ ICFG0, 0x8100
        st #0x0071, *(#ICFG0)           ; enable, level, priority 7
        ld #1, t0
        idle
        add #1, t0                      ; runs after the wake-up
        st #0x0000, *(#ICFG0)
halt:   b halt
