# =============================================================================
# bcu.py : basis conversion steps, constant blocks and their errors
# =============================================================================

import numpy as np

from vzmodel import Case
from vzmodel import aut
from vzmodel import bcu
from vzmodel import emit
from vzmodel import spec
from vzmodel import vmu
from vzmodel.arith import ntt_primes
from vzmodel.engine import Abort

LARGEST_Q_2_17 = 0xFFF00001

# unit numbers of the testbench's compute-unit probes
PROBE_AUT = 0
PROBE_BCU = 1
NO_WATCH = 0xFF
# force site of the conversion probe that both passes of a step load
SITE_OPERAND = 1
ABORT_BOUND = 64
# cycles past the scaling pass before the accumulator lanes run
SETUP_MARGIN = 200

# the specification's smallest budget for a LOAD and STORE job of four limbs
# of 2^12: the words in flight ahead of a limb's last beat, the longest memory
# latency and 256 cycles
BESIDE_BUDGET = max(4096 + 2048, 4 * (4096 + 16)) // 16 + 200 + 256
# a budget no step of the long conversion job comes near
COMPUTE_BUDGET = 1 << 20
# the conversion step still reads rows when the other job completes
ACTIVE_WITHIN = 64
# the long conversion beside the transfer job, 384 limb products that outlast
# the transfer job about twice over, in 60 of the 64 slots
EXT_SOURCES = 16
EXT_TARGETS = 24

# The first job's constant burst is held long past the read error that aborts
# the job, so the constant context drains while both consumers ask for blocks.
CONST_HOLD = 8000
ERROR_HOLD = 600

# constant RAM bits flipped by the testbench, data bits only
ONE_BIT = 1 << 11
TWO_BITS = (1 << 3) | (1 << 20)


# -----------------------------------------------------------------------------
# Moduli and steps
# -----------------------------------------------------------------------------

def moduli(case, log_n, count, first=0, last=None):
    """count moduli from index first on; `last` replaces the final one."""
    primes = ntt_primes(log_n, count + 1, skip=1)
    if last is None:
        primes = primes[:count]
    else:
        primes = [q for q in primes if q != last][:count - 1] + [last]
    for index, q in enumerate(primes):
        case.modulus(first + index, q, choice=2 * (index % 8) + 1)
    return primes


def ext_job(case, queue, sources, targets, log_n=12, **kwargs):
    """LOAD of the sources, BCU_EXT into the targets, STORE of the results and of
    the scaled sources. Sources use moduli 0..S-1, targets S..S+T-1."""
    primes = [case.moduli[index].q for index in range(sources + targets)]
    src_mods = list(range(sources))
    dst_mods = list(range(sources, sources + targets))
    src = case.limbs(log_n, src_mods)
    dst = case.out_limbs(log_n, dst_mods)
    scaled = case.out_limbs(log_n, src_mods)
    consts = bcu.ext_constants(primes[:sources], primes[sources:])
    addr = bcu.place_block(case, consts, sources, log_n)
    job = queue.job(log_n=log_n, region_slots=2 * sources + targets,
                    window=Case.window_of(dst, scaled), **kwargs)
    load = job.load(src, slot=0)
    ext = bcu.add(job, spec.OP_BCU_EXT, targets, sources, 0, sources, addr,
                  slot_tmp=sources + targets, src_count=sources, src_mod=0, producer=load,
                  sync_whole=True)
    job.store(dst, slot=sources, producer=ext)
    job.store(scaled, slot=sources + targets, producer=ext, sync_whole=True)
    return job, src, dst, addr


def rescale_job(case, queue, count, log_n, fill="random"):
    """LOAD of count limbs over moduli 0..L-1, BCU_RESCALE and STORE of L-1 limbs."""
    qs = [case.moduli[index].q for index in range(count)]
    mods = list(range(count))
    src = case.limbs(log_n, mods, fill=fill)
    dst = case.out_limbs(log_n, mods[:-1])
    addr = bcu.place_block(case, bcu.rescale_constants(qs), 0, log_n)
    job = queue.job(log_n=log_n, region_slots=2 * count - 1, window=Case.window_of(dst))
    load = job.load(src, slot=0)
    step = bcu.add(job, spec.OP_BCU_RESCALE, count, 0, 0, count, addr, producer=load,
                   sync_whole=True)
    job.store(dst, slot=count, producer=step)
    return job, src, dst


