; Supervisor writes and reads every MPU register: start, end and the 24-bit extension keep all 16
; bits, and MPU_ATTR reads back only its listed bits (15, 14 and 5 to 0). A data region without
; supervisor rights over the block is written first, because no region applies to the MPU block.
; The unlisted words of the block read as zero, and a 32-bit read returns two registers
        .equ MPU, 0x8180
        st #0x8180, *(#MPU+28)          ; region 7: the MPU block, no rights
        st #0x81ff, *(#MPU+29)
        st #0x4000, *(#MPU+31)
        st #0xc000, *(#MPU+31)
        lda r1, #MPU
        ld #0x1357, t0
        ld #0x8000, t1
        rptb 7, last                    ; eight program regions, none over this code
        st t0, *r1+
        add #0x1111, t0
        st t0, *r1+
        add #0x1111, t0
        st t0, *r1+
        add #0x1111, t0
        add #0x0101, t1
last:   st t1, *r1+
        ld #0xffff, t2
        st t2, *(#MPU+3)                ; region 0 attributes, reserved bits set
        st t2, *(#MPU+7)
        ld #0x3fc0, t2
        st t2, *(#MPU+11)               ; only reserved bits
        lda r2, #MPU
        lda r3, #0x1000
        rpt 31
        mov *r2+, *r3+
        ld #0x5555, t3
        st t3, *(#MPU+0x20)
        st t3, *(#MPU+0x7f)
        ld *(#MPU+0x20), t2
        ld *(#MPU+0x7f), t3
        ld #0, t3
        st t3, *(#MPU+3)                ; every region off again
        st t3, *(#MPU+7)
        ldl *(#MPU+4), a0               ; 32-bit reads: MPU_LO[1] and MPU_HI[1]
        ldl *(#MPU+30), a1              ; MPU_EXT[7] and MPU_ATTR[7]
halt:   b halt
