# =============================================================================
# desc.py : descriptor, step record and record encodings
# =============================================================================

from . import arith
from . import spec
from . import units

# -----------------------------------------------------------------------------
# Reserved-bit masks
# -----------------------------------------------------------------------------

HDR_W1_FIELDS  = 0x0001_0F1F
HDR_W2_FIELDS  = 0x0000_00FF
HDR_W5_FIELDS  = 0x0000_FFFF
STEP_W0_FIELDS = 0x0000_7FFF
STEP_W1_FIELDS = 0x0000_3F7F
XFER_W2_FIELDS = 0x001F_1F1F
HI16_FIELDS    = 0x0000_FFFF


# -----------------------------------------------------------------------------
# Step records
# -----------------------------------------------------------------------------

def step_common(opcode, limb_count, first_mod, producer=None, sync_whole=False, barrier=False):
    words = [0] * 16
    words[0] = (opcode & 0xFF)
    if producer is not None:
        words[0] |= ((producer & 0xF) << 8) | (1 << 12)
    words[0] |= (1 << 13) if sync_whole else 0
    words[0] |= (1 << 14) if barrier else 0
    words[1] = (limb_count & 0x7F) | ((first_mod & 0x3F) << 8)
    return words


def ntt_record(inverse, limb_count, first_mod, slot_in, slot_out, slot_tmp, slot_tmp2=0, **common):
    opcode = spec.OP_NTT_INV if inverse else spec.OP_NTT_FWD
    words = step_common(opcode, limb_count, first_mod, **common)
    words[2] = ((slot_in & 0xFF) | ((slot_out & 0xFF) << 8) | ((slot_tmp & 0xFF) << 16)
                | ((slot_tmp2 & 0xFF) << 24))
    return words


def xfer_record(store, limb_count, first_mod, mem, reg, granule=0, extent_base=0, extent_len_kib=0,
                **common):
    """LOAD or STORE record; mem and reg are arith.Quad objects."""
    opcode = spec.OP_STORE if store else spec.OP_LOAD
    words = step_common(opcode, limb_count, first_mod, **common)
    words[2] = ((granule & 1) | ((mem.mode & 3) << 1) | ((reg.mode & 3) << 3)
                | ((mem.rc_bits & 0x1F) << 8) | ((reg.rc_bits & 0x1F) << 16))
    words[3] = mem.base & spec.WORD_MASK
    words[4] = (mem.base >> 32) & 0xFFFF
    words[5] = mem.index
    words[6] = mem.incr
    words[7] = mem.mod_len
    words[8] = reg.base & spec.WORD_MASK
    words[9] = reg.index
    words[10] = reg.incr
    words[11] = reg.mod_len
    if not store:
        words[12] = extent_base & spec.WORD_MASK
        words[13] = (extent_base >> 32) & 0xFFFF
        words[14] = extent_len_kib & spec.WORD_MASK
    return words


# -----------------------------------------------------------------------------
# Descriptor
# -----------------------------------------------------------------------------

def descriptor(job_tag, log_n, region_slots, steps, wait_prev=False, wdog_budget=0,
               window_base=0, window_len_kib=0, pokes=None, bad_checksum=False):
    """256 words of a descriptor with its checksum.

    `pokes` maps a word index to a value (or to a (value, or_mask) pair) and
    is applied before the checksum, so tests can set reserved fields.
    """
    words = [0] * spec.DESC_WORDS
    words[0] = job_tag & spec.WORD_MASK
    words[1] = (log_n & 0x1F) | ((len(steps) & 0xF) << 8) | ((1 << 16) if wait_prev else 0)
    words[2] = region_slots & 0xFF
    words[3] = wdog_budget & spec.WORD_MASK
    words[4] = window_base & spec.WORD_MASK
    words[5] = (window_base >> 32) & 0xFFFF
    words[6] = window_len_kib & spec.WORD_MASK
    for index, record in enumerate(steps):
        words[16 * (index + 1):16 * (index + 2)] = record
    for index, value in (pokes or {}).items():
        words[index] = value & spec.WORD_MASK
    words[15] = arith.desc_checksum(words)
    if bad_checksum:
        words[15] ^= 0x0000_0100
    return words


