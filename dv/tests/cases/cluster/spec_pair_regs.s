; 32-bit core accesses to the unit registers of a tile in the cluster build, from both cores at once: stl and ldl
; on the MPU_LO and MPU_HI pair of region 1 (disabled), ldl of the region's EXT and ATTR pair,
; stl to XPAGE, whose upper word reads zero and ignores writes, and ldl of it back.
        .equ CORE_ID, 0x8330
        .equ MPU1, 0x8184
        .equ XPAGE, 0x8300
        ld *(#CORE_ID), t1
        ldl #0x00011234, a0
        ldl #0xffff0005, a1
        bcc.eq t1, core0
        ldl #0x00025678, a0
        ldl #0xffff0006, a1
core0:
access: stl a0, *(#MPU1)
        ldl *(#MPU1), a2
        ldl *(#MPU1 + 2), a3
        stl a1, *(#XPAGE)
        ldl *(#XPAGE), a3
        ldl #0x00000000, a1
        stl a1, *(#XPAGE)
        ldl *(#XPAGE), a2
halt:   b halt
