# =============================================================================
# vmu.py : vector unit operations, key switches and key stream errors
# =============================================================================

import numpy as np

from vzmodel import Case
from vzmodel import bcu
from vzmodel import emit
from vzmodel import spec
from vzmodel import vmu
from vzmodel.arith import ntt_primes
from vzmodel.engine import Abort

LARGEST_Q_2_17 = 0xFFF00001
TWO_OPERAND = {"add": vmu.add, "sub": vmu.sub, "mul": vmu.mul}
BUSY_TARGET = 85
# bursts per port that the key stream keeps in flight
KEY_PORT_WINDOW = 24
# a read latency that the window of every port cannot cover
SLOW_LATENCY = 2 * KEY_PORT_WINDOW * 16
# a read latency at which a LOAD alone fills the trackers of every port
FULL_LATENCY = 1500
# DR-19: the latency another stream saw behind a window of 64 bursts per port
BESIDE_BOUND = 1024
RESET_HOLD = 5
LANE_FORCE_CYCLES = 30
# a 2^12 limb at one cycle in eight of the read side, the longest memory
# latency and 256 cycles, below the specification's smallest budget beside a
# read-side form (840 cycles at 2^12, which also covers the bursts the store
# engine holds open)
WDOG_BESIDE_COMPUTE = 4096 // 16 + 200 + 256

# the specification's smallest budget beside forms that fill a side: the words
# in flight ahead of a limb's last beat, the longest memory latency and 256
LONGEST_LATENCY = 200
BUDGET_MARGIN = 256
STORE_WORDS_OPEN = 2048
TRAILER_WORDS = 16
LOAD_WORDS_IN_FLIGHT = 65536
# a budget no step of the long compute job comes near
COMPUTE_BUDGET = 1 << 20
# transfer jobs beside one compute job, one queue each
BESIDE_QUEUES = (1, 2, 3, 4)

# slot plan of the 24-limb key switch at 2^16, one job per tile
CIPHER_LIMBS  = 24
DIGIT_LIMBS   = 12
SPECIAL_LIMBS = 12
TILE_LIMBS    = 6
TILE_REGION   = 64
SCALED_SLOT   = 24
EVAL_SLOT     = 36
RESULT_SLOTS  = (48, 54)
RING_SLOT     = 60
RING_SLOTS    = 2


def stated_budget(log_n, load_limbs):
    n = 1 << log_n
    load_words = min(load_limbs * (n + TRAILER_WORDS), LOAD_WORDS_IN_FLIGHT)
    return max(n + STORE_WORDS_OPEN, load_words) // 16 + LONGEST_LATENCY + BUDGET_MARGIN


# -----------------------------------------------------------------------------
# Operands
# -----------------------------------------------------------------------------

def moduli(case, log_n, count, first=0):
    """The largest 32-bit prime with q = 1 mod 2^17 first, then primes for log N."""
    primes = [LARGEST_Q_2_17] + ntt_primes(log_n, count - 1, skip=1)
    for index, q in enumerate(primes[:count]):
        case.modulus(first + index, q)
    return list(range(first, first + count))


def corner_words(case, q, n, phase):
    """q-1, 0, random and q-2 in turn, rotated by phase; the random words sit
    next to corner words of the other operand."""
    words = case.rng.integers(0, q, n, dtype=np.uint64)
    kind = (np.arange(n) + phase) % 4
    words[kind == 0] = q - 1
    words[kind == 1] = 0
    words[kind == 3] = q - 2
    return words


def operand(case, log_n, mods, phase):
    """Limbs whose modulus-0xFFF00001 limb carries the corner words."""
    n = 1 << log_n
    fill = []
    for mod_index in mods:
        q = case.moduli[mod_index].q
        if q == LARGEST_Q_2_17:
            fill.append(corner_words(case, q, n, phase))
        else:
            fill.append(case.rng.integers(0, q, n, dtype=np.uint64))
    return case.limbs(log_n, mods, fill=fill)


