# =============================================================================
# spec.py : register map, codes and sizes seen at the ports
# =============================================================================

# -----------------------------------------------------------------------------
# Sizes
# -----------------------------------------------------------------------------

WORD_MASK        = 0xFFFFFFFF
ADDR_MASK        = (1 << 48) - 1
BEAT_BYTES       = 64
BURST_BYTES      = 1024
BEAT_WORDS       = 16
BURST_WORDS      = 256
PAGE_WORDS       = 4096
NUM_BANKS        = 128
SIM_SPAD_ROWS    = 2048
FULL_SPAD_ROWS   = 32768
NUM_QUEUES       = 16
NUM_MODULI       = 60
SEED_WORDS       = 256
MAX_STEPS        = 15
MAX_LIMBS        = 64
LOG_N_MIN        = 12
LOG_N_MAX        = 16
FAULT_QUEUE_SIZE = 32
DESC_WORDS       = 256
ID_VALUE         = 0x565A0001

# -----------------------------------------------------------------------------
# Global registers
# -----------------------------------------------------------------------------

REG_ID             = 0x000
REG_CTRL           = 0x004
REG_STATUS         = 0x008
REG_RETRY_LIMIT    = 0x00C
REG_WDOG_DEFAULT   = 0x010
REG_DRAIN_TIMEOUT  = 0x014
REG_STARVE_LIMIT   = 0x018
REG_SCRUB_INTERVAL = 0x01C
REG_IRQ_STATUS     = 0x020
REG_IRQ_ENABLE     = 0x024
REG_QUEUE_FAILED   = 0x028
REG_ECC_CORR       = 0x030
REG_ECC_UNCORR     = 0x034
REG_JOB_ERR        = 0x038
REG_RETRIES        = 0x03C
REG_FAULT_COUNT    = 0x040
REG_FAULT_POP      = 0x044
REG_FAULT_REC0     = 0x048
REG_SEED_ADDR      = 0x060
REG_SEED_DATA      = 0x064

RESET_VALUES = {
    REG_ID:             ID_VALUE,
    REG_CTRL:           0x0,
    REG_RETRY_LIMIT:    0x2,
    REG_WDOG_DEFAULT:   0x00100000,
    REG_DRAIN_TIMEOUT:  0x00010000,
    REG_STARVE_LIMIT:   0x00100000,
    REG_SCRUB_INTERVAL: 0x1000,
    REG_IRQ_STATUS:     0x0,
    REG_IRQ_ENABLE:     0x0,
    REG_QUEUE_FAILED:   0x0,
}

# bits that the datasheet defines, by register
DEFINED_BITS = {
    REG_ID:             WORD_MASK,
    REG_CTRL:           0x0000_0001,
    REG_STATUS:         0x003F_3F03,
    REG_RETRY_LIMIT:    0x0000_000F,
    REG_WDOG_DEFAULT:   WORD_MASK,
    REG_DRAIN_TIMEOUT:  WORD_MASK,
    REG_STARVE_LIMIT:   WORD_MASK,
    REG_SCRUB_INTERVAL: 0x00FF_FFFF,
    REG_IRQ_STATUS:     0x0003_FFFF,
    REG_IRQ_ENABLE:     0x0003_FFFF,
    REG_QUEUE_FAILED:   0x0000_FFFF,
    REG_ECC_CORR:       WORD_MASK,
    REG_ECC_UNCORR:     WORD_MASK,
    REG_JOB_ERR:        WORD_MASK,
    REG_RETRIES:        WORD_MASK,
    REG_FAULT_COUNT:    0xFFFF_003F,
    REG_SEED_ADDR:      0x0000_3FFF,
}

STATUS_CLEAR_DONE = 1 << 0
STATUS_IDLE       = 1 << 1
STATUS_JOBS_MASK  = 0x3F << 8

IRQ_FAULT = 1 << 16
IRQ_QSTOP = 1 << 17

# -----------------------------------------------------------------------------
# Queue registers
# -----------------------------------------------------------------------------

QUEUE_BASE   = 0x100
QUEUE_STRIDE = 0x40

Q_DR_BASE_LO = 0x00
Q_DR_BASE_HI = 0x04
Q_DR_SIZE_LOG = 0x08
Q_DR_HEAD    = 0x0C
Q_DR_TAIL    = 0x10
Q_CR_BASE_LO = 0x14
Q_CR_BASE_HI = 0x18
Q_CR_SIZE_LOG = 0x1C
Q_CR_HEAD    = 0x20
Q_CR_TAIL    = 0x24
Q_CTRL       = 0x28
Q_STATUS     = 0x2C

