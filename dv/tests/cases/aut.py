# =============================================================================
# aut.py : automorphism steps, their checks and validation
# =============================================================================

from vzmodel import Case
from vzmodel import aut
from vzmodel import emit
from vzmodel import spec
from vzmodel.arith import ntt_primes
from vzmodel.engine import Abort

LARGEST_Q_2_17 = 0xFFF00001

# the specification's smallest budget beside forms that fill both sides: the
# words in flight ahead of a limb's last beat at one cycle in eight, the
# longest memory latency and 256 cycles
LONGEST_LATENCY = 200
BUDGET_MARGIN = 256
STORE_WORDS_OPEN = 2048
TRAILER_WORDS = 16
LOAD_WORDS_IN_FLIGHT = 65536

# unit numbers of the testbench's compute-unit probes
PROBE_AUT = 0
NO_WATCH = 0xFF
# the automorphism steps still read rows when the other job completes
ACTIVE_WITHIN = 64
# a budget no step of the long automorphism job comes near
COMPUTE_BUDGET = 1 << 20
# transfer jobs beside the automorphism job, one queue each
BESIDE_QUEUES = (1, 2, 3, 4)


def minimum_budget(log_n, load_limbs):
    n = 1 << log_n
    store_words = n + STORE_WORDS_OPEN
    load_words = min(load_limbs * (n + TRAILER_WORDS), LOAD_WORDS_IN_FLIGHT)
    return max(store_words, load_words) // 16 + LONGEST_LATENCY + BUDGET_MARGIN


def chain_job(queue, src, dst, k, limb_sync=True, **kwargs):
    """LOAD, one automorphism and STORE of every limb of src."""
    count = src.count
    job = queue.job(log_n=src.log_n, region_slots=2 * count, window=Case.window_of(dst), **kwargs)
    load = job.load(src, slot=0)
    step = aut.add(job, count, src.mods[0], 0, count, k, producer=load,
                   sync_whole=not limb_sync)
    job.store(dst, slot=count, producer=step)
    return job


def odd_k(case, log_n):
    return int(case.rng.integers(1, 1 << log_n)) * 2 + 1


def moduli(case, log_n, count, first=0, largest=False):
    primes = ntt_primes(log_n, count, skip=0 if largest else 1)
    for index, q in enumerate(primes):
        case.modulus(first + index, q, choice=2 * index + 1)
    return list(range(first, first + count))


# -----------------------------------------------------------------------------
# Host programs
# -----------------------------------------------------------------------------

def fault_program(src, cycles):
    """The permutation network is forced once the job's last limb is loaded,
    while the step still permutes rows."""

    def program(script, case, out):
        emit.setup(script, case)
        emit.doorbells(script, case)
        script.add("wait_r", src.limb_addr(src.count - 1) + 4 * src.n)
        script.add("unit_wait", PROBE_AUT)
        script.add("unit_force", PROBE_AUT, cycles, NO_WATCH)
        emit.finish(script, case, out)

    return program


def beside_program(long_src, store_queue):
    """The STORE job starts once the automorphism steps are running."""

    def program(script, case, out):
        emit.setup(script, case)
        script.add("doorbell", 0, 1, 0)
        script.add("wait_r", long_src.limb_addr(long_src.count - 1) + 4 * long_src.n)
        script.add("unit_wait", PROBE_AUT)
        script.add("doorbell", store_queue, 1, 1)
        script.add("span", 1, store_queue, 0, case.queues[store_queue].dr_base)
        script.add("unit_active", PROBE_AUT, ACTIVE_WITHIN)
        emit.finish(script, case, out)

    return program


def many_beside_program(long_src):
    """Every transfer queue is rung at once when the automorphism steps run,
    and the time to each completion is printed."""

    def program(script, case, out):
        emit.setup(script, case)
        script.add("doorbell", 0, 1, 0)
        script.add("wait_r", long_src.limb_addr(long_src.count - 1) + 4 * long_src.n)
        script.add("unit_wait", PROBE_AUT)
        for qid in BESIDE_QUEUES:
            script.add("doorbell", qid, 1, qid)
        for qid in BESIDE_QUEUES:
            script.add("span", qid, qid, 0, case.queues[qid].dr_base)
        script.add("unit_active", PROBE_AUT, ACTIVE_WITHIN)
        emit.finish(script, case, out)

    return program


