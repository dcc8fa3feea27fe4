# =============================================================================
# vmu.py : vector unit records, key material, constant blocks and steps
# =============================================================================

import numpy as np

from . import desc
from . import spec
from . import units
from .case import ModelError
from .engine import Abort

TWO_OPERAND = (spec.OP_VMU_ADD, spec.OP_VMU_SUB, spec.OP_VMU_MUL, spec.OP_VMU_MAC)
WITH_TERMS  = (spec.OP_VMU_MAC, spec.OP_VMU_MAC_KEY)
WITH_SOURCE = (spec.OP_VMU_MULC, spec.OP_VMU_MAC_KEY)

W3_FIELDS = 0x0000_000F
W6_FIELDS = 0x0000_FFFF


# -----------------------------------------------------------------------------
# Modular arithmetic on word vectors
# -----------------------------------------------------------------------------

def mulmod(a, b, q):
    """a*b mod q for words below 2^32, in two 16-bit halves of a so that no
    partial product leaves 64 bits."""
    a = np.asarray(a, dtype=np.uint64)
    b = np.asarray(b, dtype=np.uint64)
    q = np.uint64(q)
    high = ((a >> np.uint64(16)) * b) % q
    return ((high << np.uint64(16)) + (a & np.uint64(0xFFFF)) * b) % q


def addmod(a, b, q):
    return (np.asarray(a, dtype=np.uint64) + np.asarray(b, dtype=np.uint64)) % np.uint64(q)


def submod(a, b, q):
    q = np.uint64(q)
    return (np.asarray(a, dtype=np.uint64) + q - np.asarray(b, dtype=np.uint64)) % q


def shoup_companion(c, q):
    return (c << 32) // q


def stream_checksum(data, q):
    """Trailer checksum over any number of words: sum of (j+1)*x[j] modulo q.
    Each product is reduced first, since key limbs run to 2^21 words."""
    data = np.asarray(data, dtype=np.uint64)
    weights = np.arange(1, len(data) + 1, dtype=np.uint64)
    return int(np.sum((weights * data) % np.uint64(q), dtype=np.uint64) % np.uint64(q))


# -----------------------------------------------------------------------------
# Step record
# -----------------------------------------------------------------------------

def record(opcode, limb_count, first_mod, slot_a=0, slot_b=0, slot_out=0, slot_out2=0, terms=0,
           src_addr=0, key_slot=0, key_slots=0, producer=None, sync_whole=False, barrier=False):
    words = desc.step_common(opcode, limb_count, first_mod, producer, sync_whole, barrier)
    words[2] = ((slot_a & 0xFF) | ((slot_b & 0xFF) << 8) | ((slot_out & 0xFF) << 16)
                | ((slot_out2 & 0xFF) << 24))
    words[3] = terms & 0xF
    words[4] = src_addr & spec.WORD_MASK
    words[5] = (src_addr >> 32) & 0xFFFF
    words[6] = (key_slot & 0xFF) | ((key_slots & 0xFF) << 8)
    return words


