/* ---------------------------------------------------------------------------
 * tmg_regs.h : registers, descriptors and records for firmware
 * --------------------------------------------------------------------------- */
#ifndef TMG_REGS_H
#define TMG_REGS_H

/* ===========================================================================
 * Register map (byte offsets from the APB base)
 * =========================================================================== */
#define TMG_REG_ID              0x000u
#define TMG_REG_CTRL            0x004u
#define TMG_REG_STATUS          0x008u
#define TMG_REG_IRQ_STATUS      0x00Cu
#define TMG_REG_IRQ_ENABLE      0x010u
#define TMG_REG_SCL_EN          0x014u
#define TMG_REG_HP_BASE_LO      0x020u
#define TMG_REG_HP_BASE_HI      0x024u
#define TMG_REG_HP_SIZE         0x028u
#define TMG_REG_HP_PI           0x02Cu
#define TMG_REG_HP_CI           0x030u
#define TMG_REG_NP_BASE_LO      0x040u
#define TMG_REG_NP_BASE_HI      0x044u
#define TMG_REG_NP_SIZE         0x048u
#define TMG_REG_NP_PI           0x04Cu
#define TMG_REG_NP_CI           0x050u
#define TMG_REG_CQ_BASE_LO      0x060u
#define TMG_REG_CQ_BASE_HI      0x064u
#define TMG_REG_CQ_SIZE         0x068u
#define TMG_REG_CQ_PI           0x06Cu
#define TMG_REG_CQ_CI           0x070u
#define TMG_REG_BP_SHIFT        0x080u
#define TMG_REG_BP_STABLE       0x084u
#define TMG_REG_BP_OSC          0x088u
#define TMG_REG_BP_NOPROG       0x08Cu
#define TMG_REG_WDOG_BP         0x090u
#define TMG_REG_WDOG_SCL        0x094u
#define TMG_REG_WDOG_UCI        0x098u
#define TMG_REG_ECC_CORR        0x0A0u
#define TMG_REG_ECC_UNCORR      0x0A4u
#define TMG_REG_ECC_FIRST       0x0A8u
#define TMG_REG_ECC_INJECT      0x0ACu
#define TMG_REG_INTERNAL_ERR    0x0B0u
#define TMG_REG_WDOG_EXP        0x0B4u
#define TMG_REG_BP_AMP          0x0C0u
#define TMG_REG_BP_SEED         0x0C4u
#define TMG_REG_BP_GATE         0x0C8u
#define TMG_REG_QUANT_M         0x0D0u

#define TMG_ID_VALUE            0x544D4701u

/* Reset values */
#define TMG_BP_SHIFT_RESET      0x0u
#define TMG_BP_STABLE_RESET     0x2u
#define TMG_BP_OSC_RESET        0x2u
#define TMG_BP_NOPROG_RESET     0x5u
#define TMG_WDOG_BP_RESET       0x02000u
#define TMG_WDOG_SCL_RESET      0x02000u
#define TMG_WDOG_UCI_RESET      0x10000u
#define TMG_SCL_EN_RESET        0x3u
#define TMG_BP_AMP_RESET        0x2u
#define TMG_BP_SEED_RESET       0xACE1u
#define TMG_BP_GATE_RESET       0x00030004u
#define TMG_QUANT_M_RESET       0x4u

/* Field masks of the settings registers */
#define TMG_BP_SHIFT_MASK       0x00000003u
#define TMG_BP_SHIFT_MAX        2u
#define TMG_BP_THRESHOLD_MASK   0x0000003Fu
#define TMG_WDOG_MASK           0x000FFFFFu

/* ===========================================================================
 * BP list mode: BP_AMP, BP_SEED and BP_GATE
 * =========================================================================== */
#define TMG_BP_AMP_MASK         0x0000001Fu   /* amplitude in 1/16 steps */
#define TMG_BP_SEED_MASK        0x0000FFFFu
#define TMG_BP_GATE_FLIPS(v)    ((v) & 0x3FFu)
#define TMG_BP_GATE_CONV        (1u << 16)
#define TMG_BP_GATE_OSC         (1u << 17)

/* ===========================================================================
 * Adaptive LLR quantization: QUANT_M (write only while no decode job is in flight)
 * =========================================================================== */
#define TMG_QUANT_M_MASK        0x0000001Fu   /* target mean magnitude M */

/* ===========================================================================
 * Error unit: ECC_FIRST and ECC_INJECT
 * =========================================================================== */