# -----------------------------------------------------------------------------
# Jobs
# -----------------------------------------------------------------------------

def two_operand_job(case, queue, name, log_n, mods, in_place):
    """LOAD A, LOAD B chained on it limb by limb, the operation chained on
    LOAD B, and the STORE chained on the operation."""
    count = len(mods)
    a = operand(case, log_n, mods, 0)
    b = operand(case, log_n, mods, 1)
    out = case.out_limbs(log_n, mods)
    slot_out = 0 if in_place else 2 * count
    job = queue.job(log_n=log_n, region_slots=2 * count + (0 if in_place else count),
                    window=Case.window_of(out))
    load_a = job.load(a, slot=0)
    load_b = job.load(b, slot=count, producer=load_a)
    step = TWO_OPERAND[name](job, count, mods[0], 0, count, slot_out, producer=load_b)
    job.store(out, slot=slot_out, producer=step)
    return job


def mulc_job(case, queue, log_n, mods):
    count = len(mods)
    a = operand(case, log_n, mods, 0)
    constants = [case.moduli[index].q - 1 if case.moduli[index].q == LARGEST_Q_2_17
                 else int(case.rng.integers(0, case.moduli[index].q)) for index in mods]
    block = vmu.const_block(case, mods, log_n, constants)
    out = case.out_limbs(log_n, mods)
    job = queue.job(log_n=log_n, region_slots=2 * count, window=Case.window_of(out))
    load = job.load(a, slot=0)
    step = vmu.mulc(job, block, 0, count, producer=load)
    job.store(out, slot=count, producer=step)
    return job


def mac_job(case, queue, log_n, mods, terms, loaded):
    """B is A shifted by one term, so term d multiplies A_d by A_(d+1); terms
    at and past `loaded` come from the zeroed region of a first job."""
    count = len(mods)
    out = case.out_limbs(log_n, mods)
    slot_out = (terms + 1) * count
    job = queue.job(log_n=log_n, region_slots=slot_out + count, window=Case.window_of(out))
    if loaded < terms + 1:
        job.fresh_region = True
    for term in range(loaded):
        job.load(operand(case, log_n, mods, term), slot=term * count)
    vmu.mac(job, count, mods[0], terms, 0, count, slot_out, barrier=True)
    job.store(out, slot=slot_out, barrier=True)
    return job


def mac_key_job(case, queue, log_n, mods, digits, key_slots, keys=None, **kwargs):
    """Digits loaded, then the key inner product and both results stored."""
    count = len(mods)
    digit_limbs = [operand(case, log_n, mods, d) for d in range(digits)]
    keys = keys or vmu.key_material(case, log_n, mods, digits)
    out = case.out_limbs(log_n, mods)
    out2 = case.out_limbs(log_n, mods)
    slot_out = digits * count
    ring = slot_out + 2 * count
    job = queue.job(log_n=log_n, region_slots=ring + key_slots, window=Case.window_of(out, out2),
                    **kwargs)
    for d in range(digits):
        job.load(digit_limbs[d], slot=d * count)
    step = vmu.mac_key(job, keys, 0, slot_out, slot_out + count, ring, key_slots, barrier=True)
    job.store(out, slot=slot_out, producer=step)
    job.store(out2, slot=slot_out + count, producer=step)
    return job, keys


def key_switch_job(case, queue, log_n, mods, key_slots):
    """Two extension digits in coefficient form: LOAD and forward NTT of each
    digit, the key inner product, inverse NTT and STORE of both results.

    The forward NTT of digit d uses result range d as its temporary, and the
    inverse NTT of result d the range of digit d, which the key inner product
    has finished with."""
    count = len(mods)
    digits = [case.limbs(log_n, mods) for _ in range(2)]
    keys = vmu.key_material(case, log_n, mods, 2)
    out = [case.out_limbs(log_n, mods) for _ in range(2)]
    results = [2 * count, 3 * count]
    ring = 4 * count
    job = queue.job(log_n=log_n, region_slots=ring + key_slots, window=Case.window_of(*out))
    loads = [job.load(digits[d], slot=d * count) for d in range(2)]
    for d in range(2):
        job.ntt(count, mods[0], d * count, d * count, results[d], producer=loads[d])
    inner = vmu.mac_key(job, keys, 0, results[0], results[1], ring, key_slots, barrier=True)
    inverse = [job.ntt(count, mods[0], results[d], results[d], d * count, inverse=True,
                       producer=inner) for d in range(2)]
    for d in range(2):
        job.store(out[d], slot=results[d], producer=inverse[d])
    return job, keys