# every queue register resets to zero
Q_DEFINED_BITS = {
    Q_DR_BASE_LO:  0xFFFF_FC00,
    Q_DR_BASE_HI:  0x0000_FFFF,
    Q_DR_SIZE_LOG: 0x0000_000F,
    Q_DR_HEAD:     0x0000_FFFF,
    Q_DR_TAIL:     0x0000_FFFF,
    Q_CR_BASE_LO:  0xFFFF_FFC0,
    Q_CR_BASE_HI:  0x0000_FFFF,
    Q_CR_SIZE_LOG: 0x0000_000F,
    Q_CR_HEAD:     0x0000_FFFF,
    Q_CR_TAIL:     0x0000_FFFF,
    Q_CTRL:        0x0000_0003,
    Q_STATUS:      0x001F_FF01,
}

Q_CTRL_ENABLE     = 1 << 0
Q_CTRL_CLEAR_STOP = 1 << 1


def queue_reg(queue, offset):
    return QUEUE_BASE + QUEUE_STRIDE * queue + offset


# -----------------------------------------------------------------------------
# Modulus table
# -----------------------------------------------------------------------------

MOD_BASE   = 0x1000
MOD_STRIDE = 0x10

MOD_Q     = 0x0
MOD_MU_LO = 0x4
MOD_MU_HI = 0x8
MOD_CFG   = 0xC

MOD_CFG_VALID = 1 << 16

MOD_DEFINED_BITS = {
    MOD_Q:     WORD_MASK,
    MOD_MU_LO: WORD_MASK,
    MOD_MU_HI: 0x0000_0001,
    MOD_CFG:   0x0001_1F3F,
}


def mod_reg(index, offset):
    return MOD_BASE + MOD_STRIDE * index + offset


# -----------------------------------------------------------------------------
# Opcodes, status, causes, units
# -----------------------------------------------------------------------------

OP_LOAD    = 0x01
OP_STORE   = 0x02
OP_NTT_FWD = 0x10
OP_NTT_INV = 0x11
OP_VMU_ADD     = 0x20
OP_VMU_SUB     = 0x21
OP_VMU_MUL     = 0x22
OP_VMU_MULC    = 0x23
OP_VMU_MAC     = 0x24
OP_VMU_MAC_KEY = 0x25
OPS_VMU = (OP_VMU_ADD, OP_VMU_SUB, OP_VMU_MUL, OP_VMU_MULC, OP_VMU_MAC, OP_VMU_MAC_KEY)
OPS_IN_BUILD = (OP_LOAD, OP_STORE, OP_NTT_FWD, OP_NTT_INV)

OP_AUT         = 0x30
OP_BCU_EXT     = 0x40
OP_BCU_RESCALE = 0x41
OP_BCU_LINCOMB = 0x42

ST_OK         = 0
ST_INVALID    = 1
ST_FAULT      = 2
ST_DEPENDENCY = 3

CAUSE_NONE          = 0
CAUSE_RESIDUE       = 1
CAUSE_NTT_SUM       = 2
CAUSE_AUT_SUM       = 3
CAUSE_LOAD_CHECKSUM = 4
CAUSE_LOAD_RANGE    = 5
CAUSE_SPAD_DED      = 6
CAUSE_SEED_DED      = 7
CAUSE_READ_SLVERR   = 8
CAUSE_READ_DECERR   = 9
CAUSE_WRITE_SLVERR  = 10
CAUSE_WRITE_DECERR  = 11
CAUSE_WINDOW        = 12
CAUSE_DESC_CHECKSUM = 13
CAUSE_WATCHDOG      = 14
CAUSE_REGION        = 15
CAUSE_DRAIN_TIMEOUT = 16
CAUSE_LOAD_EXTENT   = 17
CAUSE_TRAILER       = 18
CAUSE_SCRUB_DED     = 19
CAUSE_MOD_DED       = 20
CAUSE_CPL_WRITE     = 21
CAUSE_DESC_READ     = 22
CAUSE_CONST_DED     = 23

UNIT_NONE  = 0
UNIT_CMD   = 1
UNIT_LOAD  = 2
UNIT_STORE = 3
UNIT_SPAD  = 4
UNIT_NTT   = 5
UNIT_VMU   = 6
UNIT_AUT   = 7
UNIT_BCU   = 8
UNIT_INTEG = 9

# AXI response codes
RESP_OKAY   = 0
RESP_SLVERR = 2
RESP_DECERR = 3

# -----------------------------------------------------------------------------
# Address quad modifiers
# -----------------------------------------------------------------------------

MODE_LINEAR  = 0
MODE_MODULO  = 1
MODE_REVERSE = 2


def spad_words(spad_rows=SIM_SPAD_ROWS):
    return spad_rows * NUM_BANKS


def spad_place(page, word):
    """Row and bank of region word `word` of a region starting at `page`."""
    odd = even = 0
    for bit in range(7, 22):
        if word >> bit & 1:
            if bit % 2:
                odd ^= 1
            else:
                even ^= 1
    bank = (((word >> 6 & 1) ^ odd) << 6) | (((word >> 5 & 1) ^ even) << 5) | (word & 0x1F)
    row = page * (PAGE_WORDS // NUM_BANKS) + (word >> 7)
    return row, bank