#define TMG_ECC_FIRST_VALID     (1u << 31)  /* write 1 to clear the capture */
#define TMG_ECC_FIRST_UNCORR    (1u << 30)
#define TMG_ECC_FIRST_MEM(v)    (((v) >> 28) & 0x3u)
#define TMG_ECC_FIRST_SYND(v)   (((v) >> 16) & 0x1FFu)
#define TMG_ECC_FIRST_ENGINE(v) (((v) >> 12) & 0x3u)   /* store: TMG_ENGINE_*, cache: 0 */
#define TMG_ECC_FIRST_WHERE(v)  ((v) & 0x3FFu)
#define TMG_ECC_FIRST_SLOT(v)   (((v) >> 5) & 0x7u)    /* store */
#define TMG_ECC_FIRST_ROW(v)    ((v) & 0x1Fu)          /* store */
#define TMG_ECC_FIRST_ENTRY(v)  ((v) & 0x3Fu)          /* outcome cache */
#define TMG_ECC_MEM_STORE       0u
#define TMG_ECC_MEM_CACHE       1u
#define TMG_ECC_INJECT_ARM      (1u << 0)
#define TMG_ECC_INJECT_DOUBLE   (1u << 1)
#define TMG_ECC_INJECT_PERSIST  (1u << 2)
#define TMG_ECC_INJECT_MEM(m)   (((m) & 0x3u) << 4)
#define TMG_ECC_INJECT_BIT0(b)  (((b) & 0xFFu) << 8)
#define TMG_ECC_INJECT_BIT1(b)  (((b) & 0xFFu) << 16)

/* ===========================================================================
 * CTRL
 * =========================================================================== */
#define TMG_CTRL_HP_EN          (1u << 0)
#define TMG_CTRL_NP_EN          (1u << 1)
#define TMG_CTRL_HP_ABORT       (1u << 8)   /* write 1 to set, reads 0 */
#define TMG_CTRL_NP_ABORT       (1u << 9)   /* write 1 to set, reads 0 */
#define TMG_CTRL_EN_MASK        0x00000003u

/* ===========================================================================
 * SCL_EN (a write that would clear both bits leaves SCL0 enabled)
 * =========================================================================== */
#define TMG_SCL_EN_SCL0         (1u << 0)
#define TMG_SCL_EN_SCL1         (1u << 1)
#define TMG_SCL_EN_MASK         0x00000003u

/* ===========================================================================
 * STATUS
 * =========================================================================== */
#define TMG_STATUS_HP_BUSY      (1u << 0)
#define TMG_STATUS_NP_BUSY      (1u << 1)
#define TMG_STATUS_HP_DRAINED   (1u << 2)
#define TMG_STATUS_NP_DRAINED   (1u << 3)
#define TMG_STATUS_HALTED       (1u << 4)
#define TMG_STATUS_FATAL        (1u << 5)
#define TMG_STATUS_CQ_FULL      (1u << 6)
#define TMG_STATUS_HP_ABORTING  (1u << 7)
#define TMG_STATUS_NP_ABORTING  (1u << 8)

/* ===========================================================================
 * IRQ_STATUS (write 1 to clear) and IRQ_ENABLE
 * =========================================================================== */
#define TMG_IRQ_RECORD          (1u << 0)
#define TMG_IRQ_HP_DRAINED      (1u << 1)
#define TMG_IRQ_NP_DRAINED      (1u << 2)
#define TMG_IRQ_FATAL           (1u << 3)
#define TMG_IRQ_ECC_UNCORR      (1u << 4)
#define TMG_IRQ_ECC_CORR        (1u << 5)
#define TMG_IRQ_WATCHDOG        (1u << 6)
#define TMG_IRQ_INTERNAL        (1u << 7)
#define TMG_IRQ_ALL             0xFFu

/* ===========================================================================
 * Rings
 * =========================================================================== */
#define TMG_RING_SIZE_MIN       2u
#define TMG_RING_SIZE_MAX       1024u
#define TMG_RING_SIZE_MASK      0x000007FFu
#define TMG_RING_INDEX_MASK     0x000003FFu
#define TMG_DESC_BYTES          64u
#define TMG_RECORD_BYTES        32u
#define TMG_DESC_BASE_ALIGN     64u
#define TMG_RECORD_BASE_ALIGN   32u
#define TMG_BASE_LO_DESC_MASK   0xFFFFFFC0u
#define TMG_BASE_LO_CQ_MASK     0xFFFFFFE0u
#define TMG_BASE_HI_MASK        0x000000FFu

/* ===========================================================================
 * Descriptor (16 little-endian words)
 * =========================================================================== */