def tile_job(case, queue, cipher, first):
    """One tile of the 24-limb key switch: extended limbs `first` to
    first+5, ciphertext limb k in slot k, digit d in the evaluation form in
    slots 36+6d. A digit that owns the tile's limbs is transformed, every
    other digit is extended into them and transformed in place."""
    log_n = cipher.log_n
    mods = list(range(first, first + TILE_LIMBS))
    digits = cipher.count // DIGIT_LIMBS
    own = first // DIGIT_LIMBS if first < cipher.count else None
    keys = vmu.key_material(case, log_n, mods, digits)
    out = [case.out_limbs(log_n, mods) for _ in RESULT_SLOTS]
    job = queue.job(log_n=log_n, region_slots=TILE_REGION, window=Case.window_of(*out))

    # digits
    loads = []
    for d in range(digits):
        low = d * DIGIT_LIMBS
        if d == own:
            loads.append(job.load(cipher, slot=first, first=first, count=TILE_LIMBS))
        else:
            loads.append(job.load(cipher, slot=low, first=low, count=DIGIT_LIMBS))

    # evaluation form in the tile's limbs
    transformed = False
    if own is not None:
        job.ntt(TILE_LIMBS, first, first, EVAL_SLOT + own * TILE_LIMBS, SCALED_SLOT,
                producer=loads[own])
        transformed = True
    for d in range(digits):
        if d == own:
            continue
        low = d * DIGIT_LIMBS
        slot = EVAL_SLOT + d * TILE_LIMBS
        qs = [case.moduli[index].q for index in cipher.mods[low:low + DIGIT_LIMBS]]
        ps = [case.moduli[index].q for index in mods]
        block = bcu.place_block(case, bcu.ext_constants(qs, ps), first, log_n)
        # The scaled sources share slots 24 to 35 with the NTT temporaries, so
        # a conversion waits for the NTT before it, and an NTT for the whole
        # conversion before it.
        if transformed:
            wait = dict(barrier=True)
        else:
            wait = dict(producer=loads[d], sync_whole=True)
        ext = bcu.add(job, spec.OP_BCU_EXT, TILE_LIMBS, first, low, slot, block,
                      slot_tmp=SCALED_SLOT, src_count=DIGIT_LIMBS, src_mod=cipher.mods[low],
                      **wait)
        job.ntt(TILE_LIMBS, first, slot, slot, SCALED_SLOT, producer=ext, sync_whole=True)
        transformed = True

    # key inner product and results
    inner = vmu.mac_key(job, keys, EVAL_SLOT, RESULT_SLOTS[0], RESULT_SLOTS[1], RING_SLOT,
                        RING_SLOTS, barrier=True)
    for result, slot in zip(out, RESULT_SLOTS):
        job.store(result, slot=slot, producer=inner)
    return job


def long_mul_job(case, queue, log_n, mods, repeats, **kwargs):
    """A times B, `repeats` times over in place, each product chained limb by
    limb on the one before, so the vector unit reads both operands without a break."""
    count = len(mods)
    a = operand(case, log_n, mods, 0)
    b = operand(case, log_n, mods, 1)
    out = case.out_limbs(log_n, mods)
    job = queue.job(log_n=log_n, region_slots=2 * count, window=Case.window_of(out), **kwargs)
    job.load(a, slot=0)
    load_b = job.load(b, slot=count, barrier=True)
    step = vmu.mul(job, count, mods[0], 0, count, 0, producer=load_b, sync_whole=True)
    for _ in range(repeats - 1):
        step = vmu.mul(job, count, mods[0], 0, count, 0, producer=step)
    job.store(out, slot=0, producer=step)
    return job, b


