# =============================================================================
# bcu.py : basis conversion steps, constant blocks and validation rules
# =============================================================================

import numpy as np

from . import arith
from . import desc
from . import spec
from . import units
from .case import ModelError
from .engine import Abort

BCU_OPS = (spec.OP_BCU_EXT, spec.OP_BCU_RESCALE, spec.OP_BCU_LINCOMB)
BCU_W2_FIELDS = 0x00FF_FFFF
BCU_W3_FIELDS = 0x003F_007F
HI16_FIELDS = 0x0000_FFFF
CONST_RAM_WORDS = 4096


# -----------------------------------------------------------------------------
# Constant blocks
# -----------------------------------------------------------------------------

def block_words(opcode, limb_count, src_count):
    """Words W of the constant block of a step."""
    if opcode == spec.OP_BCU_EXT:
        return src_count + limb_count * src_count
    if opcode == spec.OP_BCU_LINCOMB:
        return limb_count * (src_count + 1)
    return 3 * max(limb_count - 1, 0)


def padded_words(words):
    return (words + spec.BURST_WORDS - 1) // spec.BURST_WORDS * spec.BURST_WORDS


def block_bytes(words):
    """Bytes the block and its trailer take in memory."""
    return 4 * padded_words(words) + spec.BEAT_BYTES


