# =============================================================================
# storeq.py : STORE steps of several jobs held side by side
# =============================================================================

from vzmodel import Case
from vzmodel import aut
from vzmodel import emit
from vzmodel import spec
from vzmodel.arith import ntt_primes
from vzmodel.engine import Abort

LOG_N = 12
N = 1 << LOG_N
TRAILER_WORDS = 16
NO_WATCH = 0xFF

# longest latencies of the memory stand-in (AR to R, last W to B) and the
# backpressure it applies on every channel
READ_LATENCY = 200
WRITE_LATENCY = 60
STALL_PERCENT = 20
PORTS = 4

# butterflies per cycle of the NTT unit
BUTTERFLIES = 64

# held R data and B responses, far longer than any of the jobs beside them
PRODUCER_HOLD = 30000
WRITE_HOLD = 12000
RESET_HOLD = 20000


# -----------------------------------------------------------------------------
# Jobs
# -----------------------------------------------------------------------------

def moduli(case, count, log_n=LOG_N):
    for index, q in enumerate(ntt_primes(log_n, count)):
        case.modulus(index, q)
    return list(range(count))


def transfer_job(queue, src, dst, **kwargs):
    """LOAD of every limb of src and a STORE chained on it limb by limb."""
    job = queue.job(log_n=src.log_n, region_slots=src.count, window=Case.window_of(dst), **kwargs)
    load = job.load(src, slot=0)
    job.store(dst, slot=0, producer=load)
    return job


def chain_job(queue, src, dst, transforms, store_whole=False):
    """LOAD, a chain of in-place transforms (forward, inverse, forward, ...)
    each waiting limb by limb on the one before, and a STORE of the last."""
    count = src.count
    job = queue.job(log_n=LOG_N, region_slots=2 * count, window=Case.window_of(dst))
    step = job.load(src, slot=0)
    for number in range(transforms):
        step = job.ntt(count, src.mods[0], 0, 0, count, inverse=bool(number % 2), producer=step)
    job.store(dst, slot=0, producer=step, sync_whole=store_whole)
    return job


