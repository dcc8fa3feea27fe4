/* =============================================================================
 * vz_regs.h : Vierzon-FHE register map for software
 * ============================================================================= */

#ifndef VZ_REGS_H
#define VZ_REGS_H

/* ---------------------------------------------------------------------------
 * Access types
 * --------------------------------------------------------------------------- */

/* one bit per type, so a register with two types carries both */
#define VZ_ACCESS_RO            (1u << 0)
#define VZ_ACCESS_RW            (1u << 1)
#define VZ_ACCESS_W1C           (1u << 2)
#define VZ_ACCESS_WO            (1u << 3)
#define VZ_ACCESS_WC            (1u << 4)

/* ---------------------------------------------------------------------------
 * Global registers
 * --------------------------------------------------------------------------- */

#define VZ_ID                   0x000u
#define VZ_CTRL                 0x004u
#define VZ_STATUS               0x008u
#define VZ_RETRY_LIMIT          0x00Cu
#define VZ_WDOG_DEFAULT         0x010u
#define VZ_DRAIN_TIMEOUT        0x014u
#define VZ_STARVE_LIMIT         0x018u
#define VZ_SCRUB_INTERVAL       0x01Cu
#define VZ_IRQ_STATUS           0x020u
#define VZ_IRQ_ENABLE           0x024u
#define VZ_QUEUE_FAILED         0x028u
#define VZ_ECC_CORR             0x030u
#define VZ_ECC_UNCORR           0x034u
#define VZ_JOB_ERR              0x038u
#define VZ_RETRIES              0x03Cu
#define VZ_FAULT_COUNT          0x040u
#define VZ_FAULT_POP            0x044u
#define VZ_FAULT_REC(w)         (0x048u + 4u * (w))
#define VZ_SEED_ADDR            0x060u
#define VZ_SEED_DATA            0x064u

/* access types */
#define VZ_ID_ACCESS                 VZ_ACCESS_RO
#define VZ_CTRL_ACCESS               VZ_ACCESS_RW
#define VZ_STATUS_ACCESS             VZ_ACCESS_RO
#define VZ_RETRY_LIMIT_ACCESS        VZ_ACCESS_RW
#define VZ_WDOG_DEFAULT_ACCESS       VZ_ACCESS_RW
#define VZ_DRAIN_TIMEOUT_ACCESS      VZ_ACCESS_RW
#define VZ_STARVE_LIMIT_ACCESS       VZ_ACCESS_RW
#define VZ_SCRUB_INTERVAL_ACCESS     VZ_ACCESS_RW
#define VZ_IRQ_STATUS_ACCESS         VZ_ACCESS_W1C
#define VZ_IRQ_ENABLE_ACCESS         VZ_ACCESS_RW
#define VZ_QUEUE_FAILED_ACCESS       VZ_ACCESS_W1C
#define VZ_ECC_CORR_ACCESS           (VZ_ACCESS_RO | VZ_ACCESS_WC)
#define VZ_ECC_UNCORR_ACCESS         (VZ_ACCESS_RO | VZ_ACCESS_WC)
#define VZ_JOB_ERR_ACCESS            (VZ_ACCESS_RO | VZ_ACCESS_WC)
#define VZ_RETRIES_ACCESS            (VZ_ACCESS_RO | VZ_ACCESS_WC)
#define VZ_FAULT_COUNT_ACCESS        VZ_ACCESS_RO
#define VZ_FAULT_POP_ACCESS          VZ_ACCESS_WO
#define VZ_FAULT_REC_ACCESS          VZ_ACCESS_RO
#define VZ_SEED_ADDR_ACCESS          VZ_ACCESS_RW
#define VZ_SEED_DATA_ACCESS          VZ_ACCESS_WO