/* Word 0 */
#define TMG_D_TYPE_SHIFT        0
#define TMG_D_TYPE_MASK         0xFu
#define TMG_D_OCC_START         (1u << 4)
#define TMG_D_LINK              (1u << 5)
#define TMG_D_BP_EN             (1u << 6)
#define TMG_D_QUANT             (1u << 7)   /* adaptive quantization, DCI and PBCH */
#define TMG_D_TERM_SHIFT        8
#define TMG_D_TERM_MASK         0x3u
#define TMG_D_LIST_SHIFT        10
#define TMG_D_LIST_MASK         0x3u
#define TMG_D_LOG2N_SHIFT       12
#define TMG_D_LOG2N_MASK        0xFu
#define TMG_D_TAG_SHIFT         16
#define TMG_D_TAG_MASK          0xFFFFu

/* Word 1 */
#define TMG_D_K_SHIFT           0
#define TMG_D_K_MASK            0x7FFu
#define TMG_D_E_SHIFT           16
#define TMG_D_E_MASK            0x3FFFu

/* Word 2 */
#define TMG_D_BP_ITER_SHIFT     0
#define TMG_D_BP_ITER_MASK      0x3Fu
#define TMG_D_BP_LIST_SHIFT     6
#define TMG_D_BP_LIST_MASK      0x3u     /* extra BP attempts, needs LIST >= 2 */
#define TMG_D_BP_SCALE_SHIFT    8
#define TMG_D_BP_SCALE_MASK     0x1Fu
#define TMG_D_RNTI_CNT_SHIFT    16
#define TMG_D_RNTI_CNT_MASK     0x7u
#define TMG_D_OCC_CNT_SHIFT     24
#define TMG_D_OCC_CNT_MASK      0x3Fu

/* Word 3 */
#define TMG_D_CCE_SHIFT         0
#define TMG_D_CCE_MASK          0xFFu
#define TMG_D_AGG_SHIFT         8
#define TMG_D_AGG_MASK          0x1Fu

/* Words 4 and 5: RNTI i in word 4 + i / 2, bits 16 * (i % 2) up */
#define TMG_D_RNTI_WORD(i)      (4u + (i) / 2u)
#define TMG_D_RNTI_SHIFT(i)     (16u * ((i) % 2u))
#define TMG_D_RNTI_MASK         0xFFFFu

/* Word indices; 40-bit addresses keep bits 39:32 in the next word */
#define TMG_D_WORD_CTRL         0
#define TMG_D_WORD_K_E          1
#define TMG_D_WORD_BP           2
#define TMG_D_WORD_CCE          3
#define TMG_D_WORD_RNTI01       4
#define TMG_D_WORD_RNTI23       5
#define TMG_D_WORD_IN_ADDR      6
#define TMG_D_WORD_LINK_ADDR    8
#define TMG_D_WORD_OUT_ADDR     10
#define TMG_D_ADDR_HI_MASK      0xFFu
#define TMG_D_OUT_ADDR_ALIGN    16u

/* Job types */
#define TMG_JOB_DCI             1u
#define TMG_JOB_PBCH            2u
#define TMG_JOB_UCI             3u

/* Termination modes */
#define TMG_TERM_G              0u
#define TMG_TERM_CRC            1u
#define TMG_TERM_BOTH           2u
#define TMG_TERM_RESERVED       3u

/* Limits checked on every descriptor */
#define TMG_LOG2N_MIN           5u
#define TMG_LOG2N_MAX_DECODE    9u
#define TMG_LOG2N_MAX_UCI       10u
#define TMG_DCI_K_MIN           36u
#define TMG_DCI_K_MAX           164u
#define TMG_PBCH_K              56u
#define TMG_UCI_A_MIN           12u
#define TMG_UCI_A_MAX           1706u
#define TMG_E_MAX               8192u
#define TMG_OCC_MAX             48u
#define TMG_RNTI_MAX            4u
#define TMG_BP_ITER_MIN         1u
#define TMG_BP_ITER_MAX         63u
#define TMG_BP_SCALE_MIN        1u
#define TMG_BP_SCALE_MAX        16u
#define TMG_BP_LIST_MAX         3u
#define TMG_BP_LIST_L_MIN       2u       /* smallest LIST (log2 L) with BP_LIST > 0 */

/* ===========================================================================
 * Completion record (8 little-endian words)
 * =========================================================================== */
/* Word 0 */
#define TMG_R_PHASE             (1u << 0)
#define TMG_R_RING              (1u << 1)   /* 0 high priority, 1 normal */
#define TMG_R_FOUND             (1u << 2)
#define TMG_R_FOLLOWER          (1u << 3)
#define TMG_R_STATUS_SHIFT      8
#define TMG_R_STATUS_MASK       0xFFu
#define TMG_R_TAG_SHIFT         16
#define TMG_R_TAG_MASK          0xFFFFu