def ext_constants(src_qs, dst_ps):
    """Fast base extension: s_j = (Q/q_j)^-1 mod q_j, C[t][j] = (Q/q_j) mod p_t."""
    big_q = 1
    for q in src_qs:
        big_q *= q
    scale = [pow(big_q // q, -1, q) for q in src_qs]
    table = [[(big_q // q) % p for q in src_qs] for p in dst_ps]
    return scale + [word for row in table for word in row]


def rescale_constants(qs):
    """v_i, w_i, a_i of every kept modulus; qs holds all L moduli, the dropped one last."""
    last = qs[-1]
    half = (last - 1) // 2
    words = []
    for q in qs[:-1]:
        inverse = pow(last, -1, q)
        words += [inverse, q - inverse, half * inverse % q]
    return words


def lincomb_constants(table, addends):
    """C[t][j] followed by A_t in every group of S+1 words."""
    words = []
    for row, addend in zip(table, addends):
        words += list(row) + [addend]
    return words


def place_block(case, words, first_mod, log_n, trailer=True):
    """Write a constant block with its padding and trailer into memory; returns
    its address."""
    padded = np.zeros(padded_words(len(words)), dtype=np.uint64)
    padded[:len(words)] = np.asarray(words, dtype=np.uint64) & spec.WORD_MASK
    addr = case.alloc(block_bytes(len(words)), fill=None)
    case.mem.write(addr, padded)
    if trailer:
        q = case.moduli[first_mod].q
        case.mem.write(addr + 4 * len(padded), arith.trailer_words(padded, q, first_mod, log_n))
    return addr


# -----------------------------------------------------------------------------
# Step record
# -----------------------------------------------------------------------------

def record(opcode, limb_count, first_mod, slot_in, slot_out, const_addr, slot_tmp=0, src_count=0,
           src_mod=0, producer=None, sync_whole=False, barrier=False):
    words = desc.step_common(opcode, limb_count, first_mod, producer=producer,
                             sync_whole=sync_whole, barrier=barrier)
    words[2] = (slot_in & 0xFF) | ((slot_out & 0xFF) << 8) | ((slot_tmp & 0xFF) << 16)
    words[3] = (src_count & 0x7F) | ((src_mod & 0x3F) << 16)
    words[4] = const_addr & spec.WORD_MASK
    words[5] = (const_addr >> 32) & 0xFFFF
    return words


def add(job, opcode, limb_count, first_mod, slot_in, slot_out, const_addr, **fields_and_common):
    """Append a basis conversion step to a job; returns its step index."""
    return job.raw(record(opcode, limb_count, first_mod, slot_in, slot_out, const_addr,
                          **fields_and_common))


class Fields:
    def __init__(self, step):
        words = step.words
        self.slot_in = words[2] & 0xFF
        self.slot_out = (words[2] >> 8) & 0xFF
        self.slot_tmp = (words[2] >> 16) & 0xFF
        self.src_count = words[3] & 0x7F
        self.src_mod = (words[3] >> 16) & 0x3F
        self.const_addr = words[4] | ((words[5] & 0xFFFF) << 32)
        self.words = block_words(step.opcode, step.limb_count, self.src_count)
        self.results = step.limb_count - 1 if step.opcode == spec.OP_BCU_RESCALE else step.limb_count
        self.inputs = step.limb_count if step.opcode == spec.OP_BCU_RESCALE else self.src_count

    def ranges(self, opcode):
        """(input, output, temporary) slot ranges, the temporary empty but for BCU_EXT."""
        r_in = (self.slot_in, self.slot_in + self.inputs)
        r_out = (self.slot_out, self.slot_out + self.results)
        r_tmp = (self.slot_tmp, self.slot_tmp + self.src_count if opcode == spec.OP_BCU_EXT
                 else self.slot_tmp)
        return r_in, r_out, r_tmp


def reserved(words):
    """Reserved fields, and SLOT_TMP and SRC_MOD outside BCU_EXT, not zero (rule 13).
    SRC_COUNT of BCU_RESCALE is left to rule 19."""
    if (words[0] & 0xFF) != spec.OP_BCU_EXT and (words[2] & 0xFF0000 or words[3] & 0x3F0000):
        return True
    return bool((words[2] & ~BCU_W2_FIELDS) or (words[3] & ~BCU_W3_FIELDS)
                or (words[5] & ~HI16_FIELDS) or any(words[6:16]))


class ConstFault:
    """Bits flipped in the constant RAM by the testbench once the block of a
    step has landed and before the limb that reads the word is set up, in the
    first attempt only. Every word is copied out for one limb, so a single
    error is counted once."""

    def __init__(self, step, word, bits):
        if bits not in (1, 2):
            raise ModelError("a constant RAM flip is one or two bits")
        self.step, self.word, self.bits = step, word, bits


def const_flip(job, step, word, bits=2):
    faults = getattr(job, "const_faults", [])
    faults.append(ConstFault(step, word, bits))
    job.const_faults = faults


# -----------------------------------------------------------------------------
# Execution
# -----------------------------------------------------------------------------

def reader_limb(opcode, f, word):
    """The limb whose set-up copies constant word `word` out of the RAM: the
    source limb for a scaling constant, else the result limb."""
    if word >= f.words:
        raise ModelError("constant word %d is past the block" % word)
    if opcode == spec.OP_BCU_EXT:
        return word if word < f.src_count else (word - f.src_count) // f.src_count
    if opcode == spec.OP_BCU_LINCOMB:
        return word // (f.src_count + 1)
    return word // 3


def fetch_block(attempt, step, f):
    """The constant block as the constant context delivers it, with its checks.
    Its errors are load events of the consuming step with LIMB 0."""
    model = attempt.model
    inject = model.injector
    count = padded_words(f.words)
    data = []
    for burst in range(count // spec.BURST_WORDS):
        data.append(attempt._read_burst(f.const_addr + burst * spec.BURST_BYTES, step.index, 0))
    values = np.concatenate(data) if data else np.zeros(0, dtype=np.uint64)
    taddr = f.const_addr + 4 * count
    words, resp = inject.read_beat(taddr, model.mem.read(taddr, spec.BEAT_WORDS))
    if resp != spec.RESP_OKAY:
        raise Abort(attempt._read_cause(resp), step.index, 0, detail=taddr)
    mod_index = step.first_mod
    log_n = attempt.hdr.log_n
    if (int(words[1]) & 0x3F) != mod_index or ((int(words[1]) >> 8) & 0x1F) != log_n:
        expected = (log_n << 8) | mod_index
        raise Abort(spec.CAUSE_TRAILER, step.index, 0, detail=expected << 32 | int(words[1]))
    checksum = arith.limb_checksum(values, model.moduli[mod_index].q)
    if int(words[0]) != checksum:
        raise Abort(spec.CAUSE_LOAD_CHECKSUM, step.index, 0,
                    detail=checksum << 32 | int(words[0]))
    return [int(word) for word in values[:f.words]]


# DETAIL check source of a scratchpad read
READ_CHECK = 1


def _reader(opcode, f, j):
    """Limb reported for a double error in source j, and its DETAIL term."""
    if opcode == spec.OP_BCU_EXT:
        return j, j
    if opcode == spec.OP_BCU_LINCOMB:
        return 0, j
    last = j == f.inputs - 1
    return (0 if last else j), (1 if last else 0)


def _limb(attempt, step, slot, limb, term):
    n = attempt.n
    start = slot * n
    if not attempt.known[start:start + n].all():
        raise ModelError("job %#x step %d converts scratchpad words no step wrote"
                         % (attempt.hdr.job_tag, step.index))

    def detail(word):
        return READ_CHECK << 56 | term << 16 | (word - start) // 64, (1 << 64) - 1

    attempt._read(step.index, limb, start, n, spec.UNIT_BCU, detail)
    return attempt.region[start:start + n].astype(np.uint64)


def _write(attempt, slot, values):
    n = attempt.n
    start = slot * n
    attempt.region[start:start + n] = values
    attempt.known[start:start + n] = True
    attempt._wrote(start, n)


def _dot(terms, modulus):
    """sum of x * c modulo p, over (x, c) pairs of a word array and a 32-bit constant."""
    modulus = np.uint64(modulus)
    total = None
    for values, constant in terms:
        part = (values * np.uint64(constant & spec.WORD_MASK)) % modulus
        total = part if total is None else total + part
    return total % modulus


def convert(opcode, inputs, consts, in_qs, out_ps):
    """Results of one step on whole limbs. inputs are word arrays; in_qs the source
    moduli (BCU_EXT, BCU_RESCALE); out_ps the result moduli. Returns (results,
    scaled sources) with the scaled sources empty but for BCU_EXT."""
    if opcode == spec.OP_BCU_EXT:
        count = len(inputs)
        scaled = []
        for j, (values, q) in enumerate(zip(inputs, in_qs)):
            if consts[j] >= q:
                raise ModelError("scaling constant %d not below its modulus" % j)
            scaled.append((values * np.uint64(consts[j])) % np.uint64(q))
        results = []
        for t, p in enumerate(out_ps):
            row = consts[count + t * count:count + (t + 1) * count]
            results.append(_dot(zip(scaled, row), p))
        return results, scaled
    if opcode == spec.OP_BCU_LINCOMB:
        count = len(inputs)
        results = []
        for t, p in enumerate(out_ps):
            row = consts[t * (count + 1):(t + 1) * (count + 1)]
            total = _dot(zip(inputs, row[:count]), p)
            results.append((total + np.uint64(row[count] % p)) % np.uint64(p))
        return results, []
    last = in_qs[-1]
    r = (inputs[-1] + np.uint64((last - 1) // 2)) % np.uint64(last)
    results = []
    for i, q in enumerate(in_qs[:-1]):
        v, w, a = consts[3 * i:3 * i + 3]
        total = _dot([(inputs[i], v), (r, w)], q)
        results.append((total + np.uint64(a % q)) % np.uint64(q))
    return results, []


def run(attempt, step):
    f = Fields(step)
    model = attempt.model
    consts = fetch_block(attempt, step, f)

    job = attempt.job
    if job is not None and attempt.number == 0:
        for fault in getattr(job, "const_faults", []):
            if fault.step != step.index:
                continue
            limb = reader_limb(step.opcode, f, fault.word)
            if fault.bits == 1:
                model.out.ecc_corr += 1
                continue
            model.out.ecc_uncorr += 1
            model.out.ecc_uncorr_exact = False
            raise Abort(spec.CAUSE_CONST_DED, step.index, limb, unit=spec.UNIT_BCU,
                        detail=fault.word)

    inputs = [_limb(attempt, step, f.slot_in + j, *_reader(step.opcode, f, j))
              for j in range(f.inputs)]
    if step.opcode == spec.OP_BCU_EXT:
        in_qs = [model.moduli[f.src_mod + j].q for j in range(f.inputs)]
    elif step.opcode == spec.OP_BCU_RESCALE:
        in_qs = [model.moduli[step.first_mod + j].q for j in range(f.inputs)]
    else:
        in_qs = []
    out_ps = [model.moduli[step.first_mod + t].q for t in range(f.results)]
    results, scaled = convert(step.opcode, inputs, consts, in_qs, out_ps)
    for j, values in enumerate(scaled):
        _write(attempt, f.slot_tmp + j, values)
    for t, values in enumerate(results):
        _write(attempt, f.slot_out + t, values)


# -----------------------------------------------------------------------------
# Validation
# -----------------------------------------------------------------------------

def _bcu_steps(context):
    return [(step, Fields(step)) for step in context.steps if step.opcode in BCU_OPS]


def rule15(context):
    slots = context.hdr.region_slots
    for step, f in _bcu_steps(context):
        if any(r[1] > slots for r in f.ranges(step.opcode)):
            return True
    return False


def rule17(context):
    window = context.hdr.window
    for _, f in _bcu_steps(context):
        end = f.const_addr + block_bytes(f.words)
        if f.const_addr % spec.BURST_BYTES or end > 1 << 48:
            return True
        if units.overlap((f.const_addr, end), window):
            return True
    return False


def rule19(context):
    for step, f in _bcu_steps(context):
        rescale = step.opcode == spec.OP_BCU_RESCALE
        if (f.src_count == 0) != rescale or f.src_count > spec.MAX_LIMBS:
            return True
        if step.opcode == spec.OP_BCU_EXT and context.modulus_fails(f.src_mod, f.src_count):
            return True
        if f.words > CONST_RAM_WORDS:
            return True
        r_in, r_out, r_tmp = f.ranges(step.opcode)
        if units.overlap(r_in, r_out):
            return True
        if step.opcode == spec.OP_BCU_EXT and (units.overlap(r_tmp, r_in)
                                               or units.overlap(r_tmp, r_out)):
            return True
    return False


def rule20(context):
    return any(step.opcode == spec.OP_BCU_RESCALE and step.limb_count == 1
               for step, _ in _bcu_steps(context))


def rule21(context):
    return any(step.has_producer and not step.sync_whole for step, _ in _bcu_steps(context))


def const_reads(step, log_n):
    f = Fields(step)
    return (f.const_addr, f.const_addr + block_bytes(f.words))


units.register_step(BCU_OPS, run, reserved)
units.register_reads(BCU_OPS, const_reads)
units.register_rule(15, rule15)
units.register_rule(17, rule17)
units.register_rule(19, rule19)
units.register_rule(20, rule20)
units.register_rule(21, rule21)