/* reset values, none for the write-only registers */
#define VZ_ID_VALUE                  0x565A0001u
#define VZ_ID_RESET                  VZ_ID_VALUE
#define VZ_CTRL_RESET                0x0u
#define VZ_STATUS_RESET              0x2u
#define VZ_RETRY_LIMIT_RESET         0x2u
#define VZ_WDOG_DEFAULT_RESET        0x00100000u
#define VZ_DRAIN_TIMEOUT_RESET       0x00010000u
#define VZ_STARVE_LIMIT_RESET        0x00100000u
#define VZ_SCRUB_INTERVAL_RESET      0x1000u
#define VZ_IRQ_STATUS_RESET          0x0u
#define VZ_IRQ_ENABLE_RESET          0x0u
#define VZ_QUEUE_FAILED_RESET        0x0u
#define VZ_ECC_CORR_RESET            0x0u
#define VZ_ECC_UNCORR_RESET          0x0u
#define VZ_JOB_ERR_RESET             0x0u
#define VZ_RETRIES_RESET             0x0u
#define VZ_FAULT_COUNT_RESET         0x0u
#define VZ_FAULT_REC_RESET           0x0u
#define VZ_SEED_ADDR_RESET           0x0u

/* defined bits */
#define VZ_ID_MASK                   0xFFFFFFFFu
#define VZ_CTRL_MASK                 0x00000001u
#define VZ_STATUS_MASK               0x003F3F03u
#define VZ_RETRY_LIMIT_MASK          0x0000000Fu
#define VZ_WDOG_DEFAULT_MASK         0xFFFFFFFFu
#define VZ_DRAIN_TIMEOUT_MASK        0xFFFFFFFFu
#define VZ_STARVE_LIMIT_MASK         0xFFFFFFFFu
#define VZ_SCRUB_INTERVAL_MASK       0x00FFFFFFu
#define VZ_IRQ_STATUS_MASK           0x0003FFFFu
#define VZ_IRQ_ENABLE_MASK           0x0003FFFFu
#define VZ_QUEUE_FAILED_MASK         0x0000FFFFu
#define VZ_ECC_CORR_MASK             0xFFFFFFFFu
#define VZ_ECC_UNCORR_MASK           0xFFFFFFFFu
#define VZ_JOB_ERR_MASK              0xFFFFFFFFu
#define VZ_RETRIES_MASK              0xFFFFFFFFu
#define VZ_FAULT_COUNT_MASK          0xFFFF003Fu
#define VZ_FAULT_POP_MASK            0xFFFFFFFFu
#define VZ_FAULT_REC_MASK            0xFFFFFFFFu
#define VZ_SEED_ADDR_MASK            0x00003FFFu
#define VZ_SEED_DATA_MASK            0xFFFFFFFFu

/* fields */
#define VZ_CTRL_SCRUB_EN        (1u << 0)
#define VZ_STATUS_CLEAR_DONE    (1u << 0)
#define VZ_STATUS_IDLE          (1u << 1)
#define VZ_STATUS_JOBS(v)       (((v) >> 8) & 0x3Fu)
#define VZ_STATUS_QUARANTINED(v) (((v) >> 16) & 0x3Fu)
#define VZ_IRQ_CPL(q)           (1u << (q))
#define VZ_IRQ_FAULT            (1u << 16)
#define VZ_IRQ_QSTOP            (1u << 17)
#define VZ_FAULT_COUNT_RECS(v)  ((v) & 0x3Fu)
#define VZ_FAULT_COUNT_LOST(v)  ((v) >> 16)

/* ---------------------------------------------------------------------------
 * Queue registers
 * --------------------------------------------------------------------------- */

#define VZ_NUM_QUEUES           16u
#define VZ_QUEUE(q)             (0x100u + 0x40u * (q))
#define VZ_DR_BASE_LO(q)        (VZ_QUEUE(q) + 0x00u)
#define VZ_DR_BASE_HI(q)        (VZ_QUEUE(q) + 0x04u)
#define VZ_DR_SIZE_LOG(q)       (VZ_QUEUE(q) + 0x08u)
#define VZ_DR_HEAD(q)           (VZ_QUEUE(q) + 0x0Cu)
#define VZ_DR_TAIL(q)           (VZ_QUEUE(q) + 0x10u)
#define VZ_CR_BASE_LO(q)        (VZ_QUEUE(q) + 0x14u)
#define VZ_CR_BASE_HI(q)        (VZ_QUEUE(q) + 0x18u)
#define VZ_CR_SIZE_LOG(q)       (VZ_QUEUE(q) + 0x1Cu)
#define VZ_CR_HEAD(q)           (VZ_QUEUE(q) + 0x20u)
#define VZ_CR_TAIL(q)           (VZ_QUEUE(q) + 0x24u)
#define VZ_Q_CTRL(q)            (VZ_QUEUE(q) + 0x28u)
#define VZ_Q_STATUS(q)          (VZ_QUEUE(q) + 0x2Cu)

