; 32-bit accesses of both cores to their own unit registers: a pair store to MPU_LO[0] and
; MPU_HI[0] read back as a pair, a pair store of zeros to WDT_CTRL and WDT_LOAD read back as a
; pair, and a pair store to XPAGE and the unlisted word above it. MPU region 0 and the watchdog
; stay disabled. Each core keeps what it read.
; bench: +expect_words=3f00:1234,3f01:1,3f02:0,3f03:0,3f04:5678,3f08:1234,3f09:1,3f0a:0,3f0b:0,3f0c:5678,3f0f:1
        .equ CORE_ID, 0x8330
        .equ MPU_LO0, 0x8180
        .equ WDT_CTRL, 0x8240
        .equ XPAGE, 0x8300
        .equ DONE1, 0x3f0f
        ld *(#CORE_ID), t1
        bcc.ne t1, core1

; CORE 0
        ldl #0x00011234, a0
        stl a0, *(#MPU_LO0)
        ldl *(#MPU_LO0), a1
        stl a1, *(#0x3f00)
        ldl #0, a2
        stl a2, *(#WDT_CTRL)
        ldl #0x00010001, a2
        ldl *(#WDT_CTRL), a2
        stl a2, *(#0x3f02)
        ldl #0x00005678, a0
        stl a0, *(#XPAGE)
        ld *(#XPAGE), t0
        st t0, *(#0x3f04)
wait:   ld *(#DONE1), t0
        bcc.eq t0, wait
halt:   b halt

; CORE 1
core1:  ldl #0x00011234, a0
        stl a0, *(#MPU_LO0)
        ldl *(#MPU_LO0), a1
        stl a1, *(#0x3f08)
        ldl #0, a2
        stl a2, *(#WDT_CTRL)
        ldl #0x00010001, a2
        ldl *(#WDT_CTRL), a2
        stl a2, *(#0x3f0a)
        ldl #0x00005678, a0
        stl a0, *(#XPAGE)
        ld *(#XPAGE), t0
        st t0, *(#0x3f0c)
        st #1, *(#DONE1)
halt1:  b halt1