class Fields:
    """Decoded vector unit record."""

    def __init__(self, step):
        w = step.words
        self.step = step
        self.opcode = step.opcode
        self.count = step.limb_count
        self.slot_a = w[2] & 0xFF
        self.slot_b = (w[2] >> 8) & 0xFF
        self.slot_out = (w[2] >> 16) & 0xFF
        self.slot_out2 = (w[2] >> 24) & 0xFF
        self.terms = w[3] & 0xF
        self.src_addr = w[4] | ((w[5] & 0xFFFF) << 32)
        self.key_slot = w[6] & 0xFF
        self.key_slots = (w[6] >> 8) & 0xFF

    @property
    def depth(self):
        return self.terms if self.opcode in WITH_TERMS else 1

    def operand_ranges(self):
        ranges = [(self.slot_a, self.slot_a + self.depth * self.count)]
        if self.opcode in TWO_OPERAND:
            ranges.append((self.slot_b, self.slot_b + self.depth * self.count))
        return ranges

    def result_ranges(self):
        ranges = [(self.slot_out, self.slot_out + self.count)]
        if self.opcode == spec.OP_VMU_MAC_KEY:
            ranges.append((self.slot_out2, self.slot_out2 + self.count))
        return ranges

    def ring_range(self):
        return (self.key_slot, self.key_slot + self.key_slots)

    def unused_fields_set(self):
        """Named fields that the opcode does not use, TERMS aside (rule 16)."""
        op = self.opcode
        return bool((op not in TWO_OPERAND and self.slot_b)
                    or (op != spec.OP_VMU_MAC_KEY and (self.slot_out2 or self.key_slot
                                                      or self.key_slots))
                    or (op not in WITH_SOURCE and self.src_addr))

    def source_extent(self, log_n):
        """Bytes read from SRC_ADDR: key material or constant block, trailer included."""
        n = 1 << log_n
        if self.opcode == spec.OP_VMU_MAC_KEY:
            stride = 8 * n * self.terms + spec.BURST_BYTES
            return (self.src_addr, self.src_addr + (self.count - 1) * stride + 8 * n * self.terms
                    + spec.BEAT_BYTES)
        bursts = -(-2 * self.count // spec.BURST_WORDS)
        return (self.src_addr, self.src_addr + bursts * spec.BURST_BYTES + spec.BEAT_BYTES)


# -----------------------------------------------------------------------------
# Steps added to a job
# -----------------------------------------------------------------------------

def _add(job, opcode, count, first_mod, **fields):
    return job.raw(record(opcode, count, first_mod, **fields))


def add(job, count, first_mod, slot_a, slot_b, slot_out, **common):
    return _add(job, spec.OP_VMU_ADD, count, first_mod, slot_a=slot_a, slot_b=slot_b,
                slot_out=slot_out, **common)


def sub(job, count, first_mod, slot_a, slot_b, slot_out, **common):
    return _add(job, spec.OP_VMU_SUB, count, first_mod, slot_a=slot_a, slot_b=slot_b,
                slot_out=slot_out, **common)


def mul(job, count, first_mod, slot_a, slot_b, slot_out, **common):
    return _add(job, spec.OP_VMU_MUL, count, first_mod, slot_a=slot_a, slot_b=slot_b,
                slot_out=slot_out, **common)


def mulc(job, block, slot_a, slot_out, **common):
    return _add(job, spec.OP_VMU_MULC, block.count, block.mods[0], slot_a=slot_a,
                slot_out=slot_out, src_addr=block.addr, **common)


def mac(job, count, first_mod, terms, slot_a, slot_b, slot_out, **common):
    return _add(job, spec.OP_VMU_MAC, count, first_mod, slot_a=slot_a, slot_b=slot_b,
                slot_out=slot_out, terms=terms, **common)


def mac_key(job, keys, slot_a, slot_out, slot_out2, key_slot, key_slots, **common):
    return _add(job, spec.OP_VMU_MAC_KEY, keys.count, keys.mods[0], slot_a=slot_a,
                slot_out=slot_out, slot_out2=slot_out2, terms=keys.digits, src_addr=keys.addr,
                key_slot=key_slot, key_slots=key_slots, **common)


# -----------------------------------------------------------------------------
# Key material and constant blocks in memory
# -----------------------------------------------------------------------------

class KeyMaterial:
    """Key limbs i with halves K0[i][d] and K1[i][d], packed as the key stream reads them."""

    def __init__(self, addr, log_n, mods, digits, k0, k1):
        self.addr = addr
        self.log_n = log_n
        self.mods = list(mods)
        self.digits = digits
        self.k0 = k0
        self.k1 = k1

    @property
    def n(self):
        return 1 << self.log_n

    @property
    def count(self):
        return len(self.mods)

    @property
    def stride(self):
        return 8 * self.n * self.digits + spec.BURST_BYTES

    def limb_addr(self, limb):
        return self.addr + limb * self.stride

    def trailer_addr(self, limb):
        return self.limb_addr(limb) + 8 * self.n * self.digits

    def burst_addr(self, limb, row, digit):
        return self.limb_addr(limb) + spec.BURST_BYTES * (row * self.digits + digit)

    @property
    def bursts(self):
        return self.count * self.n // 128 * self.digits

    @property
    def end(self):
        return self.trailer_addr(self.count - 1) + spec.BEAT_BYTES


def pack_key_limb(k0, k1):
    """Memory words of one key limb: burst c*D+d holds words 128c..128c+127 of
    K0 and then of K1 for digit d."""
    k0 = np.asarray(k0, dtype=np.uint64)
    k1 = np.asarray(k1, dtype=np.uint64)
    digits, n = k0.shape
    halves = [part.reshape(digits, n // 128, 128).transpose(1, 0, 2) for part in (k0, k1)]
    return np.concatenate(halves, axis=2).reshape(-1)


def key_material(case, log_n, mods, digits, fill="random", addr=None):
    """Key material of one limb per modulus in mods; fill is 'random', 'qm1' or
    a pair of arrays shaped (limbs, digits, N)."""
    n = 1 << log_n
    stride = 8 * n * digits + spec.BURST_BYTES
    if addr is None:
        addr = case.alloc(stride * len(mods), fill=None)
    k0 = []
    k1 = []
    for limb, mod_index in enumerate(mods):
        q = case.moduli[mod_index].q
        if isinstance(fill, str) and fill == "random":
            halves = [case.rng.integers(0, q, (digits, n), dtype=np.uint64) for _ in range(2)]
        elif isinstance(fill, str) and fill == "qm1":
            halves = [np.full((digits, n), q - 1, dtype=np.uint64) for _ in range(2)]
        else:
            halves = [np.asarray(fill[0][limb], dtype=np.uint64),
                      np.asarray(fill[1][limb], dtype=np.uint64)]
        k0.append(halves[0])
        k1.append(halves[1])
        words = pack_key_limb(halves[0], halves[1])
        base = addr + limb * stride
        case.mem.write(base, words)
        trailer = [0] * spec.BEAT_WORDS
        trailer[0] = stream_checksum(words, q)
        trailer[1] = (mod_index & 0x3F) | ((log_n & 0x1F) << 8)
        case.mem.write(base + 8 * n * digits, trailer)
    return KeyMaterial(addr, log_n, mods, digits, k0, k1)


class ConstBlock:
    """Constants c_i and Shoup companions c'_i of a VMU_MULC step."""

    def __init__(self, addr, mods, constants, words):
        self.addr = addr
        self.mods = list(mods)
        self.constants = list(constants)
        self.words = words

    @property
    def count(self):
        return len(self.mods)

    @property
    def trailer_addr(self):
        return self.addr + len(self.words) * 4

    @property
    def end(self):
        return self.trailer_addr + spec.BEAT_BYTES


def block_words(constants, moduli):
    words = []
    for c, q in zip(constants, moduli):
        words.extend((c, shoup_companion(c, q)))
    padded = -(-len(words) // spec.BURST_WORDS) * spec.BURST_WORDS
    return np.asarray(words + [0] * (padded - len(words)), dtype=np.uint64)


def const_block(case, mods, log_n, constants=None, addr=None):
    """Constant block of one constant per modulus, random below q unless given."""
    qs = [case.moduli[index].q for index in mods]
    if constants is None:
        constants = [int(case.rng.integers(0, q)) for q in qs]
    words = block_words(constants, qs)
    if addr is None:
        addr = case.alloc(len(words) * 4 + spec.BURST_BYTES, fill=None)
    case.mem.write(addr, words)
    trailer = [0] * spec.BEAT_WORDS
    trailer[0] = stream_checksum(words, qs[0])
    trailer[1] = (mods[0] & 0x3F) | ((log_n & 0x1F) << 8)
    case.mem.write(addr + len(words) * 4, trailer)
    return ConstBlock(addr, mods, constants, words)


# -----------------------------------------------------------------------------
# Validation
# -----------------------------------------------------------------------------

def reserved(words):
    """Reserved bits, and named fields that the opcode does not use, TERMS aside."""
    f = Fields(desc.Step(0, words))
    return bool((words[3] & ~W3_FIELDS) or (words[5] & ~0xFFFF) or (words[6] & ~W6_FIELDS)
                or any(words[7:16]) or f.unused_fields_set())


def _vector_steps(context):
    return [Fields(step) for step in context.steps if step.opcode in spec.OPS_VMU]


def rule15(context):
    for f in _vector_steps(context):
        ranges = f.operand_ranges() + f.result_ranges()
        if f.opcode == spec.OP_VMU_MAC_KEY:
            ranges.append(f.ring_range())
        if any(high > context.hdr.region_slots for _, high in ranges):
            return True
    return False


def rule16(context):
    for f in _vector_steps(context):
        if f.opcode in WITH_TERMS and f.terms == 0:
            return True
        if f.opcode not in WITH_TERMS and f.terms != 0:
            return True
        if f.opcode == spec.OP_VMU_MAC_KEY:
            ring = f.ring_range()
            out, out2 = f.result_ranges()
            if (f.key_slots == 0 or any(units.overlap(ring, r) for r in f.operand_ranges())
                    or units.overlap(ring, out) or units.overlap(ring, out2)
                    or units.overlap(out, out2)):
                return True
    return False


def rule17(context):
    for f in _vector_steps(context):
        if f.opcode not in WITH_SOURCE:
            continue
        if f.src_addr % spec.BURST_BYTES:
            return True
        extent = f.source_extent(context.hdr.log_n)
        if extent[1] > (1 << 48) or units.overlap(extent, context.hdr.window):
            return True
    return False


def rule21(context):
    return any(f.opcode in WITH_TERMS and f.step.has_producer and not f.step.sync_whole
               for f in _vector_steps(context))


# -----------------------------------------------------------------------------
# Memory streams of a step
# -----------------------------------------------------------------------------

def _read_cause(resp):
    return spec.CAUSE_READ_DECERR if resp == spec.RESP_DECERR else spec.CAUSE_READ_SLVERR


def _stream_read(attempt, addr, nbytes, s, limb):
    """Beats read by the load engine for a key or constant stream."""
    model = attempt.model
    if not model.injector.items:
        return model.mem.read(addr, nbytes // 4).astype(np.uint64)
    out = []
    for beat in range(addr, addr + nbytes, spec.BEAT_BYTES):
        words, resp = model.injector.read_beat(beat, model.mem.read(beat, spec.BEAT_WORDS))
        if resp != spec.RESP_OKAY:
            raise Abort(_read_cause(resp), s, None if model.injector.ranged else limb, detail=beat)
        out.append(words)
    return np.concatenate(out).astype(np.uint64)


def _trailer_fault(trailer, mod_index, log_n):
    return (int(trailer[1]) & 0x3F) != mod_index or ((int(trailer[1]) >> 8) & 0x1F) != log_n


def check_stream(s, limb, words, trailer, mod_index, q, log_n, ranged=False):
    """Checks of a key limb or constant block in the load engine's order, with
    the DETAIL of a LOAD limb."""
    if ranged and np.any(words >= q):
        raise Abort(spec.CAUSE_LOAD_RANGE, s, limb, detail=q)
    if _trailer_fault(trailer, mod_index, log_n):
        expected = (log_n << 8) | mod_index
        raise Abort(spec.CAUSE_TRAILER, s, limb, detail=expected << 32 | int(trailer[1]))
    checksum = stream_checksum(words, q)
    if int(trailer[0]) != checksum:
        raise Abort(spec.CAUSE_LOAD_CHECKSUM, s, limb, detail=checksum << 32 | int(trailer[0]))


def fetch_constants(attempt, step, f):
    """The constant block, checked as the load engine checks it; returns (c, c') per limb."""
    words_count = -(-2 * f.count // spec.BURST_WORDS) * spec.BURST_WORDS
    q = attempt.model.moduli[step.first_mod].q
    words = _stream_read(attempt, f.src_addr, 4 * words_count, step.index, 0)
    trailer = _stream_read(attempt, f.src_addr + 4 * words_count, spec.BEAT_BYTES, step.index, 0)
    check_stream(step.index, 0, words, trailer, step.first_mod, q, attempt.hdr.log_n)
    return [(int(words[2 * i]), int(words[2 * i + 1])) for i in range(f.count)]


def fetch_key_limb(attempt, step, f, limb):
    """Key limb `limb` from memory into the ring; returns K0 and K1, each (D, N)."""
    n = attempt.n
    digits = f.terms
    mod_index = step.first_mod + limb
    q = attempt.model.moduli[mod_index].q
    base = f.src_addr + limb * (8 * n * digits + spec.BURST_BYTES)
    words = _stream_read(attempt, base, 8 * n * digits, step.index, limb)
    trailer = _stream_read(attempt, base + 8 * n * digits, spec.BEAT_BYTES, step.index, limb)
    check_stream(step.index, limb, words, trailer, mod_index, q, attempt.hdr.log_n, ranged=True)

    # bursts in stream order land in the ring
    ring_bursts = f.key_slots * n // spec.BURST_WORDS
    per_limb = n // 128 * digits
    bursts = words.reshape(per_limb, spec.BURST_WORDS)
    for local in range(per_limb):
        b = limb * per_limb + local
        start = f.key_slot * n + spec.BURST_WORDS * (b % ring_bursts)
        attempt.region[start:start + spec.BURST_WORDS] = bursts[local]
        attempt.known[start:start + spec.BURST_WORDS] = True
        attempt._wrote(start, spec.BURST_WORDS)

    rows = bursts.reshape(n // 128, digits, 2, 128)
    k0 = rows[:, :, 0, :].transpose(1, 0, 2).reshape(digits, n)
    k1 = rows[:, :, 1, :].transpose(1, 0, 2).reshape(digits, n)
    return k0, k1


# -----------------------------------------------------------------------------
# One vector step
# -----------------------------------------------------------------------------

# DETAIL check source of a scratchpad read
READ_CHECK = 1


def _check_overlaps(attempt, step, f):
    for result in f.result_ranges():
        for operand in f.operand_ranges():
            if units.overlap(result, operand) and result != operand:
                raise ModelError("job %#x step %d: result slots %s overlap operand slots %s"
                                 % (attempt.hdr.job_tag, step.index, result, operand))


def _operand(attempt, step, limb, slot):
    n = attempt.n
    start = slot * n
    if not attempt.known[start:start + n].all():
        raise ModelError("job %#x step %d reads scratchpad words no step wrote"
                         % (attempt.hdr.job_tag, step.index))
    attempt._read(step.index, limb, start, n, spec.UNIT_VMU,
                  lambda word: (READ_CHECK << 56 | (word - start) // 128, (1 << 64) - 1))
    return attempt.region[start:start + n].copy()


def _result(attempt, slot, values):
    n = attempt.n
    start = slot * n
    attempt.region[start:start + n] = values
    attempt.known[start:start + n] = True
    attempt._wrote(start, n)


def run(attempt, step):
    f = Fields(step)
    op = f.opcode
    _check_overlaps(attempt, step, f)
    constants = fetch_constants(attempt, step, f) if op == spec.OP_VMU_MULC else None

    for limb in range(f.count):
        q = attempt.model.moduli[step.first_mod + limb].q
        if op == spec.OP_VMU_MAC_KEY:
            k0, k1 = fetch_key_limb(attempt, step, f, limb)
        terms_a = [_operand(attempt, step, limb, f.slot_a + d * f.count + limb)
                   for d in range(f.depth)]
        terms_b = []
        if op in TWO_OPERAND:
            terms_b = [_operand(attempt, step, limb, f.slot_b + d * f.count + limb)
                       for d in range(f.depth)]

        if op == spec.OP_VMU_ADD:
            out = addmod(terms_a[0], terms_b[0], q)
        elif op == spec.OP_VMU_SUB:
            out = submod(terms_a[0], terms_b[0], q)
        elif op == spec.OP_VMU_MUL:
            out = mulmod(terms_a[0], terms_b[0], q)
        elif op == spec.OP_VMU_MULC:
            out = mulmod(terms_a[0], constants[limb][0], q)
        elif op == spec.OP_VMU_MAC:
            out = np.zeros(attempt.n, dtype=np.uint64)
            for a, b in zip(terms_a, terms_b):
                out = addmod(out, mulmod(a, b, q), q)
        else:
            out = np.zeros(attempt.n, dtype=np.uint64)
            out2 = np.zeros(attempt.n, dtype=np.uint64)
            for d, a in enumerate(terms_a):
                out = addmod(out, mulmod(a, k0[d], q), q)
                out2 = addmod(out2, mulmod(a, k1[d], q), q)
            _result(attempt, f.slot_out2 + limb, out2)
        _result(attempt, f.slot_out + limb, out)


def source_reads(step, log_n):
    f = Fields(step)
    return f.source_extent(log_n) if f.opcode in WITH_SOURCE else None


units.register_step(spec.OPS_VMU, run, reserved)
units.register_reads(spec.OPS_VMU, source_reads)
units.register_rule(15, rule15)
units.register_rule(16, rule16)
units.register_rule(17, rule17)
units.register_rule(21, rule21)