/* access types */
#define VZ_DR_BASE_LO_ACCESS         VZ_ACCESS_RW
#define VZ_DR_BASE_HI_ACCESS         VZ_ACCESS_RW
#define VZ_DR_SIZE_LOG_ACCESS        VZ_ACCESS_RW
#define VZ_DR_HEAD_ACCESS            VZ_ACCESS_RO
#define VZ_DR_TAIL_ACCESS            VZ_ACCESS_RW
#define VZ_CR_BASE_LO_ACCESS         VZ_ACCESS_RW
#define VZ_CR_BASE_HI_ACCESS         VZ_ACCESS_RW
#define VZ_CR_SIZE_LOG_ACCESS        VZ_ACCESS_RW
#define VZ_CR_HEAD_ACCESS            VZ_ACCESS_RW
#define VZ_CR_TAIL_ACCESS            VZ_ACCESS_RO
#define VZ_Q_CTRL_ACCESS             VZ_ACCESS_RW
#define VZ_Q_STATUS_ACCESS           VZ_ACCESS_RO

/* reset values */
#define VZ_DR_BASE_LO_RESET          0x0u
#define VZ_DR_BASE_HI_RESET          0x0u
#define VZ_DR_SIZE_LOG_RESET         0x0u
#define VZ_DR_HEAD_RESET             0x0u
#define VZ_DR_TAIL_RESET             0x0u
#define VZ_CR_BASE_LO_RESET          0x0u
#define VZ_CR_BASE_HI_RESET          0x0u
#define VZ_CR_SIZE_LOG_RESET         0x0u
#define VZ_CR_HEAD_RESET             0x0u
#define VZ_CR_TAIL_RESET             0x0u
#define VZ_Q_CTRL_RESET              0x0u
#define VZ_Q_STATUS_RESET            0x0u

/* defined bits */
#define VZ_DR_BASE_LO_MASK           0xFFFFFC00u
#define VZ_DR_BASE_HI_MASK           0x0000FFFFu
#define VZ_DR_SIZE_LOG_MASK          0x0000000Fu
#define VZ_DR_HEAD_MASK              0x0000FFFFu
#define VZ_DR_TAIL_MASK              0x0000FFFFu
#define VZ_CR_BASE_LO_MASK           0xFFFFFFC0u
#define VZ_CR_BASE_HI_MASK           0x0000FFFFu
#define VZ_CR_SIZE_LOG_MASK          0x0000000Fu
#define VZ_CR_HEAD_MASK              0x0000FFFFu
#define VZ_CR_TAIL_MASK              0x0000FFFFu
#define VZ_Q_CTRL_MASK               0x00000003u
#define VZ_Q_STATUS_MASK             0x001FFF01u

/* fields */
#define VZ_Q_CTRL_ENABLE        (1u << 0)
#define VZ_Q_CTRL_CLEAR_STOP    (1u << 1)
#define VZ_Q_STATUS_STOPPED     (1u << 0)
#define VZ_Q_STATUS_CAUSE(v)    (((v) >> 8) & 0xFFu)
#define VZ_Q_STATUS_JOBS(v)     (((v) >> 16) & 0x1Fu)

/* ---------------------------------------------------------------------------
 * Modulus table
 * --------------------------------------------------------------------------- */

#define VZ_NUM_MODULI           60u
#define VZ_MOD(m)               (0x1000u + 0x10u * (m))
#define VZ_MOD_Q(m)             (VZ_MOD(m) + 0x0u)
#define VZ_MOD_MU_LO(m)         (VZ_MOD(m) + 0x4u)
#define VZ_MOD_MU_HI(m)         (VZ_MOD(m) + 0x8u)
#define VZ_MOD_CFG(m)           (VZ_MOD(m) + 0xCu)