def transfer_job(case, queue, log_n, mods, wdog_budget, src=None):
    src = src or case.limbs(log_n, mods)
    out = case.out_limbs(log_n, mods)
    job = queue.job(log_n=log_n, region_slots=len(mods), window=Case.window_of(out),
                    wdog_budget=wdog_budget)
    load = job.load(src, slot=0)
    job.store(out, slot=0, producer=load)
    return job


# -----------------------------------------------------------------------------
# Host programs
# -----------------------------------------------------------------------------

def lane_force_program(script, case, out):
    """A lane register is held wrong while the first rows of the step pass."""
    emit.setup(script, case)
    emit.doorbells(script, case)
    script.add("wait_lanes")
    script.add("force_lane", LANE_FORCE_CYCLES)
    emit.finish(script, case, out)


def beside_program(operand_b):
    """The other queue is rung once the vector job has loaded its operands."""

    def program(script, case, out):
        emit.setup(script, case)
        script.add("doorbell", 0, 1, 0)
        script.add("wait_r", operand_b.limb_addr(operand_b.count - 1) + 4 * operand_b.n)
        script.add("idle", 200)
        script.add("doorbell", 1, 1, 1)
        emit.finish(script, case, out)

    return program


def key_beside_program(keys):
    """The other queue is rung once the key stream of the inner product runs."""

    def program(script, case, out):
        emit.setup(script, case)
        script.add("doorbell", 0, 1, 0)
        script.add("wait_r", keys.addr)
        script.add("idle", 200)
        script.add("doorbell", 1, 1, 1)
        script.add("span", 1, 1, 0, case.queues[1].dr_base)
        emit.finish(script, case, out)

    return program


def many_beside_program(operand_b):
    """Every transfer queue is rung at once when the vector job has loaded its
    operands, and the time to each completion is printed."""

    def program(script, case, out):
        emit.setup(script, case)
        script.add("doorbell", 0, 1, 0)
        script.add("wait_r", operand_b.limb_addr(operand_b.count - 1) + 4 * operand_b.n)
        script.add("idle", 200)
        for qid in BESIDE_QUEUES:
            script.add("doorbell", qid, 1, qid)
        for qid in BESIDE_QUEUES:
            script.add("span", qid, qid, 0, case.queues[qid].dr_base)
        emit.finish(script, case, out)

    return program


def busy_program(keys):
    """Every job runs as usual; the R beats of the key material are timed."""

    def program(script, case, out):
        emit.setup(script, case)
        script.add("busy_range", keys.addr, keys.end)
        emit.doorbells(script, case)
        script.add("cpl")
        script.add("busy_show", BUSY_TARGET)
        emit.finish(script, case, out)

    return program


def checked_program(check):
    """Every queue is rung at once and every job runs as usual, then the
    testbench's own count named by check must have been seen."""

    def program(script, case, out):
        emit.setup(script, case)
        emit.doorbells(script, case)
        script.add("cpl")
        script.add(check)
        emit.finish(script, case, out)

    return program


def beside_key_program(keys, other, src):
    """The second queue is rung once the key stream runs; the latency of its
    descriptor burst and of its LOAD bursts is printed and bounded."""

    def program(script, case, out):
        emit.setup(script, case)
        script.add("doorbell", 0, 1, 0)
        script.add("wait_r", keys.burst_addr(0, 32, 0))
        script.add("doorbell", other.qid, 1, 1)
        script.add("cpl")
        script.add("lat_show", other.dr_base, 1, BESIDE_BOUND)
        for limb in range(src.count):
            script.add("lat_show", src.limb_addr(limb), 4 * src.n // spec.BURST_BYTES,
                       BESIDE_BOUND)
        emit.finish(script, case, out)

    return program


