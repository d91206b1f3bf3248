; The error NMI requested over JTAG while the core is halted in the run and while it is halted
; on reset before its first packet, and user mode written there. vbr stays at its reset value
; 0, so the vectors sit below the boot address. The NMI handler clears NMI_STATUS and counts
; its entries. The handler of an MPU fetch violation (slot 4), which a user fetch outside every
; region takes, counts its entries and starts again in supervisor mode. The testbench writes
; STOP over JTAG when it is done.
        .equ STOP, 0x3f00
        .equ NMI_COUNT, 0x3f10
        .equ FETCH_FAULTS, 0x3f11
        .equ NMI_STATUS, 0x8243
        .equ STACK, 0x7e00
; bench: +boot=100

; The words the program and the bench count in start at zero, whatever the DTCM held
        .data STOP
        .word 0
        .data NMI_COUNT
        .word 0, 0

        .org 8 * 1
        b nmi
        .org 8 * 4
        b fetch_fault

        .org 0x0100
start:  ld #STACK, ssp                  ; boot address
        ld #0, t1
loop:   add #1, t1
        st t1, *(#0x0100)
        ld *(#STOP), t3
        bcc.z t3, loop
halt:   b halt

nmi:    st #2, *(#NMI_STATUS)           ; bit 1, uncorrectable error outside a packet
        ld *(#NMI_COUNT), t2
        add #1, t2
        st t2, *(#NMI_COUNT)
        reti

; The frame returns to user mode, so the handler drops it and starts again
fetch_fault:
        ld *(#FETCH_FAULTS), t2
        add #1, t2
        st t2, *(#FETCH_FAULTS)
        b start

        .data 0x2234
        .word 0x5a5a, 0xa5a5