def transform_cycles(limbs):
    """Cycles of the NTT unit for limbs transforms of N words."""
    return limbs * (N // 2) * LOG_N // BUTTERFLIES


def transfer_bound(limbs, other_steps=1):
    """Completion time of a LOAD and STORE job of limbs limbs.

    Each stage is taken in series: the descriptor fetch, the LOAD with its
    read latency, the STORE with the B of its last burst and the completion
    record with its B. Beats move on four ports, each free (100 - STALL_PERCENT)
    percent of cycles, and beside the NTT both transfer clients move 64 words
    per cycle, which is the rate of the four ports. Ready STORE steps are
    served in rotation one limb at a time, so each STORE limb of the job may
    first wait for one limb of each of other_steps other ready steps. The sum
    is doubled for validation, admission, dispatch and retirement, which the
    specification does not time."""
    limb_beats = (N + TRAILER_WORDS) // spec.BEAT_WORDS
    beats = limbs * limb_beats
    rate = PORTS * (100 - STALL_PERCENT) / 100
    fetch = READ_LATENCY + spec.BURST_BYTES // spec.BEAT_BYTES * 100 // (100 - STALL_PERCENT)
    load = READ_LATENCY + beats / rate
    rotation = limbs * other_steps * limb_beats / rate
    store = rotation + beats / rate + WRITE_LATENCY
    record = 1 + WRITE_LATENCY
    return int(2 * (fetch + load + store + record))


# -----------------------------------------------------------------------------
# Host programs
# -----------------------------------------------------------------------------

def behind_chain_program(chain_dst, other_queue, bound):
    """The other queue is rung once the chained STORE has sent its first limb,
    and completes while that STORE still waits on the transforms."""

    def program(script, case, out):
        emit.setup(script, case)
        script.add("doorbell", 0, 1, 0)
        script.add("wait_aw", chain_dst.limb_addr(0))
        script.add("doorbell", other_queue, 1, 1)
        script.add("span", 1, other_queue, 0, case.queues[other_queue].dr_base)
        script.add("span_max", 1, bound)
        script.add("aw_absent", chain_dst.limb_addr(chain_dst.count - 1))
        emit.finish(script, case, out)

    return program


def five_queues_program(ready_src, ready_queue, waiting):
    """The ready job has loaded its limbs before the four other jobs start, so
    its STORE needs no LOAD context. Each of the four STOREs has sent its first
    limb and waits for a LOAD limb whose data the memory holds back; the ready
    STORE then completes ahead of all four, with their held data still out."""

    def program(script, case, out):
        emit.setup(script, case)
        script.add("doorbell", ready_queue, 1, 0)
        script.add("wait_r", ready_src.limb_addr(ready_src.count - 1) + 4 * N)
        for qid, _, _ in waiting:
            script.add("doorbell", qid, 1, 1)
        for _, src, dst in waiting:
            script.add("wait_aw", dst.limb_addr(0))
        for _, src, dst in waiting:
            script.add("r_held", src.limb_addr(src.count - 1))
        for qid, _, _ in waiting:
            script.add("cpl_first", ready_queue, 0, qid, 0)
        for _, src, dst in waiting:
            script.add("r_held", src.limb_addr(src.count - 1))
            script.add("aw_absent", dst.limb_addr(dst.count - 1))
        emit.finish(script, case, out)

    return program


def same_limb_program(src, dst, held):
    """The deferred writes of the first attempt are still out when its
    trailer fails; each held burst is written by both attempts' first STORE
    and by the retry's second STORE."""

    def program(script, case, out):
        emit.setup(script, case)
        script.add("watch", 0, src.addr, src.end, dst.addr, dst.end)
        emit.doorbells(script, case)
        for addr in held:
            script.add("wait_held", addr)
        script.add("wait_err", 0)
        for addr in held:
            script.add("bheld", addr)
        script.add("cpl")
        for addr in held:
            script.add("aw_times", addr, 3)
        emit.finish(script, case, out)

    return program


def abort_many_program(src, window, first_stores, busy):
    """The transform is forced once two STORE steps of the job have sent
    their first limb, and neither has sent its last."""

    def program(script, case, out):
        emit.setup(script, case)
        script.add("watch", 0, src.addr, src.end, window[0], window[0] + window[1] * 1024)
        emit.doorbells(script, case)
        for dst in first_stores:
            script.add("wait_aw", dst.limb_addr(0))
        script.add("wait_bfly")
        script.add("force_bfly", 40, 0)
        for dst in busy:
            script.add("aw_absent", dst.limb_addr(dst.count - 1))
        script.add("cpl")
        script.add("abort_check", 0)
        emit.finish(script, case, out)

    return program


def reset_program(first_queues, held):
    """Reset while the held writes of three STORE steps (two of one job) are
    out, check the registers after the first access, then run every job,
    including one that was never rung, to completion."""

    def program(script, case, out):
        emit.setup(script, case)
        for qid in first_queues:
            script.add("doorbell", qid, case.queues[qid].tail, 0)
        for addr in held:
            script.add("wait_held", addr)
        for addr in held:
            script.add("bheld", addr)
        script.add("reset", 5)
        # QUARANTINED reads zero too, as reset empties the job table
        emit.after_reset(script, case, 0x3F3F00)

        emit.setup(script, case)
        emit.doorbells(script, case)
        emit.finish(script, case, out)

    return program


# -----------------------------------------------------------------------------
# Cases
# -----------------------------------------------------------------------------

def build(variant, seed):
    case = Case("storeq:%s" % variant, seed)

    if variant == "behind_ntt":
        # a limb-synced STORE behind three in-place transforms of twelve limbs;
        # another queue's LOAD and STORE job must not wait for that STORE,
        # whose last eleven limbs still need at least 11 * 384 transform cycles
        mods = moduli(case, 12)
        chain_src = case.limbs(LOG_N, mods)
        chain_dst = case.out_limbs(LOG_N, mods)
        chain_job(case.queue(0, dr_size_log=2, cr_size_log=2), chain_src, chain_dst, 3)
        other = case.queue(1, dr_size_log=2, cr_size_log=2)
        transfer_job(other, case.limbs(LOG_N, mods[:2]), case.out_limbs(LOG_N, mods[:2]))
        bound = transfer_bound(2)
        if bound >= transform_cycles(chain_src.count - 1):
            raise ValueError("bound %d does not tell a queued STORE apart" % bound)
        case.notes.append("LOAD and STORE job bound %d cycles" % bound)
        case.program = behind_chain_program(chain_dst, 1, bound)
        case.timeout = 300_000

    elif variant == "five_queues":
        # DR-21: four STOREs wait on LOAD limbs that memory holds back, and a
        # fifth queue's STORE, ready once its transforms finish, goes first
        mods = moduli(case, 8)
        ready_queue = 4
        ready_src = case.limbs(LOG_N, mods)
        chain_job(case.queue(ready_queue, dr_size_log=2, cr_size_log=2), ready_src,
                  case.out_limbs(LOG_N, mods), 3, store_whole=True)
        waiting = []
        for qid in range(4):
            src = case.limbs(LOG_N, mods[qid:qid + 4])
            dst = case.out_limbs(LOG_N, mods[qid:qid + 4])
            transfer_job(case.queue(qid, dr_size_log=2, cr_size_log=2), src, dst)
            case.hold_r(src.limb_addr(src.count - 1), PRODUCER_HOLD)
            waiting.append((qid, src, dst))
        case.program = five_queues_program(ready_src, ready_queue, waiting)
        case.timeout = 300_000

    elif variant == "retry_same_limb":
        # DR-20: the first attempt's writes of limb 5 land late (B held, data
        # written with the B), its trailer fails, and in the retry a second
        # STORE rewrites every limb with the loaded input after the first
        # STORE's transform results
        mods = moduli(case, 6)
        src = case.limbs(LOG_N, mods)
        dst = case.out_limbs(LOG_N, mods)
        queue = case.queue(0, dr_size_log=2, cr_size_log=2)
        job = queue.job(log_n=LOG_N, region_slots=18, window=Case.window_of(dst))
        load = job.load(src, slot=0)
        transform = job.ntt(6, 0, 0, 6, 12, producer=load)
        first = job.store(dst, slot=6, producer=transform)
        job.store(dst, slot=0, producer=first)
        held = [dst.limb_addr(5), dst.limb_addr(5) + 3 * spec.BURST_BYTES]
        for addr in held:
            case.defer_b(addr, WRITE_HOLD)
        case.write_error(dst.limb_addr(5) + 4 * N, spec.RESP_SLVERR, 1)
        case.program = same_limb_program(src, dst, held)
        case.timeout = 300_000

    elif variant == "abort_many":
        # a job with two transforms, an automorphism and three STOREs is
        # aborted while two of its STOREs run; the other queues complete
        case.retry_limit = 0
        case.write_retry_limit = True
        mods = moduli(case, 8)
        src = case.limbs(LOG_N, mods[:6])
        outs = [case.out_limbs(LOG_N, mods[:6]) for _ in range(3)]
        queue = case.queue(0, dr_size_log=2, cr_size_log=2)
        window = Case.window_of(*outs)
        victim = queue.job(log_n=LOG_N, region_slots=36, window=window)
        load = victim.load(src, slot=0)
        forward = victim.ntt(6, 0, 0, 6, 12, producer=load)
        victim.store(outs[0], slot=6, producer=forward)
        permuted = aut.add(victim, 6, 0, 6, 18, 2 * N - 1, producer=forward)
        victim.store(outs[1], slot=18, producer=permuted)
        inverse = victim.ntt(6, 0, 6, 24, 30, inverse=True, producer=forward)
        victim.store(outs[2], slot=24, producer=inverse)
        victim.forced_abort = Abort(spec.CAUSE_RESIDUE, None, None, unit=spec.UNIT_NTT)

        # the others: two STOREs of one LOAD, an automorphism, a plain copy
        other = case.queue(1, dr_size_log=2, cr_size_log=2)
        other_src = case.limbs(LOG_N, mods[2:6])
        copies = [case.out_limbs(LOG_N, mods[2:6]) for _ in range(2)]
        job = other.job(log_n=LOG_N, region_slots=4, window=Case.window_of(*copies))
        load = job.load(other_src, slot=0)
        job.store(copies[0], slot=0, producer=load)
        job.store(copies[1], slot=0, producer=load, sync_whole=True)
        other = case.queue(2, dr_size_log=2, cr_size_log=2)
        aut_src = case.limbs(LOG_N, mods[6:8])
        aut_dst = case.out_limbs(LOG_N, mods[6:8])
        job = other.job(log_n=LOG_N, region_slots=4, window=Case.window_of(aut_dst))
        load = job.load(aut_src, slot=0)
        permuted = aut.add(job, 2, 6, 0, 2, 5, producer=load)
        job.store(aut_dst, slot=2, producer=permuted)
        transfer_job(case.queue(3, dr_size_log=2, cr_size_log=2), case.limbs(LOG_N, mods[:3]),
                     case.out_limbs(LOG_N, mods[:3]))
        case.program = abort_many_program(src, window, outs[:2], outs[:2])
        case.timeout = 300_000

    elif variant == "reset_two_stores":
        # writes of two STOREs of one job and of another job's STORE are out
        # at the reset; afterwards both jobs run again and a third completes
        mods = moduli(case, 6)
        src = case.limbs(LOG_N, mods[:4])
        outs = [case.out_limbs(LOG_N, mods[:4]) for _ in range(2)]
        queue = case.queue(0, dr_size_log=2, cr_size_log=2)
        job = queue.job(log_n=LOG_N, region_slots=4, window=Case.window_of(*outs))
        load = job.load(src, slot=0)
        job.store(outs[0], slot=0, producer=load)
        job.store(outs[1], slot=0, producer=load)
        other_dst = case.out_limbs(LOG_N, mods[2:5])
        transfer_job(case.queue(5, dr_size_log=2, cr_size_log=2), case.limbs(LOG_N, mods[2:5]),
                     other_dst)
        transfer_job(case.queue(9, dr_size_log=2, cr_size_log=2), case.limbs(LOG_N, mods[3:6]),
                     case.out_limbs(LOG_N, mods[3:6]))
        held = [outs[0].limb_addr(1), outs[1].limb_addr(1), other_dst.limb_addr(0)]
        for addr in held:
            case.hold_b(addr, RESET_HOLD)
        case.program = reset_program([0, 5], held)
        case.timeout = 300_000

    else:
        raise ValueError("unknown variant %s" % variant)
    return case
