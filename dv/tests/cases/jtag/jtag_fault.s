; Steps of faulting and trapping packets, and a breakpoint on the packet behind a fault. Each
; pass makes a data access outside every region (slot 12), whose handler returns past the
; packet behind it, and a trap (slot 11), whose handler returns to the next packet. The table
; at PCS gives the testbench the addresses it sets breakpoints on. The testbench writes STOP
; over JTAG when it is done.
        .equ STOP, 0x3f00
        .equ PCS, 0x3f80
        .equ VECTORS, 0x4000
        .equ FAULTS, 0x0100
        .equ TRAPS, 0x0101

        ld #0x7e00, ssp
        ld #VECTORS, vbr
        ld #0x0100, t0
        ld #0, t1
loop:   add #1, t0
        st t0, *(#0x0110)
fault:  ld *(#0x9000), t3               ; data access fault, slot 12
behind: ld #0xdead, t3                  ; skipped by the handler, never runs
        add #1, t1
resume: add t0, t1
trap:   trap
        st t1, *(#0x0111)
        ld *(#STOP), t3
        bcc.z t3, loop
halt:   b halt

access_fault:
        ld *(#FAULTS), t2
        add #1, t2
        st t2, *(#FAULTS)
        ld #resume, reta
        reti

trapped:
        ld *(#TRAPS), t2
        add #1, t2
        st t2, *(#TRAPS)
        reti

        .org VECTORS + 8 * 11
        b trapped
        .org VECTORS + 8 * 12
        b access_fault

        .data PCS
        .word fault, behind, resume, trap