def lincomb_job(case, queue, sources, targets):
    table = [[int(c) for c in case.rng.integers(0, 1 << 32, sources)] for _ in range(targets)]
    addends = [0xFFFFFFFF, 0] + [int(a) for a in case.rng.integers(0, 1 << 32, targets - 2)]
    src = case.limbs(12, list(range(sources)))
    dst = case.out_limbs(12, list(range(sources, sources + targets)))
    addr = bcu.place_block(case, bcu.lincomb_constants(table, addends), sources, 12)
    job = queue.job(log_n=12, region_slots=sources + targets, window=Case.window_of(dst))
    load = job.load(src, slot=0)
    step = bcu.add(job, spec.OP_BCU_LINCOMB, targets, sources, 0, sources, addr,
                   src_count=sources, producer=load, sync_whole=True)
    job.store(dst, slot=sources, producer=step)
    return job, src, dst


def mulc_job(case, queue, mods):
    """LOAD, VMU_MULC chained limb by limb, STORE; returns the job, its source
    and its constant block."""
    count = len(mods)
    src = case.limbs(12, mods)
    block = vmu.const_block(case, mods, 12)
    dst = case.out_limbs(12, mods)
    job = queue.job(log_n=12, region_slots=2 * count, window=Case.window_of(dst))
    load = job.load(src, slot=0)
    step = vmu.mulc(job, block, 0, count, producer=load)
    job.store(dst, slot=count, producer=step)
    return job, src, block


def const_both(case, queue):
    """Queue 0's VMU_MULC job takes the constant context, whose data burst is
    held, and is aborted by a read error on its LOAD. The BCU_RESCALE job of
    queue 1 and the VMU_MULC job of queue 2 are rung once the error is in,
    so both units present a constant request while the context drains."""
    moduli(case, 12, 8)
    _, src, block = mulc_job(case, queue, [0, 1, 2, 3])
    error_addr = src.limb_addr(3)
    case.hold_r(block.addr, CONST_HOLD)
    case.hold_r(error_addr, ERROR_HOLD)
    case.read_error(error_addr, spec.RESP_SLVERR, 1)

    conversion = case.queue(1, dr_size_log=2, cr_size_log=2)
    pair = [4, 5]
    qs = [case.moduli[index].q for index in pair]
    rescale_src = case.limbs(12, pair)
    rescale_dst = case.out_limbs(12, pair[:1])
    addr = bcu.place_block(case, bcu.rescale_constants(qs), pair[0], 12)
    job = conversion.job(log_n=12, region_slots=3, window=Case.window_of(rescale_dst))
    load = job.load(rescale_src, slot=0)
    step = bcu.add(job, spec.OP_BCU_RESCALE, 2, pair[0], 0, 2, addr, producer=load,
                   sync_whole=True)
    job.store(rescale_dst, slot=2, producer=step)

    mulc_job(case, case.queue(2, dr_size_log=2, cr_size_log=2), [6, 7])
    case.program = const_both_program(error_addr, block.addr)
    case.timeout = 200_000
    case.notes.append("constant data burst held %d cycles, LOAD error burst held %d cycles"
                      % (CONST_HOLD, ERROR_HOLD))


def ntt_job(queue, src, dst):
    count = src.count
    job = queue.job(log_n=src.log_n, region_slots=3 * count, window=Case.window_of(dst))
    load = job.load(src, slot=0)
    transform = job.ntt(count, src.mods[0], 0, count, 2 * count, producer=load)
    job.store(dst, slot=count, producer=transform)
    return job


# -----------------------------------------------------------------------------
# Host programs
# -----------------------------------------------------------------------------

def const_single_program(word):
    def program(script, case, out):
        emit.setup(script, case)
        emit.doorbells(script, case)
        script.add("const_done_wait")
        script.add("const_flip", word, ONE_BIT)
        emit.finish(script, case, out)

    return program


