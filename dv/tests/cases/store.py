# =============================================================================
# store.py : ready STORE steps of every queue, stalled W and withheld B
# =============================================================================

from vzmodel import Case
from vzmodel import emit
from vzmodel import spec
from vzmodel.arith import ntt_primes
from vzmodel.engine import Abort, Model

# the specification's smallest budget beside forms that fill both sides
LONGEST_LATENCY      = 200
BUDGET_MARGIN        = 256
STORE_WORDS_OPEN     = 2048
TRAILER_WORDS        = 16
LOAD_WORDS_IN_FLIGHT = 65536

STATUS_QUARANTINED = 0x3F << 16
Q_STATUS_JOBS      = 0x1F << 16
Q_STATUS_STOPPED   = 0x1

# sixteen ready STOREs: three limbs of 2^16 per queue, the whole of the full
# scratchpad but for 16 slots
READY_LOG_N = 16
READY_LIMBS = 3

# W never moves: three limbs of 2^12 per queue, 48 of the 64 slots of the
# reduced scratchpad, and a hold past every retry and the drain timeout
STALL_LOG_N         = 12
STALL_LIMBS         = 3
STALL_DRAIN_TIMEOUT = 16384
STALL_W_HOLD        = 40000
STALL_HELD_JOBS     = 4

# withheld B: queue 0 faults while queues 1 to 3 run a job each, and run
# another each once it has retired. Each of those jobs stores its limbs three
# times, so their W beats outlast the budget of the faulting job.
WITHHELD_LOG_N  = 12
WITHHELD_LIMBS  = 3
WITHHELD_QUEUES = (1, 2, 3)
WITHHELD_COPIES = 3
# a B that never returns within any case
FOREVER = 0xFFFF_FFFF


def stated_budget(log_n, load_limbs):
    n = 1 << log_n
    load_words = min(load_limbs * (n + TRAILER_WORDS), LOAD_WORDS_IN_FLIGHT)
    return max(n + STORE_WORDS_OPEN, load_words) // 16 + LONGEST_LATENCY + BUDGET_MARGIN


def moduli(case, log_n, count):
    for index, q in enumerate(ntt_primes(log_n, count)):
        case.modulus(index, q)
    return list(range(count))


def ready_job(queue, src, dst, sync_whole=True):
    """LOAD of every limb of src, then a STORE of them. Waiting for the LOAD
    whole, every limb of the STORE is ready once it is dispatched."""
    job = queue.job(log_n=src.log_n, region_slots=src.count, window=Case.window_of(dst))
    load = job.load(src, slot=0)
    job.store(dst, slot=0, producer=load, sync_whole=sync_whole)
    return job


def copies_job(case, queue, src):
    """LOAD of every limb of src and STOREs of them into several areas, each
    waiting for the LOAD limb by limb."""
    outs = [case.out_limbs(src.log_n, src.mods) for _ in range(WITHHELD_COPIES)]
    job = queue.job(log_n=src.log_n, region_slots=src.count, window=Case.window_of(*outs))
    load = job.load(src, slot=0)
    for dst in outs:
        job.store(dst, slot=0, producer=load)
    return job


# -----------------------------------------------------------------------------
# Outcomes that timing chooses between
# -----------------------------------------------------------------------------

def other_outcome(case, jobs, abort):
    """The model's outcome with the given jobs aborted by `abort` instead."""
    saved = [(job, job.forced_abort, job.forced_attempts) for job in jobs]
    for job in jobs:
        job.forced_abort = abort
        job.forced_attempts = None
    try:
        return Model(case).run()
    finally:
        for job, forced, attempts in saved:
            job.forced_abort = forced
            job.forced_attempts = attempts


def accept_both(script, out, other, positions):
    """Accept the other outcome's record at each (queue, ring index), and its
    fault record in place of the one of the same queue and ring index."""

    def key(words):
        return words[0] & 0xF, words[1] & 0xFFFF

    others = {key(words): (words, mask) for words, mask in other.faults}
    for qid, index in positions:
        words, mask = other.completions[qid][index]
        script.add("cplor", qid, index, emit.beat_hex(words), emit.beat_hex(mask))
    for number, (words, _) in enumerate(out.faults):
        if key(words) in others:
            alt_words, alt_mask = others[key(words)]
            script.add("faultor", number, emit.beat_hex(alt_words), emit.beat_hex(alt_mask))


# -----------------------------------------------------------------------------
# End of a case
# -----------------------------------------------------------------------------