def key_reset_program(keys):
    """A reset once the key stream has started, with reads outstanding; after
    it every register is back at reset and the jobs run again from the start."""

    def program(script, case, out):
        emit.setup(script, case)
        emit.doorbells(script, case)
        script.add("wait_r", keys.burst_addr(0, 2, 1))
        script.add("reset_reads", 1, RESET_HOLD)
        script.rd(spec.REG_ID, spec.ID_VALUE)
        for queue in case.queues.values():
            script.rd(spec.queue_reg(queue.qid, spec.Q_CTRL), 0, 0x3)
            script.rd(spec.queue_reg(queue.qid, spec.Q_DR_TAIL), 0, 0xFFFF)
            script.rd(spec.queue_reg(queue.qid, spec.Q_CR_TAIL), 0, 0xFFFF)
        script.rd(spec.REG_STATUS, 0, 0x3F00)
        emit.setup(script, case)
        emit.doorbells(script, case)
        emit.finish(script, case, out)

    return program


# -----------------------------------------------------------------------------
# Rejected descriptors
# -----------------------------------------------------------------------------

def rule_mac_job(case, queue, mods):
    """LOAD of A, LOAD of B chained on it, a one-term MAC waiting for the
    whole of LOAD B, and its STORE."""
    count = len(mods)
    out = case.out_limbs(12, mods)
    job = queue.job(log_n=12, region_slots=3 * count, window=Case.window_of(out))
    load_a = job.load(operand(case, 12, mods, 0), slot=0)
    load_b = job.load(operand(case, 12, mods, 1), slot=count, producer=load_a)
    step = vmu.mac(job, count, mods[0], 1, 0, count, 2 * count, producer=load_b, sync_whole=True)
    job.store(out, slot=2 * count, producer=step)
    return job, step


def rule_job(case, queue, variant, mods):
    """A job with one vector field broken. The key inner product job of two
    limbs holds the digits in slots 0 to 3, the results in 4 to 7 and the
    ring in 8 and 9."""
    if variant == "rule_17c":
        job = mulc_job(case, queue, 12, mods)
        top = (1 << 48) - spec.BURST_BYTES
        job.steps[1][4] = top & spec.WORD_MASK
        job.steps[1][5] = top >> 32
        return job
    if variant in ("rule_16", "rule_16b", "rule_21", "rule_21b"):
        job, step = rule_mac_job(case, queue, mods)
        record = job.steps[step]
        if variant == "rule_16":
            record[3] = 0
        elif variant == "rule_16b":
            # an ADD with TERMS 1
            record[0] = (record[0] & ~0xFF) | spec.OP_VMU_ADD
        elif variant == "rule_21":
            record[0] &= ~(1 << 13)
        else:
            # limb sync is fine for the other vector operations
            record[0] = (record[0] & ~0xFF & ~(1 << 13)) | spec.OP_VMU_MUL
            record[3] = 0
        return job

    job, keys = mac_key_job(case, queue, 12, mods, 2, 2)
    record = job.steps[2]
    if variant == "rule_15":
        # the second result runs one slot past the region
        record[2] = (record[2] & 0x00FF_FFFF) | (9 << 24)
    elif variant == "rule_15b":
        record[6] = 8 | (3 << 8)
    elif variant == "rule_15c":
        # six terms of A run past the region
        record[3] = 6
    elif variant == "rule_16c":
        record[6] = 8
    elif variant == "rule_16d":
        # the ring covers the last limb of digit 1 and the first of the result
        record[6] = 3 | (2 << 8)
    elif variant == "rule_16e":
        record[2] = (record[2] & 0x00FF_FFFF) | (5 << 24)
    elif variant == "rule_17":
        record[4] += 512
    elif variant == "rule_17b":
        # the window holds the trailer of the last key limb
        job.window = (keys.trailer_addr(keys.count - 1), 1)
    else:
        raise ValueError("unknown variant %s" % variant)
    return job