def const_ded_program(retried_burst, word):
    """Queue 1's conversion starts once queue 0's job has taken its write error
    and retries; the constant word goes bad once the block has landed."""

    def program(script, case, out):
        emit.setup(script, case)
        script.add("doorbell", 0, 1, 0)
        script.add("wait_bdone", retried_burst, 1)
        script.add("doorbell", 1, 1, 1)
        script.add("const_done_wait")
        script.add("const_flip", word, TWO_BITS)
        # queue 0's retry has not completed yet
        script.rd(spec.queue_reg(0, spec.Q_CR_TAIL), 0, 0xFFFF)
        emit.finish(script, case, out)

    return program


def scaling_cycles(sources, log_n=12):
    """Cycles of the BCU_EXT scaling pass, which the accumulator lanes sit out."""
    return sources * (1 << log_n) // 64


def lane_program(src, cycles, delay):
    """The accumulator lane is forced once the scaling pass is over."""

    def program(script, case, out):
        emit.setup(script, case)
        emit.doorbells(script, case)
        script.add("wait_r", src.limb_addr(src.count - 1) + 4 * src.n)
        script.add("unit_wait", PROBE_BCU)
        script.add("idle", delay)
        script.add("unit_force", PROBE_BCU, cycles, NO_WATCH)
        emit.finish(script, case, out)

    return program


def both_busy_program(src, dst_ranges, forced):
    """Both units run steps of the job when one of them is forced; the job's
    memory traffic and both units' scratchpad requests must stop within the
    bound."""

    def program(script, case, out):
        emit.setup(script, case)
        low = min(r[0] for r in dst_ranges)
        high = max(r[1] for r in dst_ranges)
        script.add("watch", 0, src.addr, src.end, low, high)
        emit.doorbells(script, case)
        script.add("wait_r", src.limb_addr(src.count - 1) + 4 * src.n)
        script.add("unit_wait", PROBE_BCU)
        script.add("unit_wait", PROBE_AUT)
        if forced == PROBE_BCU:
            # Every granted conversion beat loads the lane operand, in the
            # scaling pass as in the accumulation pass, so the force starts
            # at a conversion read with the automorphism unit running.
            script.add("unit_wait", PROBE_BCU)
            script.add("unit_force", forced, 40, 0, SITE_OPERAND)
        else:
            script.add("unit_force", forced, 40, 0)
        script.add("cpl")
        script.add("abort_check", 0)
        script.add("unit_abort_check", ABORT_BOUND, forced)
        emit.finish(script, case, out)

    return program


def const_both_program(error_addr, held_addr):
    """Queues 1 and 2 are rung after queue 0's read error, with the constant
    burst still held."""

    def program(script, case, out):
        emit.setup(script, case)
        script.add("doorbell", 0, 1, 0)
        script.add("wait_r", error_addr)
        script.add("r_held", held_addr)
        script.add("doorbell", 1, 1, 1)
        script.add("doorbell", 2, 1, 2)
        script.add("cpl")
        script.add("const_both")
        emit.finish(script, case, out)

    return program


# -----------------------------------------------------------------------------
# Validation: the rejected job, a good one, and one that depends on both
# -----------------------------------------------------------------------------

def ext_beside_program(store_queue):
    """The other queue is rung once the conversion step reads its sources."""

    def program(script, case, out):
        emit.setup(script, case)
        script.add("doorbell", 0, 1, 0)
        script.add("unit_wait", PROBE_BCU)
        script.add("doorbell", store_queue, 1, 1)
        script.add("span", 1, store_queue, 0, case.queues[store_queue].dr_base)
        script.add("unit_active", PROBE_BCU, ACTIVE_WITHIN)
        emit.finish(script, case, out)

    return program