def finish(script, case, out, quarantined=None, counts=None):
    """emit.finish, with one queue's entry still quarantined at the end, and
    RETRIES and JOB_ERR checked as lower bounds where timing sets them."""
    script.add("cpl")
    script.add("idle", 200)
    script.add("faults")
    script.add("faults_done")
    for queue in case.queues.values():
        qid = queue.qid
        retired = out.retired.get(qid, 0)
        script.rd(spec.queue_reg(qid, spec.Q_DR_HEAD), retired, 0xFFFF)
        script.rd(spec.queue_reg(qid, spec.Q_CR_TAIL), retired, 0xFFFF)
        script.rd(spec.queue_reg(qid, spec.Q_DR_TAIL), queue.tail, 0xFFFF)
        jobs = 1 if qid == quarantined else 0
        script.add("pollt", spec.queue_reg(qid, spec.Q_STATUS), jobs << 16,
                   Q_STATUS_JOBS | Q_STATUS_STOPPED, case.idle_wait)
    script.rd(spec.REG_QUEUE_FAILED, out.queue_failed, 0xFFFF)
    if counts is None:
        script.rd(spec.REG_RETRIES, out.retries)
        script.rd(spec.REG_JOB_ERR, out.job_err)
    else:
        script.add("rdge", spec.REG_RETRIES, counts[0], spec.WORD_MASK)
        script.add("rdge", spec.REG_JOB_ERR, counts[1], spec.WORD_MASK)
    script.rd(spec.REG_ECC_CORR, out.ecc_corr)
    script.rd(spec.REG_ECC_UNCORR, out.ecc_uncorr)
    script.rd(spec.REG_FAULT_COUNT, out.faults_dropped << 16, 0xFFFF003F)
    if quarantined is None:
        status = spec.STATUS_CLEAR_DONE | spec.STATUS_IDLE
    else:
        status = spec.STATUS_CLEAR_DONE | 1 << 8 | 1 << 16
    script.add("pollt", spec.REG_STATUS, status, 0x3F3F03, case.idle_wait)
    script.rd(spec.REG_IRQ_STATUS, out.irq_status, 0x3FFFF)


# -----------------------------------------------------------------------------
# Host programs
# -----------------------------------------------------------------------------

def staggered_program(sources):
    """Each queue is rung once the LOAD of the queue before has read its last
    trailer, so the LOADs run one at a time while the STOREs pile up behind
    the slower write ports."""

    def program(script, case, out):
        emit.setup(script, case)
        for qid, src in sources:
            script.add("doorbell", qid, 1, qid)
            script.add("wait_r", src.limb_addr(src.count - 1) + 4 * src.n)
        emit.finish(script, case, out)

    return program


def stalled_program(later_queue, other, counts):
    """WREADY is held low before any queue is rung. Once every first job has
    retired and no entry is quarantined, the later job runs with W moving."""

    def program(script, case, out):
        positions = [(qid, 0) for qid in sorted(case.queues)]
        accept_both(script, out, other, positions)
        emit.setup(script, case)
        script.add("whold", STALL_W_HOLD)
        for qid in sorted(case.queues):
            script.add("doorbell", qid, 1, qid)
        for qid in sorted(case.queues):
            script.poll(spec.queue_reg(qid, spec.Q_CR_TAIL), 1, 0xFFFF)
        script.poll(spec.REG_STATUS, 0, STATUS_QUARANTINED)
        script.add("doorbell", later_queue, 2, 16)
        finish(script, case, out, counts=counts)

    return program


def withheld_program(held):
    """Queue 0 is rung first. Once its B is withheld the other queues run a
    job each, and another once queue 0 has retired both of its jobs, while
    the faulted entry stays quarantined."""

    def program(script, case, out):
        emit.setup(script, case)
        script.add("doorbell", 0, 2, 0)
        script.add("wait_held", held)
        for qid in WITHHELD_QUEUES:
            script.add("doorbell", qid, 1, qid)
        script.poll(spec.queue_reg(0, spec.Q_CR_TAIL), 2, 0xFFFF)
        script.rd(spec.REG_STATUS, 1 << 16, STATUS_QUARANTINED | spec.STATUS_IDLE)
        script.rd(spec.queue_reg(0, spec.Q_STATUS), 1 << 16, Q_STATUS_JOBS | Q_STATUS_STOPPED)
        script.add("bheld", held)
        for qid in WITHHELD_QUEUES:
            script.add("doorbell", qid, 2, qid)
        finish(script, case, out, quarantined=0)
        script.add("bheld", held)

    return program


# -----------------------------------------------------------------------------
# Cases
# -----------------------------------------------------------------------------

