/* ============================================================================
 * snd_regs.h : Soundings-AMO APB register map
 * ========================================================================== */

#ifndef SND_REGS_H
#define SND_REGS_H

/* Bus */
#define SND_APB_ADDR_W                   12u
#define SND_APB_DATA_W                   32u

/* ----------------------------------------------------------------------------
 * Register offsets
 * ------------------------------------------------------------------------- */

/* Identification and modes */
#define SND_REG_ID                       0x000u
#define SND_REG_MODE                     0x004u
#define SND_REG_WB_DELAY                 0x008u

/* Patrol scrub */
#define SND_REG_PATROL_CTRL              0x010u
#define SND_REG_PATROL_IVL               0x014u
#define SND_REG_PATROL_BASE_LO           0x018u
#define SND_REG_PATROL_BASE_HI           0x01cu
#define SND_REG_PATROL_LIM_LO            0x020u
#define SND_REG_PATROL_LIM_HI            0x024u
#define SND_REG_PATROL_POS_LO            0x028u
#define SND_REG_PATROL_POS_HI            0x02cu
#define SND_REG_PATROL_PASSES            0x030u

/* Device marks, one per subchannel */
#define SND_REG_MARK0                    0x040u
#define SND_REG_MARK1                    0x044u

/* Interrupt */
#define SND_REG_IRQ_STATUS               0x050u
#define SND_REG_IRQ_ENABLE               0x054u
#define SND_REG_CE_THRESHOLD             0x058u

/* Error record FIFO */
#define SND_REG_LOG_STATUS               0x060u
#define SND_REG_LOG_POP                  0x064u
#define SND_REG_LOG_DATA0                0x068u
#define SND_REG_LOG_DATA1                0x06cu

/* Retained line cache */
#define SND_REG_RETAIN_CTRL              0x070u
#define SND_REG_RETAIN_LOOKUP0           0x074u
#define SND_REG_RETAIN_HIT0              0x078u
#define SND_REG_RETAIN_LOOKUP1           0x07cu
#define SND_REG_RETAIN_HIT1              0x080u

/* Requester admission limits */
#define SND_REG_ADMIT_CTRL               0x090u
#define SND_REG_ADMIT_QUERY              0x094u
#define SND_REG_ADMIT_LIMIT              0x0a0u
#define SND_REG_ADMIT_COUNT              0x0b0u
#define SND_REG_ADMIT_HELD               0x0c0u
#define SND_REG_ADMIT_CLASS              0x1c0u

/* Counters */
#define SND_REG_CE_COUNT                 0x100u
#define SND_REG_UE_COUNT0                0x180u
#define SND_REG_UE_COUNT1                0x184u

/* Corrected-error counter of device d on subchannel s (0 or 1). d is the x4
 * device (0 to 9), or the x8 device (0 to 4) with MODE.ECC_X8 set. */
#define SND_DEVICES                      10u
#define SND_REG_CE_COUNT_OF(s, d)        (SND_REG_CE_COUNT + 4u * (SND_DEVICES * (unsigned)(s) + (unsigned)(d)))

/* ADMIT_LIMITn, ADMIT_COUNTn and ADMIT_HELDn of class c (0 to 3), and the
 * ADMIT_CLASSn register and bit position of requester r (0 to 255) */
#define SND_ADMIT_CLASSES                4u
#define SND_ADMIT_REQUESTERS             256u
#define SND_REG_ADMIT_LIMIT_OF(c)        (SND_REG_ADMIT_LIMIT + 4u * (unsigned)(c))
#define SND_REG_ADMIT_COUNT_OF(c)        (SND_REG_ADMIT_COUNT + 4u * (unsigned)(c))
#define SND_REG_ADMIT_HELD_OF(c)         (SND_REG_ADMIT_HELD + 4u * (unsigned)(c))
#define SND_REG_ADMIT_CLASS_OF(r)        (SND_REG_ADMIT_CLASS + 4u * ((unsigned)(r) / 16u))
#define SND_ADMIT_CLASS_LSB_OF(r)        (2u * ((unsigned)(r) % 16u))

/* ----------------------------------------------------------------------------
 * Fields: bit positions, masks and reset values
 * ------------------------------------------------------------------------- */