# -----------------------------------------------------------------------------
# Validation: the rejected job, a good one, and one that depends on both
# -----------------------------------------------------------------------------

def validation(case, rule):
    mods = moduli(case, 13, 2)
    queue = case.queue(0, dr_size_log=2, cr_size_log=2)
    srcs = [case.limbs(12, mods) for _ in range(3)]
    dsts = [case.out_limbs(12, mods) for _ in range(3)]
    bad = chain_job(queue, srcs[0], dsts[0], 2 * 4096 - 1)
    chain_job(queue, srcs[1], dsts[1], 5)
    chain_job(queue, srcs[2], dsts[2], 25, wait_prev=True)
    record = bad.steps[1]
    if rule == "rule18_even":
        record[3] = 4096
    elif rule == "rule18_2n":
        record[3] = 2 * 4096 + 1
    elif rule == "rule18_inplace":
        # output one slot into the input range
        record[2] = 0 | (1 << 8)
    elif rule == "rule18_k0":
        record[3] = 0
    elif rule == "rule15":
        record[2] = 0 | (3 << 8)
    elif rule == "rule13":
        record[3] |= 1 << 17
    elif rule == "rule15_over_18":
        # an even K and a result range past the region: rule 15 comes first
        record[3] = 2
        record[2] = 0 | (4 << 8)
    else:
        raise ValueError("unknown variant %s" % rule)


# -----------------------------------------------------------------------------
# Cases
# -----------------------------------------------------------------------------

