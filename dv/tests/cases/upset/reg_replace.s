; Register parity upsets that a later write replaces or that a packet reads. The testbench
; flips one parity bit before the first packet: of r4 or r5 in the speculative pointer file, of
; reta or brc1 in the committed flow registers, or of t3. Each run upsets one of them.
; - amov writes r4 without reading it, so an upset of r4 is gone and the run is bit-exact.
; - The 32-bit window store replaces reta whole, so the window read that follows finds good
;   parity in the committed copy.
; - A 16-bit window store reads the register it writes, also where it replaces it whole, so an
;   upset of brc1 or t3 faults its store with slot 10.
; - aadd reads r5, so an upset of r5 faults that packet with slot 10.
        .equ VECTORS, 0x0800
        .equ RETA_WINDOW, 0x8030        ; 0x8000 + 2 x 0x18
        .equ BRC1_WINDOW, 0x8036        ; 0x8000 + 2 x 0x1b
        .equ T3_WINDOW, 0x800e          ; 0x8000 + 2 x 0x07
        .data 0x0a00
v:      .word 0x0011, 0x0022, 0x0033, 0x0044
        .org 0
        ld #0x7e00, ssp
        ld #VECTORS, vbr
mov_dst:
        amov #v, r4
        ld *r4+, t0
        ldl #0x012345, a0
        stl a0, *(#RETA_WINDOW)
        nop
        nop
        nop
        ld *(#RETA_WINDOW), t2
brc1_store:
        st #5, *(#BRC1_WINDOW)
t3_store:
        st #6, *(#T3_WINDOW)
add_dst:
        aadd #v+1, r5
        ld *r5, t1
halt:   b halt

parity_handler:
        ld #10, trn1
        b halt

        .org VECTORS + 8 * 10
        b parity_handler
        .org VECTORS + 8 * 2
        ld #2, trn1
        b halt