class Header:
    """Decoded header fields."""

    def __init__(self, words):
        self.words = list(words)
        self.job_tag = words[0]
        self.log_n = words[1] & 0x1F
        self.step_count = (words[1] >> 8) & 0xF
        self.wait_prev = bool(words[1] >> 16 & 1)
        self.region_slots = words[2] & 0xFF
        self.wdog_budget = words[3]
        self.window_base = words[4] | ((words[5] & 0xFFFF) << 32)
        self.window_len_kib = words[6]
        self.checksum = words[15]

    @property
    def n(self):
        return 1 << self.log_n

    @property
    def window(self):
        return (self.window_base, self.window_base + self.window_len_kib * 1024)

    def reserved_set(self):
        w = self.words
        return bool((w[1] & ~HDR_W1_FIELDS) or (w[2] & ~HDR_W2_FIELDS)
                    or (w[5] & ~HDR_W5_FIELDS) or any(w[7:15]))

    def record(self, step):
        return self.words[16 * (step + 1):16 * (step + 2)]


class Step:
    """Decoded step record."""

    def __init__(self, index, words):
        self.index = index
        self.words = list(words)
        self.opcode = words[0] & 0xFF
        self.producer = (words[0] >> 8) & 0xF
        self.has_producer = bool(words[0] >> 12 & 1)
        self.sync_whole = bool(words[0] >> 13 & 1)
        self.barrier = bool(words[0] >> 14 & 1)
        self.limb_count = words[1] & 0x7F
        self.first_mod = (words[1] >> 8) & 0x3F

    @property
    def is_ntt(self):
        return self.opcode in (spec.OP_NTT_FWD, spec.OP_NTT_INV)

    @property
    def is_xfer(self):
        return self.opcode in (spec.OP_LOAD, spec.OP_STORE)

    # NTT fields
    @property
    def slots(self):
        w = self.words[2]
        return (w & 0xFF, (w >> 8) & 0xFF, (w >> 16) & 0xFF, (w >> 24) & 0xFF)

    # LOAD and STORE fields
    @property
    def granule(self):
        return self.words[2] & 1

    @property
    def mem_quad(self):
        w = self.words
        return arith.Quad(w[3] | ((w[4] & 0xFFFF) << 32), w[5], w[6], (w[2] >> 1) & 3, w[7],
                          (w[2] >> 8) & 0x1F)

    @property
    def reg_quad(self):
        w = self.words
        return arith.Quad(w[8], w[9], w[10], (w[2] >> 3) & 3, w[11], (w[2] >> 16) & 0x1F)

    @property
    def extent(self):
        w = self.words
        base = w[12] | ((w[13] & 0xFFFF) << 32)
        return (base, base + w[14] * 1024)

    def reserved_set(self):
        w = self.words
        if (w[0] & ~STEP_W0_FIELDS) or (w[1] & ~STEP_W1_FIELDS):
            return True
        if self.is_ntt:
            return any(w[3:16])
        if self.is_xfer:
            return bool((w[2] & ~XFER_W2_FIELDS) or (w[4] & ~HI16_FIELDS)
                        or (w[13] & ~HI16_FIELDS) or w[15])
        if self.opcode in units.RESERVED:
            return units.RESERVED[self.opcode](w)
        return False


# -----------------------------------------------------------------------------
# Completion and fault records
# -----------------------------------------------------------------------------

def cpl_words(job_tag, ring_index, queue, status, attempts, cause=0, rule=0, unit=0, step=0,
              limb=0, detail=0):
    words = [0] * 16
    words[0] = job_tag & spec.WORD_MASK
    words[1] = (ring_index & 0xFFFF) | ((queue & 0xF) << 16)
    words[2] = (status & 0xF) | ((min(attempts, 15) & 0xF) << 4) | ((cause & 0xFF) << 8) | ((rule & 0xFF) << 16)
    words[3] = (unit & 0xF) | ((step & 0xF) << 4) | ((limb & 0x7F) << 8)
    words[4] = detail & spec.WORD_MASK
    words[5] = (detail >> 32) & spec.WORD_MASK
    return words


def fault_words(queue, has_job, cause, unit=0, step=0, limb=0, ring_index=0, attempts=0,
                job_tag=0, detail=0):
    words = [0] * 5
    words[0] = ((queue & 0xF) | ((1 << 4) if has_job else 0) | ((cause & 0xFF) << 8)
                | ((unit & 0xF) << 16) | ((step & 0xF) << 20) | ((limb & 0x7F) << 24))
    words[1] = (ring_index & 0xFFFF) | ((min(attempts, 15) & 0xF) << 16)
    words[2] = job_tag & spec.WORD_MASK
    words[3] = detail & spec.WORD_MASK
    words[4] = (detail >> 32) & spec.WORD_MASK
    return words