def validation(case, rule):
    moduli(case, 12, 4)
    queue = case.queue(0, dr_size_log=2, cr_size_log=2)
    bad, _, dst, addr = ext_job(case, queue, 2, 2)
    ext_job(case, queue, 2, 2)
    ext_job(case, queue, 2, 2, wait_prev=True)
    record = bad.steps[1]
    if rule == "rule19_src0":
        record[3] &= ~0x7F
    elif rule == "rule19_rescale_src":
        record[0] = (record[0] & ~0xFF) | spec.OP_BCU_RESCALE
        record[2] = 0 | (2 << 8)
    elif rule == "rule19_out_in":
        record[2] = (record[2] & ~0xFF00) | (1 << 8)
    elif rule == "rule19_tmp_out":
        record[2] = (record[2] & ~0xFF0000) | (3 << 16)
    elif rule == "rule19_src_mod":
        # sources from modulus 40 on, which the host never writes
        record[3] = (record[3] & ~0x3F0000) | (40 << 16)
    elif rule == "rule20":
        # a rescale of one limb, its constant block empty
        record[0] = (record[0] & ~0xFF) | spec.OP_BCU_RESCALE
        record[1] = (record[1] & ~0x7F) | 1
        record[2] = 0 | (1 << 8)
        record[3] = 0
    elif rule == "rule21":
        record[0] &= ~(1 << 13)
    elif rule == "rule17_align":
        record[4] += 64
    elif rule == "rule17_window":
        bad.window = (min(dst.addr, addr), (max(dst.end, addr + 2048) - min(dst.addr, addr)) // 1024)
    elif rule == "rule15":
        record[2] = (record[2] & ~0xFF0000) | (5 << 16)
    elif rule == "rule19_over_20":
        # a rescale of one limb with a source count: rule 19 comes first
        record[0] = (record[0] & ~0xFF) | spec.OP_BCU_RESCALE
        record[1] = (record[1] & ~0x7F) | 1
        record[2] = 0 | (1 << 8)
    else:
        raise ValueError("unknown variant %s" % rule)


# -----------------------------------------------------------------------------
# Cases
# -----------------------------------------------------------------------------

def build(variant, seed):
    full = variant == "ext_24_36"
    case = Case("bcu:%s" % variant, seed,
                spad_rows=spec.FULL_SPAD_ROWS if full else spec.SIM_SPAD_ROWS)
    queue = case.queue(0, dr_size_log=2, cr_size_log=2)

    if variant.startswith("ext_"):
        # 24 sources to 36 targets take 84 slots of 2^12, past the 64 of the
        # simulation scratchpad, so that case runs on the full one
        sources, targets = (int(part) for part in variant.split("_")[1:3])
        moduli(case, 12, sources + targets)
        ext_job(case, queue, sources, targets)
        case.timeout = 600_000

    elif variant == "store_beside_ext":
        # another queue's LOAD and STORE beside a long conversion, sixteen
        # sources to twenty-four targets, at the stated budget
        moduli(case, 12, EXT_SOURCES + EXT_TARGETS + 4)
        ext_job(case, queue, EXT_SOURCES, EXT_TARGETS, wdog_budget=COMPUTE_BUDGET)
        other = case.queue(1, dr_size_log=2, cr_size_log=2)
        first = EXT_SOURCES + EXT_TARGETS
        small_mods = list(range(first, first + 4))
        small_src = case.limbs(12, small_mods)
        small_dst = case.out_limbs(12, small_mods)
        small = other.job(log_n=12, region_slots=4, window=Case.window_of(small_dst),
                          wdog_budget=BESIDE_BUDGET)
        load = small.load(small_src, slot=0)
        small.store(small_dst, slot=0, producer=load)
        case.program = ext_beside_program(1)
        case.timeout = 600_000
        case.notes.append("LOAD and STORE job budget %d cycles" % BESIDE_BUDGET)

    elif variant == "rescale_qm1_4k":
        moduli(case, 12, 12, last=LARGEST_Q_2_17)
        rescale_job(case, queue, 12, 12, fill="qm1")

    elif variant == "rescale_qm1_64k":
        moduli(case, 16, 2, last=LARGEST_Q_2_17)
        rescale_job(case, queue, 2, 16, fill="qm1")
        case.timeout = 400_000

    elif variant == "rescale_random_4k":
        # the largest prime kept, a smaller one dropped
        moduli(case, 12, 5)
        if LARGEST_Q_2_17 not in [mod.q for mod in case.moduli.values()]:
            case.modulus(0, LARGEST_Q_2_17)
        rescale_job(case, queue, 5, 12)

    elif variant == "rescale_random_64k":
        moduli(case, 16, 2, last=LARGEST_Q_2_17)
        rescale_job(case, queue, 2, 16)
        case.timeout = 400_000

    elif variant == "lincomb":
        moduli(case, 12, 10)
        lincomb_job(case, queue, 6, 4)

    elif variant == "const_slverr":
        moduli(case, 12, 6)
        _, _, _, addr = ext_job(case, queue, 3, 3)
        case.read_error(addr + 2 * spec.BEAT_BYTES, spec.RESP_SLVERR, 1)

    elif variant == "const_ded_retry":
        moduli(case, 12, 8)
        dst = case.out_limbs(12, [0, 1, 2, 3, 4, 5])
        ntt_job(queue, case.limbs(12, [0, 1, 2, 3, 4, 5]), dst)
        case.write_error(dst.addr, spec.RESP_SLVERR, 1)
        other = case.queue(1, dr_size_log=2, cr_size_log=2)
        job, _, _, _ = ext_job(case, other, 4, 4)
        # C[3][2], copied out when result limb 3 is set up
        word = 4 + 3 * 4 + 2
        bcu.const_flip(job, 1, word)
        case.program = const_ded_program(dst.addr, word)

    elif variant == "const_single":
        # C[3][1], corrected and counted once when result limb 3 is set up
        moduli(case, 12, 8)
        job, _, _, _ = ext_job(case, queue, 4, 4)
        word = 4 + 3 * 4 + 1
        bcu.const_flip(job, 1, word, bits=1)
        case.program = const_single_program(word)

    elif variant == "lane_residue":
        moduli(case, 12, 8)
        job, src, _, _ = ext_job(case, queue, 4, 4)
        # the limb that the force hits depends on timing
        job.forced_abort = Abort(spec.CAUSE_RESIDUE, 1, None, unit=spec.UNIT_BCU)
        job.forced_attempts = 1
        case.program = lane_program(src, 40, scaling_cycles(4) + SETUP_MARGIN)

    elif variant in ("abort_both_aut", "abort_both_bcu"):
        # one job keeps both units busy: a long BCU_EXT beside a chain of
        # automorphisms, each step waiting on the whole LOAD
        case.retry_limit = 0
        case.write_retry_limit = True
        moduli(case, 12, 24)
        sources = 12
        src = case.limbs(12, list(range(sources)))
        dst = case.out_limbs(12, list(range(sources, 2 * sources)))
        permuted = case.out_limbs(12, list(range(sources)))
        primes = [case.moduli[index].q for index in range(2 * sources)]
        addr = bcu.place_block(case, bcu.ext_constants(primes[:sources], primes[sources:]),
                               sources, 12)
        job = queue.job(log_n=12, region_slots=60, window=Case.window_of(dst, permuted))
        load = job.load(src, slot=0)
        ext = bcu.add(job, spec.OP_BCU_EXT, sources, sources, 0, 12, addr, slot_tmp=24,
                      src_count=sources, src_mod=0, producer=load, sync_whole=True)
        previous = load
        slots = (0, 36, 48)
        for number in range(7):
            slot_in = slots[0] if number == 0 else slots[1 + (number + 1) % 2]
            slot_out = slots[1 + number % 2]
            previous = aut.add(job, sources, 0, slot_in, slot_out, 2 * 4096 - 1,
                               producer=previous, sync_whole=number == 0)
        job.store(permuted, slot=slot_out, producer=previous)
        job.store(dst, slot=12, producer=ext)
        forced = PROBE_AUT if variant == "abort_both_aut" else PROBE_BCU
        unit = spec.UNIT_AUT if forced == PROBE_AUT else spec.UNIT_BCU
        # the step and limb that the force hits depend on timing
        job.forced_abort = Abort(spec.CAUSE_RESIDUE, None, None, unit=unit)
        case.program = both_busy_program(src, [(dst.addr, dst.end), (permuted.addr, permuted.end)],
                                         forced)
        case.timeout = 400_000

    elif variant == "const_both":
        const_both(case, queue)

    elif variant.startswith("rule"):
        validation(case, variant)

    else:
        raise ValueError("unknown variant %s" % variant)
    return case