/* Word 1 */
#define TMG_R_SEQ_SHIFT         0
#define TMG_R_SEQ_MASK          0xFFFFu
#define TMG_R_RNTI_SHIFT        16
#define TMG_R_RNTI_MASK         0xFFFFu

/* Word 2 */
#define TMG_R_RNTI_IDX_SHIFT    0
#define TMG_R_RNTI_IDX_MASK     0x3u
#define TMG_R_ENGINE_SHIFT      2
#define TMG_R_ENGINE_MASK       0x3u
#define TMG_R_BP_ITERS_SHIFT    4
#define TMG_R_BP_ITERS_MASK     0x3Fu
#define TMG_R_BP_CLASS_SHIFT    10
#define TMG_R_BP_CLASS_MASK     0x7u
#define TMG_R_RETRIED           (1u << 13)
#define TMG_R_METRIC_SHIFT      14
#define TMG_R_METRIC_MASK       0x3FFu
#define TMG_R_BP_EXTRA_SHIFT    24
#define TMG_R_BP_EXTRA_MASK     0x3u     /* extra BP attempts run */
#define TMG_R_Q_SHIFT_SHIFT     26
#define TMG_R_Q_SHIFT_MASK      0xFu     /* shift s, two's complement -2 to +4 */
#define TMG_R_Q_SHIFT_VALUE(f)  ((int)((f) ^ 0x8u) - 8)   /* field to signed s */

/* Word 3 */
#define TMG_R_LEADER_SHIFT      0
#define TMG_R_LEADER_MASK       0x3FFu

/* Payload bit a_i is record bit 112 + i: byte 14 + i / 8, bit i % 8 */
#define TMG_R_PAYLOAD_BIT       112u
#define TMG_R_PAYLOAD_BYTE      14u
#define TMG_R_PAYLOAD_BITS      144u
#define TMG_A_MAX               140u

#define TMG_R_WORD_FLAGS        0
#define TMG_R_WORD_SEQ          1
#define TMG_R_WORD_BP           2
#define TMG_R_WORD_LEADER       3

/* Engines */
#define TMG_ENGINE_NONE         0u
#define TMG_ENGINE_BP           1u
#define TMG_ENGINE_SCL          2u    /* SCL0 */
#define TMG_ENGINE_SCL0         2u
#define TMG_ENGINE_SCL1         3u

/* BP termination classes */
#define TMG_BPC_NOT_RUN         0u
#define TMG_BPC_RESOLVED        1u
#define TMG_BPC_CONVERGED       2u
#define TMG_BPC_OSCILLATION     3u
#define TMG_BPC_UNCONVERGED     4u
#define TMG_BPC_WATCHDOG        5u

/* ===========================================================================
 * Status codes
 * =========================================================================== */
#define TMG_ST_OK               0x00u
#define TMG_ST_NOT_FOUND        0x01u
#define TMG_ST_ERR_TYPE         0x10u
#define TMG_ST_ERR_N            0x11u
#define TMG_ST_ERR_K            0x12u
#define TMG_ST_ERR_E            0x13u
#define TMG_ST_ERR_K_N          0x14u
#define TMG_ST_ERR_K_E          0x15u
#define TMG_ST_ERR_UCI_CB       0x16u
#define TMG_ST_ERR_OCC          0x17u
#define TMG_ST_ERR_RNTI         0x18u
#define TMG_ST_ERR_TERM         0x19u
#define TMG_ST_ERR_BP           0x1Au
#define TMG_ST_ERR_LINK         0x1Bu
#define TMG_ST_ERR_ALIGN        0x1Cu
#define TMG_ST_ERR_OCC_VISIBLE  0x1Du
#define TMG_ST_ERR_DESC_SLVERR  0x20u
#define TMG_ST_ERR_DESC_DECERR  0x21u
#define TMG_ST_ERR_RD_SLVERR    0x22u
#define TMG_ST_ERR_RD_DECERR    0x23u
#define TMG_ST_ERR_WR_SLVERR    0x24u
#define TMG_ST_ERR_WR_DECERR    0x25u
#define TMG_ST_ERR_ECC          0x30u
#define TMG_ST_ERR_WATCHDOG     0x31u
#define TMG_ST_UNSUPPORTED      0x3Fu
#define TMG_ST_ABORTED          0x40u

#endif /* TMG_REGS_H */