# -----------------------------------------------------------------------------
# Cases
# -----------------------------------------------------------------------------

def build(variant, seed):
    full = variant.startswith(("keyswitch_64k", "keyswitch_tiles", "perf_", "key_beside",
                               "key_abort_full", "const_port3"))
    case = Case("vmu:%s" % variant, seed,
                spad_rows=spec.FULL_SPAD_ROWS if full else spec.SIM_SPAD_ROWS)
    # the six tile jobs of the 24-limb key switch need a ring of eight
    ring_log = 3 if variant.startswith("keyswitch_tiles") else 2
    queue = case.queue(0, dr_size_log=ring_log, cr_size_log=ring_log)
    name, _, size = variant.partition("_")

    if name in TWO_OPERAND and size in ("4k", "64k"):
        log_n = 12 if size == "4k" else 16
        mods = moduli(case, log_n, 4 if size == "4k" else 2)
        two_operand_job(case, queue, name, log_n, mods, in_place=size == "64k")
        case.timeout = 400_000

    elif variant in ("mulc_4k", "mulc_64k"):
        log_n = 12 if size == "4k" else 16
        mulc_job(case, queue, log_n, moduli(case, log_n, 4 if size == "4k" else 2))
        case.timeout = 400_000

    elif variant == "mac_4k":
        # twelve terms over two limbs, thirteen LOADs
        mac_job(case, queue, 12, moduli(case, 12, 2), 12, 13)

    elif variant == "mac_4k_terms15":
        # fifteen terms of one limb, the last three of them zero
        mac_job(case, queue, 12, moduli(case, 12, 1), 15, 12)

    elif variant == "mac_64k":
        mods = moduli(case, 16, 1)
        mac_job(case, queue, 16, mods, 2, 3)
        case.timeout = 400_000

    elif variant == "mac_key_4k":
        mac_key_job(case, queue, 12, moduli(case, 12, 3), 3, 2)

    elif variant == "mac_key_64k":
        # one limb and one digit fill the reduced scratchpad, and the ring of
        # one slot wraps once
        mods = moduli(case, 16, 1)
        qm1 = [np.full((1, 1, 1 << 16), LARGEST_Q_2_17 - 1, dtype=np.uint64)] * 2
        keys = vmu.key_material(case, 16, mods, 1, fill=(qm1[0], qm1[1]))
        mac_key_job(case, queue, 16, mods, 1, 1, keys=keys)
        case.timeout = 400_000

    elif variant == "keyswitch_4k":
        key_switch_job(case, queue, 12, moduli(case, 12, 4), 2)

    elif variant == "keyswitch_64k":
        # two extension digits of twelve limbs into two results of twelve limbs
        key_switch_job(case, queue, 16, moduli(case, 16, 12), 2)
        case.timeout = 3_000_000
        case.idle_wait = 40_000

    elif variant == "keyswitch_tiles_64k":
        # the 24-limb key switch as six tile jobs of one whole-scratchpad
        # region each, ciphertext moduli 0 to 23 and special moduli 24 to 35
        mods = moduli(case, 16, CIPHER_LIMBS + SPECIAL_LIMBS)
        cipher = operand(case, 16, mods[:CIPHER_LIMBS], 0)
        for first in range(0, CIPHER_LIMBS + SPECIAL_LIMBS, TILE_LIMBS):
            tile_job(case, queue, cipher, first)
        case.timeout = 12_000_000
        case.idle_wait = 40_000

    elif variant == "keyswitch_four":
        # DR-4: four key switches in four queues at once
        mods = moduli(case, 12, 12)
        for number in range(4):
            other = queue if number == 0 else case.queue(4 * number, dr_size_log=2, cr_size_log=2)
            key_switch_job(case, other, 12, mods[3 * number:3 * number + 3], 2)
        case.timeout = 400_000

    elif variant in ("key_slverr_last", "key_slverr_trailer"):
        # the last beat of the last data burst once, or the last key trailer always
        _, keys = mac_key_job(case, queue, 12, moduli(case, 12, 3), 2, 2)
        if variant == "key_slverr_last":
            case.read_error(keys.trailer_addr(2) - spec.BEAT_BYTES, spec.RESP_SLVERR, 1)
        else:
            case.read_error(keys.trailer_addr(2), spec.RESP_SLVERR, 0)

    elif variant == "key_range":
        # a key word equal to q adds nothing to the checksum
        mods = moduli(case, 12, 2)
        _, keys = mac_key_job(case, queue, 12, mods, 2, 2)
        case.mem.write(keys.burst_addr(1, 5, 1) + 4 * 200, [case.moduli[mods[1]].q])

    elif variant == "key_trailer":
        mods = moduli(case, 12, 2)
        _, keys = mac_key_job(case, queue, 12, mods, 2, 2)
        word = int(case.mem.read(keys.trailer_addr(0) + 4, 1)[0])
        case.mem.write(keys.trailer_addr(0) + 4, [(word & ~0x3F) | mods[1]])

    elif variant == "key_checksum_once":
        mods = moduli(case, 12, 2)
        _, keys = mac_key_job(case, queue, 12, mods, 2, 2)
        value = int(keys.k1[1][0][130])
        bit = next(bit for bit in range(4, 32) if value ^ (1 << bit) < case.moduli[mods[1]].q)
        addr = keys.burst_addr(1, 1, 0) + 4 * (128 + 2)
        case.flip(addr, (addr % 64) // 4, bit, 1)

    elif variant == "const_checksum_once":
        job = mulc_job(case, queue, 12, moduli(case, 12, 3))
        block = job.steps[1][4] | (job.steps[1][5] << 32)
        case.flip(block + 4 * 3, 3, 0, 1)

    elif variant == "const_trailer":
        job = mulc_job(case, queue, 12, moduli(case, 12, 3))
        trailer = (job.steps[1][4] | (job.steps[1][5] << 32)) + spec.BURST_BYTES
        word = int(case.mem.read(trailer + 4, 1)[0])
        case.mem.write(trailer + 4, [(word & ~0x1F00) | (13 << 8)])

    elif variant == "key_reset":
        _, keys = mac_key_job(case, queue, 13, moduli(case, 13, 3), 2, 1)
        case.program = key_reset_program(keys)
        case.timeout = 100_000

    elif variant == "residue_lane":
        # DR-9: a residue error in a vector lane, cleared by the retry; the
        # limb that the force hits depends on timing
        job = two_operand_job(case, queue, "add", 12, moduli(case, 12, 4), in_place=False)
        job.forced_abort = Abort(spec.CAUSE_RESIDUE, 2, None, unit=spec.UNIT_VMU)
        job.forced_attempts = 1
        case.program = lane_force_program
        case.timeout = 100_000

    elif variant == "store_beside_mul":
        # DR-16: another queue's LOAD and STORE beside twelve products of
        # seven limbs at 2^14, with the watchdog budget at its minimum
        mods = moduli(case, 14, 7)
        _, operand_b = long_mul_job(case, queue, 14, mods, 12)
        other = case.queue(1, dr_size_log=2, cr_size_log=2)
        transfer_job(case, other, 12, moduli(case, 12, 4, first=10), WDOG_BESIDE_COMPUTE)
        case.program = beside_program(operand_b)
        case.timeout = 400_000

    elif variant == "store_beside_mac_key":
        # another queue's LOAD and STORE beside a long key inner product, three
        # digits over ten limbs, at the stated budget
        _, keys = mac_key_job(case, queue, 12, moduli(case, 12, 10), 3, 2,
                              wdog_budget=COMPUTE_BUDGET)
        other = case.queue(1, dr_size_log=2, cr_size_log=2)
        transfer_job(case, other, 12, moduli(case, 12, 4, first=10), stated_budget(12, 4))
        case.program = key_beside_program(keys)
        case.timeout = 400_000
        case.notes.append("LOAD and STORE job budget %d cycles" % stated_budget(12, 4))

    elif variant == "four_beside_mul":
        # DR-18: four queues' LOAD and STORE jobs beside eight products of
        # sixteen limbs, every transfer job at the default budget
        mods = moduli(case, 12, 16)
        _, operand_b = long_mul_job(case, queue, 12, mods, 8, wdog_budget=COMPUTE_BUDGET)
        case.registers.append((spec.REG_WDOG_DEFAULT, stated_budget(12, 4)))
        shared = moduli(case, 12, 4, first=16)
        for qid in BESIDE_QUEUES:
            transfer_job(case, case.queue(qid, dr_size_log=2, cr_size_log=2), 12, shared, 0)
        case.program = many_beside_program(operand_b)
        case.timeout = 600_000
        case.notes.append("default budget %d cycles" % stated_budget(12, 4))

    elif variant.startswith("perf_d"):
        # DR-3, DR-15: four limbs at 2^16, digits already loaded; the _rand
        # forms draw each latency up to 200 cycles and reorder across IDs
        digits = int(variant[len("perf_d"):].partition("_")[0])
        case.read_latency = (1, 200) if variant.endswith("_rand") else (200, 200)
        case.backpressure = (0, 0, 0, 0, 0)
        _, keys = mac_key_job(case, queue, 16, moduli(case, 16, 4), digits, 2)
        case.program = busy_program(keys)
        case.timeout = 1_000_000
        case.idle_wait = 40_000

    elif variant == "key_abort_full":
        # DR-19: an SLVERR in the second key limb while every port holds its
        # window, then the retry; a ring of four 2^13 slots (128 bursts)
        # leaves the window as the only bound
        case.read_latency = (SLOW_LATENCY, SLOW_LATENCY)
        case.backpressure = (0, 0, 0, 0, 0)
        _, keys = mac_key_job(case, queue, 13, moduli(case, 13, 3), 2, 4)
        case.read_error(keys.burst_addr(1, 20, 1) + 5 * spec.BEAT_BYTES, spec.RESP_SLVERR, 1)
        # the key stream must be aborted once with every port at its window
        case.program = checked_program("key_full_check")
        case.timeout = 400_000

    elif variant == "key_beside_latency":
        # DR-19: another queue's descriptor fetch and LOAD during a key stream
        case.read_latency = (200, 200)
        case.backpressure = (0, 0, 0, 0, 0)
        _, keys = mac_key_job(case, queue, 16, moduli(case, 16, 4), 1, 2)
        other = case.queue(1, dr_size_log=2, cr_size_log=2)
        mods = moduli(case, 12, 4, first=10)
        src = case.limbs(12, mods)
        transfer_job(case, other, 12, mods, 0, src=src)
        case.program = beside_key_program(keys, other, src)
        case.timeout = 1_000_000
        case.idle_wait = 40_000

    elif variant == "const_port3_full":
        # a LOAD of three 2^16 limbs fills every port at this latency while
        # the other queue's constant block and LOAD are in flight
        case.read_latency = (FULL_LATENCY, FULL_LATENCY)
        case.backpressure = (0, 0, 0, 0, 0)
        transfer_job(case, queue, 16, moduli(case, 16, 3), 0)
        other = case.queue(1, dr_size_log=2, cr_size_log=2)
        mulc_job(case, other, 12, moduli(case, 12, 3, first=10))
        # a constant burst must be out while port 3 has only its reserved trackers
        case.program = checked_program("const_full_check")
        case.timeout = 400_000

    elif variant.startswith("rule_"):
        # the rejected job, a good job, and one that waits on both
        mods = moduli(case, 12, 2)
        rule_job(case, queue, variant, mods)
        two_operand_job(case, queue, "add", 12, mods, in_place=False)
        two_operand_job(case, queue, "sub", 12, mods, in_place=True).wait_prev = True

    else:
        raise ValueError("unknown variant %s" % variant)
    return case
