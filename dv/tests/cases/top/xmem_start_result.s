; Design review R2-1: a START write to a device and a load of its RESULT register right behind
; it, in 32 and 16 bits; the load must wait for the write response. Then RESULT loads behind
; older packets that fault at W (an access outside every data region, an illegal instruction,
; a load bus error): the faulting packet's handler resumes after it, so each RESULT load runs
; once and the device must see exactly one read for each.
; bench: +xmem_error=40000200:40000201
        .equ VECTORS, 0x4000
        .equ XPAGE, 0x8300
        .equ START, 0xc000
        .equ RESULT, 0xc004
        ld #0x7e00, ssp
        ld #VECTORS, vbr
        ld #0x100, t0
        st t0, *(#XPAGE)                ; device page
        ldl #0x12345678, a0
        stl a0, *(#START)
        ldl *(#RESULT), a1              ; right behind the store
        ldl #0x0badcafe, a0
        stl a0, *(#START)
        nop
        ldl *(#RESULT), a2
        st #0x1111, *(#START)           ; low half
        st #0x2222, *(#START+1)         ; high half
        ld *(#RESULT), t1
        ld *(#RESULT+1), t2
        ld #1, t3
        st t3, *(#START)
        add #1, t3
        st t3, *(#START)
        add #1, t3
        st t3, *(#START)
        add #1, t3
        st t3, *(#START)
        add #1, t3
        st t3, *(#START)                ; five stores in a row, the buffer holds four
        ldl *(#RESULT), a3

        ldl #0x00c0ffee, a0
        stl a0, *(#START)
        ld #resume1, r7
fault1: ld *(#0x8400), r0               ; slot 12 at W
resume1:
        ldl *(#RESULT), a1
        ld #resume2, r7
fault2: .byte 0x58                      ; reserved opcode: slot 2
resume2:
        ldl *(#RESULT), a2
        ld #0, t0
        st t0, *(#XPAGE)
        ld #resume3, r7
fault3: ld *(#0xc100), r0               ; answers SLVERR: slot 8
resume3:
        ld #0x100, t0
        st t0, *(#XPAGE)
        ldl *(#RESULT), a3
        st #0x0d0e, *(#START)
        lda r2, #0x8400
        lda r3, #RESULT
        ld #resume4, r7
        ld *r2, r0 || ld *r3, r1        ; the faulting packet itself loads RESULT
resume4:
        nop
halt:   b halt

; Fault handlers: count the entry, then resume at the address in r7
resume: add #1, r6
        mov r7, reta
        reti

        .org VECTORS + 8 * 2
        b resume
        .org VECTORS + 8 * 8
        b resume
        .org VECTORS + 8 * 12
        b resume
        .org VECTORS + 8 * 1
        ld #1, trn1
        b halt
