# =============================================================================
# lifecycle.py : counterexamples of the job lifecycle models
# =============================================================================

from vzmodel import Case
from vzmodel import emit
from vzmodel import spec
from vzmodel.arith import ntt_primes
from vzmodel.engine import Abort

STATUS_QUARANTINED = 0x3F << 16
STATUS_JOBS = 0x3F << 8
NO_WATCH = 0xFF


def ntt_job(queue, src, dst, log_n=12, **kwargs):
    """LOAD, NTT and STORE of every limb of src, chained limb by limb."""
    count = src.count
    job = queue.job(log_n=log_n, region_slots=3 * count, window=Case.window_of(dst), **kwargs)
    load = job.load(src, slot=0)
    transform = job.ntt(count, src.mods[0], 0, count, 2 * count, producer=load)
    job.store(dst, slot=count, producer=transform)
    return job


def transfer_job(queue, src, dst):
    job = queue.job(log_n=src.log_n, region_slots=src.count, window=Case.window_of(dst))
    load = job.load(src, slot=0)
    job.store(dst, slot=0, producer=load)
    return job


def bursts_of(limbs):
    """Data bursts and trailers of a limb set."""
    return limbs.count * (limbs.n // spec.BURST_WORDS + 1)


# -----------------------------------------------------------------------------
# Host programs
# -----------------------------------------------------------------------------

def lc1_program(src, dst):
    """Force a residue error as soon as limb 0 moves through the NTT, when the
    chained STORE has just been dispatched, then check that every output burst
    went out once."""

    def program(script, case, out):
        emit.setup(script, case)
        emit.doorbells(script, case)
        script.add("wait_r", src.limb_addr(0) + 4 * src.n)
        script.add("wait_bfly")
        script.add("force_bfly", 40, NO_WATCH)
        script.add("cpl")
        script.add("write_once", dst.addr, dst.end, bursts_of(dst))
        emit.finish(script, case, out)

    return program


def lc3_program(held, later):
    """The first job faults on the drain timeout with a B withheld; the next job
    is rung only once that B has returned and the entry left quarantine."""

    def program(script, case, out):
        emit.setup(script, case)
        tail = spec.queue_reg(0, spec.Q_CR_TAIL)
        script.add("doorbell", 0, 1, 0)
        script.add("wait_held", held)
        script.add("force_bfly", 100, NO_WATCH)
        script.poll(tail, 1, 0xFFFF)
        script.rd(spec.REG_STATUS, 1 << 16, STATUS_QUARANTINED)
        script.add("bheld", held)
        script.poll(spec.REG_STATUS, 0, STATUS_QUARANTINED)
        script.add("doorbell", 0, later, 1)
        emit.finish(script, case, out)

    return program


def lc5_program(held):
    """Software waits until QUARANTINED reads zero, clears QUEUE_FAILED and
    resubmits into the same window."""

    def program(script, case, out):
        emit.setup(script, case)
        tail = spec.queue_reg(0, spec.Q_CR_TAIL)
        script.add("doorbell", 0, 1, 0)
        script.poll(tail, 1, 0xFFFF)
        script.rd(spec.REG_STATUS, 1 << 16, STATUS_QUARANTINED)
        script.add("bheld", held)
        script.poll(spec.REG_STATUS, 0, STATUS_QUARANTINED)
        script.rd(spec.REG_QUEUE_FAILED, 1, 0xFFFF)
        script.wr(spec.REG_QUEUE_FAILED, 1)
        script.rd(spec.REG_QUEUE_FAILED, 0, 0xFFFF)
        script.add("doorbell", 0, 2, 1)
        emit.finish(script, case, out)

    return program


def lc7_program(held, fillers):
    """Fill 31 job-table entries with jobs that cannot retire, then run the
    faulting job in the last entry with the next job of its queue waiting."""

    def program(script, case, out):
        emit.setup(script, case)
        for qid in fillers:
            script.add("doorbell", qid, case.queues[qid].tail, 0)
        script.poll(spec.REG_STATUS, 31 << 8, STATUS_JOBS)
        script.add("idle", 200)
        script.rd(spec.REG_STATUS, 31 << 8, STATUS_JOBS)
        script.add("doorbell", 0, 2, 0)
        script.poll(spec.REG_STATUS, 32 << 8, STATUS_JOBS)
        script.poll(spec.queue_reg(0, spec.Q_CR_TAIL), 1, 0xFFFF)
        script.add("wait_bdone", held, 1)
        script.poll(spec.queue_reg(0, spec.Q_CR_TAIL), 2, 0xFFFF)
        emit.finish(script, case, out)

    return program


# -----------------------------------------------------------------------------
# Cases
# -----------------------------------------------------------------------------

def build(variant, seed):
    case = Case("lifecycle:%s" % variant, seed)
    for index, q in enumerate(ntt_primes(12, 4)):
        case.modulus(index, q)
    queue = case.queue(0, dr_size_log=2, cr_size_log=2)
    n = 1 << 12

    if variant == "lc1_dispatch_abort":
        # LC-1: residue error on limb 0 while the chained STORE is dispatched
        src = case.limbs(12, [0, 1])
        dst = case.out_limbs(12, [0, 1])
        job = ntt_job(queue, src, dst)
        job.forced_abort = Abort(spec.CAUSE_RESIDUE, 1, 0, unit=spec.UNIT_NTT)
        job.forced_attempts = 1
        case.program = lc1_program(src, dst)

    elif variant == "lc3_late_slverr":
        # LC-3: residue error on limb 1 while the B of the first write is
        # withheld past the drain timeout and then fails; the next job's first
        # write fails too and must be retried
        case.registers = [(spec.REG_DRAIN_TIMEOUT, 1000)]
        dst = case.out_limbs(12, [0, 1])
        job = ntt_job(queue, case.limbs(12, [0, 1]), dst)
        case.hold_b(dst.addr, 6000)
        case.write_error(dst.addr, spec.RESP_SLVERR, 1)
        job.forced_abort = Abort(spec.CAUSE_DRAIN_TIMEOUT, unit=None, final=True)
        later_dst = case.out_limbs(12, [2])
        ntt_job(queue, case.limbs(12, [2]), later_dst)
        case.write_error(later_dst.addr, spec.RESP_SLVERR, 1)
        case.idle_wait = 20000
        case.timeout = 300_000
        case.program = lc3_program(dst.addr, 2)

    elif variant == "lc5_resubmit":
        # LC-5 as a software rule: resubmit into the window of a quarantined
        # job only after QUARANTINED reads zero
        case.registers = [(spec.REG_DRAIN_TIMEOUT, 1000)]
        dst = case.out_limbs(12, [0])
        job = ntt_job(queue, case.limbs(12, [0]), dst)
        case.hold_b(dst.addr, 5000)
        case.write_error(dst.addr + spec.BURST_BYTES, spec.RESP_SLVERR, 1)
        job.forced_abort = Abort(spec.CAUSE_DRAIN_TIMEOUT, unit=None, final=True)
        ntt_job(queue, case.limbs(12, [0]), dst, wait_prev=True)
        queue.failed_clears = {1}
        case.idle_wait = 20000
        case.timeout = 300_000
        case.program = lc5_program(dst.addr)

    elif variant == "lc6_last_b":
        # LC-6: SLVERR on the B that comes last, the trailer of the last limb
        dst = case.out_limbs(12, [0, 1, 2])
        ntt_job(queue, case.limbs(12, [0, 1, 2]), dst)
        last = dst.limb_addr(2) + 4 * n
        case.hold_b(last, 300)
        case.write_error(last, spec.RESP_SLVERR, 1)

    elif variant == "lc7_entry_reuse":
        # LC-7: a quarantined job's withheld B fails just after its completion
        # record is acknowledged, while the next job waits for a free entry
        case.registers = [(spec.REG_DRAIN_TIMEOUT, 1000)]
        queue.cr_size_log = 1
        src = case.limbs(12, [0, 1])
        dst = case.out_limbs(12, [0, 1])
        job = transfer_job(queue, src, dst)
        case.hold_b_until_cpl(dst.addr, 0, 0, 20)
        case.write_error(dst.addr, spec.RESP_SLVERR, 1)
        case.write_error(dst.addr + spec.BURST_BYTES, spec.RESP_SLVERR, 1)
        job.forced_abort = Abort(spec.CAUSE_DRAIN_TIMEOUT, unit=None, final=True)
        transfer_job(queue, case.limbs(12, [2]), case.out_limbs(12, [2]))

        # each filler queue retires two jobs into its ring and holds the rest
        fillers = list(range(1, 16))
        for qid in fillers:
            filler = case.queue(qid, dr_size_log=3, cr_size_log=1)
            for number in range(5 if qid == 15 else 4):
                mod = (qid + number) % 4
                transfer_job(filler, case.limbs(12, [mod]), case.out_limbs(12, [mod]))
        case.idle_wait = 20000
        case.timeout = 400_000
        case.program = lc7_program(dst.addr, fillers)

    else:
        raise ValueError("unknown variant %s" % variant)
    return case
