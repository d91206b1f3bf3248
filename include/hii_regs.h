/* Memory-mapped registers of the Hiiumaa-DSP complex, as seen by software. */
#ifndef HII_REGS_H
#define HII_REGS_H

/* Data-space word addresses as seen by the core. The AXI slave reaches the same
 * registers at byte address HII_SLAVE_MMR_BASE + 2 * (address - HII_MMR_BASE). */
#define HII_MMR_BASE            0x8000u
#define HII_SLAVE_ITCM_BASE     0x00000000u
#define HII_SLAVE_DTCM_BASE     0x00100000u
#define HII_SLAVE_MMR_BASE      0x00200000u
#define HII_SLAVE_MMR1_BASE     0x00200800u /* core 1's window, cluster build */
#define HII_SLAVE_ITCM1_BASE    0x00400000u /* core 1's ITCM, cluster build */
#define HII_EXT_DATA_BASE       0xC000u
#define HII_EXT_PROG_BASE       0x100000u

/* CORE REGISTER WINDOW */
#define HII_CORE_REG(index)     (0x8000u + 2u * (index))
#define HII_CORE_REG_HI(index)  (0x8000u + 2u * (index) + 1u)

#define HII_REG_A0    0x00u
#define HII_REG_A1    0x01u
#define HII_REG_A2    0x02u
#define HII_REG_A3    0x03u
#define HII_REG_T0    0x04u
#define HII_REG_T1    0x05u
#define HII_REG_T2    0x06u
#define HII_REG_T3    0x07u
#define HII_REG_R0    0x08u /* r0..r7 at 0x08..0x0F */
#define HII_REG_C     0x10u
#define HII_REG_SP    0x11u
#define HII_REG_SSP   0x12u
#define HII_REG_TRN0  0x13u
#define HII_REG_TRN1  0x14u
#define HII_REG_ST0   0x15u
#define HII_REG_ST1   0x16u
#define HII_REG_ST2   0x17u
#define HII_REG_RETA  0x18u
#define HII_REG_CFCT  0x19u
#define HII_REG_BRC0  0x1Au
#define HII_REG_BRC1  0x1Bu
#define HII_REG_RSA0  0x1Cu
#define HII_REG_REA0  0x1Du
#define HII_REG_RSA1  0x1Eu
#define HII_REG_REA1  0x1Fu
#define HII_REG_BK0   0x20u /* bk0..bk7 at 0x20..0x27 */
#define HII_REG_BKC   0x28u
#define HII_REG_VBR   0x29u
#define HII_REG_RPTC  0x2Au
#define HII_REG_BSA0  0x30u /* bsa0..bsa7 at 0x30..0x37 */
#define HII_REG_BSAC  0x38u

/* st0 */
#define HII_ST0_TC1       (1u << 0)
#define HII_ST0_TC2       (1u << 1)
#define HII_ST0_C         (1u << 2)
#define HII_ST0_OV(n)     (1u << (4 + (n)))

/* st1 */
#define HII_ST1_FRCT      (1u << 0)
#define HII_ST1_RDM       (1u << 1)
#define HII_ST1_SATD      (1u << 2)
#define HII_ST1_M40       (1u << 3)
#define HII_ST1_SXMD      (1u << 4)
#define HII_ST1_SATA      (1u << 5)
#define HII_ST1_INTM      (1u << 14)
#define HII_ST1_UM        (1u << 15)

/* cfct */
#define HII_CFCT_RPTC_MASK  0x00FFu
#define HII_CFCT_NMI_ENTRY  (1u << 11)
#define HII_CFCT_LINE_ENTRY (1u << 12)
#define HII_CFCT_RPT_ACT    (1u << 13)
#define HII_CFCT_RPTB0_ACT  (1u << 14)
#define HII_CFCT_RPTB1_ACT  (1u << 15)

/* Vector slots, at vbr + 8 * slot */
#define HII_SLOT_NMI          1u
#define HII_SLOT_ILLEGAL      2u
#define HII_SLOT_PRIVILEGE    3u
#define HII_SLOT_MPU_FETCH    4u
#define HII_SLOT_MPU_READ     5u
#define HII_SLOT_MPU_WRITE    6u
#define HII_SLOT_FETCH_BUS    7u
#define HII_SLOT_LOAD_BUS     8u
#define HII_SLOT_ECC          9u
#define HII_SLOT_PARITY       10u
#define HII_SLOT_TRAP         11u
#define HII_SLOT_DATA_ACCESS  12u
#define HII_SLOT_FETCH_ACCESS 13u
#define HII_SLOT_ENTRY_FAULT  14u
#define HII_SLOT_IRQ(n)       (16u + (n))
#define HII_SLOT_DOORBELL     80u