def build(variant, seed):
    if variant == "sixteen_ready_2e16":
        # 48 limbs of 2^16 need the full scratchpad
        case = Case("store:%s" % variant, seed, spad_rows=spec.FULL_SPAD_ROWS)
    else:
        case = Case("store:%s" % variant, seed)

    if variant == "sixteen_ready_2e16":
        # Sixteen queues each hold a job whose STORE of three limbs at 2^16
        # is ready at once, every job at the default budget. W is slower
        # than R, so a STORE waits for up to one limb of each of the others,
        # about eight limbs, far past the budget. Those cycles are another
        # job's data moving and must not count.
        mods = moduli(case, READY_LOG_N, READY_LIMBS + 3)
        budget = stated_budget(READY_LOG_N, READY_LIMBS)
        case.registers.append((spec.REG_WDOG_DEFAULT, budget))
        case.backpressure = (20, 0, 20, 60, 20)
        sources = []
        for qid in range(spec.NUM_QUEUES):
            first = qid % 4
            limb_mods = mods[first:first + READY_LIMBS]
            src = case.limbs(READY_LOG_N, limb_mods)
            dst = case.out_limbs(READY_LOG_N, limb_mods)
            ready_job(case.queue(qid, dr_size_log=1, cr_size_log=1), src, dst)
            sources.append((qid, src))
        case.program = staggered_program(sources)
        case.timeout = 1_500_000
        case.idle_wait = 20000
        case.notes.append("default budget %d cycles" % budget)

    elif variant == "w_stalled_wdog":
        # WREADY low on every port for longer than every attempt and the
        # drain timeout. A job whose STORE never had a burst out times out
        # in each of its three attempts and retires FAULT with WATCHDOG. The
        # job whose bursts hold the write queues, one or more depending on
        # timing, is aborted by its watchdog and cannot drain, so it retires
        # FAULT with DRAIN_TIMEOUT after its first attempt and stays
        # quarantined until W moves. A later job then completes.
        mods = moduli(case, STALL_LOG_N, STALL_LIMBS + 3)
        budget = stated_budget(STALL_LOG_N, STALL_LIMBS)
        case.registers.append((spec.REG_WDOG_DEFAULT, budget))
        case.registers.append((spec.REG_DRAIN_TIMEOUT, STALL_DRAIN_TIMEOUT))
        first_jobs = []
        for qid in range(spec.NUM_QUEUES):
            first = qid % 4
            limb_mods = mods[first:first + STALL_LIMBS]
            queue = case.queue(qid, dr_size_log=1, cr_size_log=1)
            job = ready_job(queue, case.limbs(STALL_LOG_N, limb_mods),
                            case.out_limbs(STALL_LOG_N, limb_mods))
            job.forced_abort = Abort(spec.CAUSE_WATCHDOG)
            job.check_detail = True
            first_jobs.append(job)
        ready_job(case.queues[0], case.limbs(STALL_LOG_N, mods[:STALL_LIMBS]),
                  case.out_limbs(STALL_LOG_N, mods[:STALL_LIMBS]))
        case.open_records = {(qid, 0) for qid in range(spec.NUM_QUEUES)}
        other = other_outcome(case, first_jobs,
                              Abort(spec.CAUSE_DRAIN_TIMEOUT, final=True,
                                    reason=spec.CAUSE_WATCHDOG))
        # Each job that never had a burst out retries twice. One limb's bursts
        # fill the write queues of every port, so a single job drains out in
        # the runs seen, and the lower bounds allow for up to four.
        jobs = len(first_jobs) - STALL_HELD_JOBS
        counts = (2 * jobs, 3 * jobs + STALL_HELD_JOBS)
        case.program = stalled_program(0, other, counts)
        case.timeout = 400_000
        case.idle_wait = 20000
        case.notes.append("default budget %d cycles, W held %d cycles, drain timeout %d"
                          % (budget, STALL_W_HOLD, STALL_DRAIN_TIMEOUT))

    elif variant == "b_withheld":
        # The B of the last burst of queue 0's first job never returns. Its
        # watchdog runs on while the job waits for that B beside the other
        # queues' traffic, so the job is aborted, and once DRAIN_TIMEOUT has
        # passed it retires FAULT with DRAIN_TIMEOUT after WATCHDOG. Its entry
        # stays quarantined to the end, and the next job of its queue and two
        # jobs in each of three other queues complete.
        mods = moduli(case, WITHHELD_LOG_N, WITHHELD_LIMBS + 3)
        budget = stated_budget(WITHHELD_LOG_N, WITHHELD_LIMBS)
        case.registers.append((spec.REG_WDOG_DEFAULT, budget))
        queue = case.queue(0, dr_size_log=2, cr_size_log=2)
        dst = case.out_limbs(WITHHELD_LOG_N, mods[:WITHHELD_LIMBS])
        job = ready_job(queue, case.limbs(WITHHELD_LOG_N, mods[:WITHHELD_LIMBS]), dst,
                        sync_whole=False)
        held = dst.limb_addr(dst.count - 1) + 4 * dst.n
        case.hold_b(held, FOREVER)
        job.forced_abort = Abort(spec.CAUSE_DRAIN_TIMEOUT, final=True,
                                 reason=spec.CAUSE_WATCHDOG)
        job.check_detail = True
        ready_job(queue, case.limbs(WITHHELD_LOG_N, mods[1:1 + WITHHELD_LIMBS]),
                  case.out_limbs(WITHHELD_LOG_N, mods[1:1 + WITHHELD_LIMBS]), sync_whole=False)
        for qid in WITHHELD_QUEUES:
            other = case.queue(qid, dr_size_log=2, cr_size_log=2)
            for number in range(2):
                first = (qid + number) % 4
                copies_job(case, other, case.limbs(WITHHELD_LOG_N,
                                                   mods[first:first + WITHHELD_LIMBS]))
        case.program = withheld_program(held)
        case.timeout = 400_000
        case.idle_wait = 20000
        case.notes.append("default budget %d cycles" % budget)

    else:
        raise ValueError("unknown variant %s" % variant)
    return case