/* ID, read-only */
#define SND_ID_VALUE                     0x534e4401u

/* MODE */
#define SND_MODE_STRICT                  0u
#define SND_MODE_UE_ERROR                1u
#define SND_MODE_DEMAND_SCRUB            2u
#define SND_MODE_ECC_X8                  3u
#define SND_MODE_STRICT_MASK             (1u << SND_MODE_STRICT)
#define SND_MODE_UE_ERROR_MASK           (1u << SND_MODE_UE_ERROR)
#define SND_MODE_DEMAND_SCRUB_MASK       (1u << SND_MODE_DEMAND_SCRUB)
#define SND_MODE_ECC_X8_MASK             (1u << SND_MODE_ECC_X8)
#define SND_MODE_RESET                   0x00000004u

/* WB_DELAY, idle cycles before a dirty idle line is written back */
#define SND_WB_DELAY_MASK                0x0000ffffu
#define SND_WB_DELAY_RESET               64u

/* MARK0 and MARK1. A device above 9 with VALID set marks nothing. */
#define SND_MARK_DEVICE_LSB              0u
#define SND_MARK_VALID                   8u
#define SND_MARK_DEVICE_MASK             (0xfu << SND_MARK_DEVICE_LSB)
#define SND_MARK_VALID_MASK              (1u << SND_MARK_VALID)

/* PATROL_CTRL */
#define SND_PATROL_CTRL_ENABLE           0u
#define SND_PATROL_CTRL_ENABLE_MASK      (1u << SND_PATROL_CTRL_ENABLE)
#define SND_PATROL_CTRL_RESET            0x00000000u

/* PATROL_IVL, cycles between scrub requests (0 counts as 1) */
#define SND_PATROL_IVL_MASK              0x00ffffffu
#define SND_PATROL_IVL_RESET             4096u

/* PATROL_BASE, PATROL_LIM and PATROL_POS hold a channel line index
 * (address bits 39:6): bits 31:0 in the LO register, 33:32 in the HI one.
 * PATROL_POS_HI returns the upper bits taken when PATROL_POS_LO was last
 * read, so the position is read LO first, then HI. */
#define SND_CH_LINE_SHIFT                6u
#define SND_PATROL_HI_W                  2u
#define SND_PATROL_HI_MASK               0x00000003u
#define SND_PATROL_BASE_RESET            0x00000000u
#define SND_PATROL_LIM_RESET             0x00000000u

/* IRQ_STATUS (write one to clear) and IRQ_ENABLE */
#define SND_IRQ_CE_THRESHOLD             0u
#define SND_IRQ_UE                       1u
#define SND_IRQ_CE_THRESHOLD_MASK        (1u << SND_IRQ_CE_THRESHOLD)
#define SND_IRQ_UE_MASK                  (1u << SND_IRQ_UE)
#define SND_IRQ_ENABLE_RESET             0x00000000u

/* CE_THRESHOLD, and the counters CE_COUNT and UE_COUNTn (a write clears) */
#define SND_CE_THRESHOLD_RESET           0x0000ffffu
#define SND_COUNT_MASK                   0x0000ffffu

/* LOG_STATUS. A write clears OVERFLOW. */
#define SND_LOG_DEPTH                    16u
#define SND_LOG_STATUS_COUNT_LSB         0u
#define SND_LOG_STATUS_COUNT_W           5u
#define SND_LOG_STATUS_OVERFLOW_LSB      16u
#define SND_LOG_STATUS_COUNT_MASK        (0x1fu << SND_LOG_STATUS_COUNT_LSB)
#define SND_LOG_STATUS_OVERFLOW_MASK     (0xffffu << SND_LOG_STATUS_OVERFLOW_LSB)

/* LOG_DATA0 holds bits 31:0 of the record's channel line index, whose bit 0
 * is the subchannel. LOG_DATA1 holds the rest of the head record. X8 is the
 * mode the line was decoded under, and DEVICE is an x8 device when it is set. */