/* access types */
#define VZ_MOD_Q_ACCESS              VZ_ACCESS_RW
#define VZ_MOD_MU_LO_ACCESS          VZ_ACCESS_RW
#define VZ_MOD_MU_HI_ACCESS          VZ_ACCESS_RW
#define VZ_MOD_CFG_ACCESS            VZ_ACCESS_RW

/* reset values, only VALID is reset and the rest is left to the RAM */
#define VZ_MOD_CFG_RESET             0x0u
#define VZ_MOD_CFG_RESET_MASK        VZ_MOD_CFG_VALID

/* defined bits */
#define VZ_MOD_Q_MASK                0xFFFFFFFFu
#define VZ_MOD_MU_LO_MASK            0xFFFFFFFFu
#define VZ_MOD_MU_HI_MASK            0x00000001u
#define VZ_MOD_CFG_MASK              0x00011F3Fu

/* fields */
#define VZ_MOD_CFG_K(k)         ((k) & 0x3Fu)
#define VZ_MOD_CFG_MAX_LOG_N(l) (((l) & 0x1Fu) << 8)
#define VZ_MOD_CFG_VALID        (1u << 16)

#define VZ_SEED_WORDS           256u
#define VZ_SEED_INDEX(m, w)     ((m) * VZ_SEED_WORDS + (w))

/* ---------------------------------------------------------------------------
 * Memory structures
 * --------------------------------------------------------------------------- */

#define VZ_DESC_BYTES           1024u
#define VZ_CPL_BYTES            64u
#define VZ_TRAILER_BYTES        64u

enum vz_opcode {
  VZ_OP_LOAD        = 0x01,
  VZ_OP_STORE       = 0x02,
  VZ_OP_NTT_FWD     = 0x10,
  VZ_OP_NTT_INV     = 0x11,
  VZ_OP_VMU_ADD     = 0x20,
  VZ_OP_VMU_SUB     = 0x21,
  VZ_OP_VMU_MUL     = 0x22,
  VZ_OP_VMU_MULC    = 0x23,
  VZ_OP_VMU_MAC     = 0x24,
  VZ_OP_VMU_MAC_KEY = 0x25,
  VZ_OP_AUT         = 0x30,
  VZ_OP_BCU_EXT     = 0x40,
  VZ_OP_BCU_RESCALE = 0x41,
  VZ_OP_BCU_LINCOMB = 0x42
};

enum vz_status {
  VZ_STATUS_OK         = 0,
  VZ_STATUS_INVALID    = 1,
  VZ_STATUS_FAULT      = 2,
  VZ_STATUS_DEPENDENCY = 3
};

enum vz_cause {
  VZ_CAUSE_NONE          = 0,
  VZ_CAUSE_RESIDUE       = 1,
  VZ_CAUSE_NTT_SUM       = 2,
  VZ_CAUSE_AUT_SUM       = 3,
  VZ_CAUSE_LOAD_CHECKSUM = 4,
  VZ_CAUSE_LOAD_RANGE    = 5,
  VZ_CAUSE_SPAD_DED      = 6,
  VZ_CAUSE_SEED_DED      = 7,
  VZ_CAUSE_READ_SLVERR   = 8,
  VZ_CAUSE_READ_DECERR   = 9,
  VZ_CAUSE_WRITE_SLVERR  = 10,
  VZ_CAUSE_WRITE_DECERR  = 11,
  VZ_CAUSE_WINDOW        = 12,
  VZ_CAUSE_DESC_CHECKSUM = 13,
  VZ_CAUSE_WATCHDOG      = 14,
  VZ_CAUSE_REGION        = 15,
  VZ_CAUSE_DRAIN_TIMEOUT = 16,
  VZ_CAUSE_LOAD_EXTENT   = 17,
  VZ_CAUSE_TRAILER       = 18,
  VZ_CAUSE_SCRUB_DED     = 19,
  VZ_CAUSE_MOD_DED       = 20,
  VZ_CAUSE_CPL_WRITE     = 21,
  VZ_CAUSE_DESC_READ     = 22,
  VZ_CAUSE_CONST_DED     = 23
};

#endif /* VZ_REGS_H */