/* INTERRUPT CONTROLLER */
#define HII_ICFG(n)           (0x8100u + (n))
#define HII_ICFG_EN           (1u << 0)
#define HII_ICFG_EDGE         (1u << 1)
#define HII_ICFG_PRIO(p)      (((p) & 7u) << 4)
#define HII_IPEND(j)          (0x8140u + (j))
#define HII_IRUN              0x8144u
#define HII_DBCFG             0x8146u /* fields as ICFG, cluster build only */
#define HII_DBPEND            0x8147u
#define HII_DBPEND_PEND       (1u << 0)

/* MPU */
#define HII_MPU_LO(r)         (0x8180u + 4u * (r))
#define HII_MPU_HI(r)         (0x8181u + 4u * (r))
#define HII_MPU_EXT(r)        (0x8182u + 4u * (r))
#define HII_MPU_ATTR(r)       (0x8183u + 4u * (r))
#define HII_MPU_ATTR_EN       (1u << 15)
#define HII_MPU_ATTR_DATA     (1u << 14)
#define HII_MPU_ATTR_SR       (1u << 5)
#define HII_MPU_ATTR_SW       (1u << 4)
#define HII_MPU_ATTR_SX       (1u << 3)
#define HII_MPU_ATTR_UR       (1u << 2)
#define HII_MPU_ATTR_UW       (1u << 1)
#define HII_MPU_ATTR_UX       (1u << 0)

/* ERROR UNIT */
#define HII_FE_STATUS         0x8200u
#define HII_FE_ADDR_LO        0x8201u
#define HII_FE_ADDR_HI        0x8202u
#define HII_FE_SYND           0x8203u
#define HII_FE_CLEAR          0x8204u
#define HII_FE_STATUS_VALID   (1u << 15)
#define HII_FE_STATUS_UNCORR  (1u << 8)
#define HII_FE_STATUS_SOURCE  0x000Fu
#define HII_FE_SRC_MPU        8u
#define HII_FE_SRC_ICFG       9u
#define HII_FE_SRC_XPAGE      10u
#define HII_FE_SRC_ICCTRL     11u
#define HII_FE_SRC_WDT        12u
#define HII_FE_SRC_SCRUB      13u
#define HII_FE_SRC_DBG        14u
#define HII_FE_SRC_CLUSTER    15u
#define HII_CNT_ITCM_C        0x8210u
#define HII_CNT_ITCM_U        0x8211u
#define HII_CNT_TAG           0x8212u
#define HII_CNT_DATA          0x8213u
#define HII_CNT_REG           0x8214u
#define HII_CNT_AXI           0x8215u
#define HII_CNT_DTCM_C(b)     (0x8220u + (b))
#define HII_CNT_DTCM_U(b)     (0x8230u + (b))
#define HII_WDT_CTRL          0x8240u
#define HII_WDT_LOAD          0x8241u
#define HII_WDT_COUNT         0x8242u
#define HII_WDT_RESTART       0x5A5Au
#define HII_NMI_STATUS        0x8243u

/* COUNTERS, EXTERNAL DATA, CACHE, SCRUB */
#define HII_CYC_LO            0x8280u
#define HII_CYC_HI            0x8281u
#define HII_STALL_LO          0x8282u
#define HII_STALL_HI          0x8283u
#define HII_XPAGE             0x8300u
#define HII_ICCTRL            0x8310u
#define HII_ICCTRL_LOCK0      (1u << 0)
#define HII_ICCTRL_EN         (1u << 1)
#define HII_SCRUB_CTRL        0x8320u
#define HII_SCRUB_RATE        0x8321u
#define HII_SCRUB_ADDR        0x8322u
#define HII_SCRUB_FIXED       0x8323u

/* CLUSTER REGISTERS, shared by both cores. They exist only with CORES = 2, and in the
 * default build they read zero, so a semaphore read returns 0 and takes nothing. */
#define HII_CORE_ID           0x8330u
#define HII_DBELL(k)          (0x8332u + (k))
#define HII_DBELL_RING        (1u << 0)
#define HII_SEM(s)            (0x8338u + (s))
#define HII_SEM_COUNT         8u
#define HII_SEM_TAKEN         0x0001u   /* core read that took it */
#define HII_SEM_OWNED         (1u << 0) /* slave and debug read */
#define HII_SEM_OWNER         (1u << 1)

#endif