#define SND_LOG_DATA1_LINE_HI_LSB        0u
#define SND_LOG_DATA1_DEVICE_LSB         8u
#define SND_LOG_DATA1_UE                 16u
#define SND_LOG_DATA1_PATROL             17u
#define SND_LOG_DATA1_X8                 18u
#define SND_LOG_DATA1_VALID              31u
#define SND_LOG_DATA1_LINE_HI_MASK       (0x3u << SND_LOG_DATA1_LINE_HI_LSB)
#define SND_LOG_DATA1_DEVICE_MASK        (0xfu << SND_LOG_DATA1_DEVICE_LSB)
#define SND_LOG_DATA1_UE_MASK            (1u << SND_LOG_DATA1_UE)
#define SND_LOG_DATA1_PATROL_MASK        (1u << SND_LOG_DATA1_PATROL)
#define SND_LOG_DATA1_X8_MASK            (1u << SND_LOG_DATA1_X8)
#define SND_LOG_DATA1_VALID_MASK         (1u << SND_LOG_DATA1_VALID)

/* RETAIN_CTRL. RETAIN_LOOKUPn and RETAIN_HITn are read-only 32-bit counters
 * that saturate and are cleared by reset alone. */
#define SND_RETAIN_CTRL_ENABLE           0u
#define SND_RETAIN_CTRL_MIN_OPS_LSB      8u
#define SND_RETAIN_CTRL_ENABLE_MASK      (1u << SND_RETAIN_CTRL_ENABLE)
#define SND_RETAIN_CTRL_MIN_OPS_MASK     (0xffu << SND_RETAIN_CTRL_MIN_OPS_LSB)
#define SND_RETAIN_CTRL_RESET            0x00000200u

/* ADMIT_CTRL. YIELD_OPS reads back as written, and the contexts take 0 as 1. */
#define SND_ADMIT_CTRL_ENABLE            0u
#define SND_ADMIT_CTRL_YIELD_OPS_LSB     8u
#define SND_ADMIT_CTRL_ENABLE_MASK       (1u << SND_ADMIT_CTRL_ENABLE)
#define SND_ADMIT_CTRL_YIELD_OPS_MASK    (0x7fu << SND_ADMIT_CTRL_YIELD_OPS_LSB)
#define SND_ADMIT_CTRL_RESET             0x00004000u

/* ADMIT_QUERY. CLASS and COUNT are read-only, and a read returns those of
 * REQUESTER in the cycle of the read. */
#define SND_ADMIT_QUERY_REQUESTER_LSB    0u
#define SND_ADMIT_QUERY_CLASS_LSB        8u
#define SND_ADMIT_QUERY_COUNT_LSB        16u
#define SND_ADMIT_QUERY_REQUESTER_MASK   (0xffu << SND_ADMIT_QUERY_REQUESTER_LSB)
#define SND_ADMIT_QUERY_CLASS_MASK       (0x3u << SND_ADMIT_QUERY_CLASS_LSB)
#define SND_ADMIT_QUERY_COUNT_MASK       (0x7ffu << SND_ADMIT_QUERY_COUNT_LSB)
#define SND_ADMIT_QUERY_RESET            0x00000000u

/* ADMIT_LIMITn. With ENABLE set, a REQ or CLASS of 0 fences the class off. */
#define SND_ADMIT_LIMIT_REQ_LSB          0u
#define SND_ADMIT_LIMIT_CLASS_LSB        11u
#define SND_ADMIT_LIMIT_LINES_LSB        22u
#define SND_ADMIT_LIMIT_REQ_MASK         (0x7ffu << SND_ADMIT_LIMIT_REQ_LSB)
#define SND_ADMIT_LIMIT_CLASS_MASK       (0x7ffu << SND_ADMIT_LIMIT_CLASS_LSB)
#define SND_ADMIT_LIMIT_LINES_MASK       (0xffu << SND_ADMIT_LIMIT_LINES_LSB)
#define SND_ADMIT_LIMIT_RESET            0x3fffffffu

/* ADMIT_COUNTn is read-only. ADMIT_HELDn is a 32-bit count that saturates
 * and that any write clears. ADMIT_CLASSn holds 2 bits per requester. */
#define SND_ADMIT_COUNT_MASK             0x000007ffu
#define SND_ADMIT_CLASS_W                2u
#define SND_ADMIT_CLASS_MASK             0x00000003u
#define SND_ADMIT_CLASS_RESET            0x00000000u

#endif /* SND_REGS_H */