def build(variant, seed):
    case = Case("aut:%s" % variant, seed)
    queue = case.queue(0, dr_size_log=2, cr_size_log=2)

    if variant in ("k_2n_minus_1_4k", "k_pow5_4k", "k_random_4k"):
        mods = moduli(case, 12, 6)
        src = case.limbs(12, mods)
        dst = case.out_limbs(12, mods)
        if variant == "k_2n_minus_1_4k":
            k = 2 * 4096 - 1
        elif variant == "k_pow5_4k":
            k = pow(5, int(case.rng.integers(2, 1024)), 2 * 4096)
        else:
            k = odd_k(case, 12)
        chain_job(queue, src, dst, k)
        case.notes.append("K = %d" % k)

    elif variant == "k_pow5_chain_4k":
        # 5 then 5^-1: the second step restores the input
        mods = moduli(case, 12, 3)
        src = case.limbs(12, mods)
        mid = case.out_limbs(12, mods)
        back = case.out_limbs(12, mods)
        k = 5
        k_inverse = pow(5, -1, 2 * 4096)
        job = queue.job(log_n=12, region_slots=6, window=Case.window_of(mid, back))
        load = job.load(src, slot=0)
        first = aut.add(job, 3, 0, 0, 3, k, producer=load)
        job.store(mid, slot=3, producer=first)
        second = aut.add(job, 3, 0, 3, 0, k_inverse, producer=first, sync_whole=True,
                         barrier=True)
        job.store(back, slot=0, producer=second)
        case.notes.append("second STORE area must equal the input limbs")

    elif variant in ("k_2n_minus_1_64k", "k_pow5_64k", "k_random_64k"):
        # the 1 MiB simulation scratchpad holds four limbs of 2^16
        count = 2 if variant == "k_2n_minus_1_64k" else 1
        mods = moduli(case, 16, count, largest=True)
        src = case.limbs(16, mods)
        dst = case.out_limbs(16, mods)
        if variant == "k_2n_minus_1_64k":
            k = 2 * 65536 - 1
        elif variant == "k_pow5_64k":
            k = pow(5, int(case.rng.integers(2, 16384)), 2 * 65536)
        else:
            k = odd_k(case, 16)
        chain_job(queue, src, dst, k)
        case.notes.append("K = %d" % k)
        case.timeout = 400_000

    elif variant == "single_mod_4k":
        case.modulus(59, ntt_primes(12, 1, skip=9)[0])
        src = case.limbs(12, [59])
        dst = case.out_limbs(12, [59])
        chain_job(queue, src, dst, odd_k(case, 12), limb_sync=False)

    elif variant == "fault_retry":
        # a forced network lane, caught by the residue or sum check, then a clean retry
        mods = moduli(case, 13, 8)
        src = case.limbs(13, mods)
        dst = case.out_limbs(13, mods)
        job = chain_job(queue, src, dst, odd_k(case, 13), limb_sync=False)
        # the residue check at the write sees the lane before the limb's sum; the
        # limb depends on timing
        job.forced_abort = Abort(spec.CAUSE_RESIDUE, 1, None, unit=spec.UNIT_AUT)
        job.forced_attempts = 1
        case.program = fault_program(src, 40)

    elif variant == "store_beside":
        # DR-16: another queue's LOAD and STORE beside long automorphism steps,
        # with the smallest budget that covers a limb at the yielded share
        mods = moduli(case, 12, 28)
        src = case.limbs(12, mods)
        dst = case.out_limbs(12, mods)
        job = queue.job(log_n=12, region_slots=56, window=Case.window_of(dst))
        previous = job.load(src, slot=0)
        for number in range(13):
            slot_in, slot_out = (0, 28) if number % 2 == 0 else (28, 0)
            previous = aut.add(job, 28, 0, slot_in, slot_out, 2 * 4096 - 1, producer=previous)
        job.store(dst, slot=28, producer=previous)
        other = case.queue(1, dr_size_log=2, cr_size_log=2)
        small_src = case.limbs(12, mods[:4])
        small_dst = case.out_limbs(12, mods[:4])
        small = other.job(log_n=12, region_slots=4, window=Case.window_of(small_dst),
                          wdog_budget=minimum_budget(12, 4))
        load = small.load(small_src, slot=0)
        small.store(small_dst, slot=0, producer=load, sync_whole=True)
        case.program = beside_program(src, 1)
        case.timeout = 400_000
        case.notes.append("LOAD and STORE job budget %d cycles" % minimum_budget(12, 4))

    elif variant == "four_beside":
        # DR-18: four queues' LOAD and STORE jobs beside long automorphism
        # steps, which fill both sides, every transfer job at the default
        # budget; the long job keeps to the step limit and leaves 16 slots
        mods = moduli(case, 12, 24)
        src = case.limbs(12, mods)
        dst = case.out_limbs(12, mods)
        job = queue.job(log_n=12, region_slots=48, window=Case.window_of(dst),
                        wdog_budget=COMPUTE_BUDGET)
        previous = job.load(src, slot=0)
        for number in range(spec.MAX_STEPS - 2):
            slot_in, slot_out = (0, 24) if number % 2 == 0 else (24, 0)
            previous = aut.add(job, 24, 0, slot_in, slot_out, 2 * 4096 - 1, producer=previous)
        job.store(dst, slot=24, producer=previous)
        case.registers.append((spec.REG_WDOG_DEFAULT, minimum_budget(12, 4)))
        for qid in BESIDE_QUEUES:
            other = case.queue(qid, dr_size_log=2, cr_size_log=2)
            small_src = case.limbs(12, mods[:4])
            small_dst = case.out_limbs(12, mods[:4])
            small = other.job(log_n=12, region_slots=4, window=Case.window_of(small_dst))
            load = small.load(small_src, slot=0)
            small.store(small_dst, slot=0, producer=load)
        case.program = many_beside_program(src)
        case.timeout = 600_000
        case.notes.append("default budget %d cycles" % minimum_budget(12, 4))

    elif variant.startswith("rule"):
        validation(case, variant)

    else:
        raise ValueError("unknown variant %s" % variant)
    return case
