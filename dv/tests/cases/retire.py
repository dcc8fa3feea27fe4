# =============================================================================
# retire.py : retirement and region release of FAULT jobs
# =============================================================================

from vzmodel import Case
from vzmodel import emit
from vzmodel import spec
from vzmodel.engine import Abort

LOG_N = 12
N = 1 << LOG_N

# whole reduced scratchpad in slots of N words
WHOLE = spec.spad_words(spec.SIM_SPAD_ROWS) // N

STATUS_QUARANTINED = 0x3F << 16
JOB_ERR_ALL = spec.WORD_MASK

# R of the failing trailer, held so that limb 0 is stored before the abort
TRAILER_HOLD = 1500

# B of the aborted attempt's first write, far past the abort, and past the
# drain timeout and two later jobs
WRITE_HOLD = 8000
DRAIN_HOLD = 12000

# B of the faulted job's completion record
RECORD_HOLD = 5000

# cycles a small job of another queue may take to retire, or to be admitted
OTHER_WAIT = 4000

# cycles after the abort in which a job that had the region would have stored
ADMIT_WAIT = 3000

# DRAIN_TIMEOUT of the drained cases, far below DRAIN_HOLD
DRAIN_TIMEOUT = 1000

# B of the first OK job's write that the WAIT_PREV reader depends on
WRITE_DEFER = 1500


# -----------------------------------------------------------------------------
# Jobs
# -----------------------------------------------------------------------------

def transfer_job(queue, src, dst, **kwargs):
    """LOAD of every limb of src and a STORE of them, chained limb by limb."""
    job = queue.job(log_n=LOG_N, region_slots=src.count, window=Case.window_of(dst), **kwargs)
    load = job.load(src, slot=0)
    job.store(dst, slot=0, producer=load)
    return job


def failing_job(case, queue, src, dst, attempts):
    """LOAD of two limbs and a STORE of limb 0 chained on it. The trailer of
    limb 1 answers SLVERR late in each of `attempts` attempts, after limb 0
    has been stored, and the B of the first burst of limb 0 is held."""
    job = queue.job(log_n=LOG_N, region_slots=src.count, window=Case.window_of(dst))
    load = job.load(src, slot=0)
    job.store(dst, slot=0, count=1, producer=load)
    trailer = src.limb_addr(1) + 4 * N
    case.hold_r(trailer, TRAILER_HOLD, attempts)
    case.read_error(trailer, spec.RESP_SLVERR, 0 if attempts > 1 else 1)
    return job


# -----------------------------------------------------------------------------
# Host programs
# -----------------------------------------------------------------------------

def after_drain_program(held, record, next_dst):
    """The last attempt aborts with a write outstanding. Until its B returns
    no fault record and no completion record of queue 0 exists, while the job
    of queue 1, rung only then, retires. The fault record is in its queue
    before the completion record is acknowledged, and the next job of queue
    0 retires behind it."""

    def program(script, case, out):
        emit.setup(script, case)
        script.add("doorbell", 0, 2, 0)
        script.poll(spec.REG_JOB_ERR, 2, JOB_ERR_ALL)
        script.add("bheld", held)
        script.rd(spec.REG_FAULT_COUNT, 0, 0x3F)
        script.add("doorbell", 1, 1, 1)
        script.add("pollt", spec.queue_reg(1, spec.Q_CR_TAIL), 1, 0xFFFF, OTHER_WAIT)
        script.add("wait_bdone", next_dst.limb_addr(0) + 4 * N, 1)
        script.add("bheld", held)
        script.rd(spec.REG_FAULT_COUNT, 0, 0x3F)
        script.rd(spec.queue_reg(0, spec.Q_CR_TAIL), 0, 0xFFFF)
        script.add("aw_absent", record)
        script.add("wait_held", record)
        script.rd(spec.REG_FAULT_COUNT, 1, 0x3F)
        script.rd(spec.queue_reg(0, spec.Q_CR_TAIL), 0, 0xFFFF)
        script.poll(spec.queue_reg(0, spec.Q_CR_TAIL), 2, 0xFFFF)
        emit.finish(script, case, out)

    return program


def quarantine_program(held, first_read):
    """QUARANTINED reads zero between the abort and the drain timeout, one
    once the job has retired at the timeout with its write outstanding, and
    zero again after that write's B. The next job of queue 0 and the job of
    queue 1, which needs the whole scratchpad, both retire while the entry
    is quarantined."""

    def program(script, case, out):
        emit.setup(script, case)
        script.add("doorbell", 0, 2, 0)
        script.add("wait_r", first_read)
        script.add("doorbell", 1, 1, 1)
        script.poll(spec.REG_JOB_ERR, 1, JOB_ERR_ALL)
        script.rd(spec.REG_STATUS, 0, STATUS_QUARANTINED)
        script.rd(spec.queue_reg(0, spec.Q_CR_TAIL), 0, 0xFFFF)
        script.rd(spec.REG_FAULT_COUNT, 0, 0x3F)
        script.poll(spec.queue_reg(0, spec.Q_CR_TAIL), 1, 0xFFFF)
        script.rd(spec.REG_STATUS, 1 << 16, STATUS_QUARANTINED)
        script.rd(spec.REG_FAULT_COUNT, 1, 0x3F)
        script.add("bheld", held)
        script.add("pollt", spec.queue_reg(1, spec.Q_CR_TAIL), 1, 0xFFFF, OTHER_WAIT)
        script.add("pollt", spec.queue_reg(0, spec.Q_CR_TAIL), 2, 0xFFFF, OTHER_WAIT)
        script.rd(spec.REG_STATUS, 1 << 16, STATUS_QUARANTINED)
        script.add("bheld", held)
        script.poll(spec.REG_STATUS, 0, STATUS_QUARANTINED)
        emit.finish(script, case, out)

    return program


def load_order_program(held):
    """Queue 0: once the drained job has retired, software clears
    QUEUE_FAILED and rings the WAIT_PREV reader of its window, which
    retires before the drained job's writes land. Queue 1 runs beside it."""

    def program(script, case, out):
        emit.setup(script, case)
        script.add("doorbell", 1, 2, 1)
        script.add("doorbell", 0, 1, 0)
        script.poll(spec.queue_reg(0, spec.Q_CR_TAIL), 1, 0xFFFF)
        script.rd(spec.REG_STATUS, 1 << 16, STATUS_QUARANTINED)
        script.add("bheld", held)
        script.rd(spec.REG_QUEUE_FAILED, 1, 0x1)
        script.wr(spec.REG_QUEUE_FAILED, 1)
        script.add("doorbell", 0, 2, 2)
        script.add("pollt", spec.queue_reg(0, spec.Q_CR_TAIL), 2, 0xFFFF, OTHER_WAIT)
        script.add("bheld", held)
        script.poll(spec.REG_STATUS, 0, STATUS_QUARANTINED)
        emit.finish(script, case, out)

    return program


def region_program(first_read, held, record, later_src, later_dst):
    """The job of queue 1 needs the whole scratchpad, which the faulting job
    holds. It is not admitted while the aborted attempt's write is
    outstanding, and it retires while the B of the faulted job's completion
    record is held."""

    def program(script, case, out):
        emit.setup(script, case)
        script.add("doorbell", 0, 1, 0)
        script.add("wait_r", first_read)
        script.add("doorbell", 1, 1, 1)
        script.poll(spec.REG_JOB_ERR, 1, JOB_ERR_ALL)
        script.add("idle", ADMIT_WAIT)
        script.add("aw_absent", later_dst.limb_addr(0))
        script.rd(spec.queue_reg(1, spec.Q_CR_TAIL), 0, 0xFFFF)
        script.add("bheld", held)
        script.add("wait_bdone", held, 1)
        script.add("wait_r", later_src.limb_addr(0))
        script.add("wait_held", record)
        script.rd(spec.REG_FAULT_COUNT, 1, 0x3F)
        script.add("pollt", spec.queue_reg(1, spec.Q_CR_TAIL), 1, 0xFFFF, OTHER_WAIT)
        script.add("bheld", record)
        script.rd(spec.queue_reg(0, spec.Q_CR_TAIL), 0, 0xFFFF)
        emit.finish(script, case, out)

    return program


# -----------------------------------------------------------------------------
# Cases
# -----------------------------------------------------------------------------

def build(variant, seed):
    case = Case("retire:%s" % variant, seed)

    if variant == "fault_after_drain":
        # RETRY_LIMIT 1 and a read error in both attempts; the B of limb 0's
        # first burst is held in both, so the last attempt faults with a
        # write outstanding
        case.retry_limit = 1
        case.write_retry_limit = True
        mods = case.ntt_moduli(LOG_N, 4)
        queue = case.queue(0, dr_size_log=2, cr_size_log=2)
        dst = case.out_limbs(LOG_N, mods[:1])
        failing_job(case, queue, case.limbs(LOG_N, mods[:2]), dst, 2)
        case.hold_b(dst.addr, WRITE_HOLD, 2)
        case.hold_b(queue.cr_base, RECORD_HOLD)
        next_dst = case.out_limbs(LOG_N, mods[2:3])
        transfer_job(queue, case.limbs(LOG_N, mods[2:3]), next_dst)
        transfer_job(case.queue(1, dr_size_log=2, cr_size_log=2), case.limbs(LOG_N, mods[3:]),
                     case.out_limbs(LOG_N, mods[3:]))
        case.program = after_drain_program(dst.addr, queue.cr_base, next_dst)
        case.timeout = 300_000

    elif variant == "drain_quarantine":
        # the B of limb 0's first burst is held past DRAIN_TIMEOUT; the job
        # holds the whole scratchpad, and so does the job of queue 1
        case.registers = [(spec.REG_DRAIN_TIMEOUT, DRAIN_TIMEOUT)]
        mods = case.ntt_moduli(LOG_N, 4)
        queue = case.queue(0, dr_size_log=2, cr_size_log=2)
        src = case.limbs(LOG_N, mods[:2])
        dst = case.out_limbs(LOG_N, mods[:1])
        victim = failing_job(case, queue, src, dst, 1)
        victim.region_slots = WHOLE
        victim.forced_abort = Abort(spec.CAUSE_DRAIN_TIMEOUT, final=True,
                                    reason=spec.CAUSE_READ_SLVERR)
        case.hold_b(dst.addr, DRAIN_HOLD)
        transfer_job(queue, case.limbs(LOG_N, mods[2:3]), case.out_limbs(LOG_N, mods[2:3]))
        later = transfer_job(case.queue(1, dr_size_log=2, cr_size_log=2),
                             case.limbs(LOG_N, mods[3:]), case.out_limbs(LOG_N, mods[3:]))
        later.region_slots = WHOLE
        case.program = quarantine_program(dst.addr, src.limb_addr(0))
        case.idle_wait = 20000
        case.timeout = 300_000

    elif variant == "load_after_drain":
        # Queue 0: the drained job stores limb 0 over a valid limb, every
        # burst landing only with its B, held past DRAIN_TIMEOUT; the WAIT_PREV
        # job behind it loads that window and reads the old limb. Queue 1:
        # the WAIT_PREV job reads the data of an OK job whose first burst
        # landed late.
        case.registers = [(spec.REG_DRAIN_TIMEOUT, DRAIN_TIMEOUT)]
        mods = case.ntt_moduli(LOG_N, 4)
        queue = case.queue(0, dr_size_log=2, cr_size_log=2)
        old = case.limbs(LOG_N, mods[:1])
        victim = failing_job(case, queue, case.limbs(LOG_N, mods[:2]), old, 1)
        victim.forced_abort = Abort(spec.CAUSE_DRAIN_TIMEOUT, final=True,
                                    reason=spec.CAUSE_READ_SLVERR)
        victim.late_writes = True
        for burst in range(N // spec.BURST_WORDS + 1):
            case.defer_b(old.addr + burst * spec.BURST_BYTES, DRAIN_HOLD)
        transfer_job(queue, old, case.out_limbs(LOG_N, mods[:1]), wait_prev=True)
        queue.failed_clears = {1}

        other = case.queue(1, dr_size_log=2, cr_size_log=2)
        written = case.limbs(LOG_N, mods[2:3])
        transfer_job(other, case.limbs(LOG_N, mods[2:3]), written)
        case.defer_b(written.addr, WRITE_DEFER)
        transfer_job(other, written, case.out_limbs(LOG_N, mods[2:3]), wait_prev=True)
        case.program = load_order_program(old.addr)
        case.idle_wait = 20000
        case.timeout = 300_000

    elif variant == "region_after_drain":
        # RETRY_LIMIT 0: the faulting job holds the whole scratchpad and
        # faults with a write outstanding; the job of queue 1 needs every page
        case.retry_limit = 0
        case.write_retry_limit = True
        mods = case.ntt_moduli(LOG_N, 3)
        queue = case.queue(0, dr_size_log=2, cr_size_log=2)
        src = case.limbs(LOG_N, mods[:2])
        dst = case.out_limbs(LOG_N, mods[:1])
        victim = failing_job(case, queue, src, dst, 1)
        victim.region_slots = WHOLE
        case.hold_b(dst.addr, WRITE_HOLD)
        case.hold_b(queue.cr_base, RECORD_HOLD)
        later_src = case.limbs(LOG_N, mods[2:])
        later_dst = case.out_limbs(LOG_N, mods[2:])
        later = transfer_job(case.queue(1, dr_size_log=2, cr_size_log=2), later_src, later_dst)
        later.region_slots = WHOLE
        case.program = region_program(src.limb_addr(0), dst.addr, queue.cr_base, later_src,
                                      later_dst)
        case.timeout = 300_000

    else:
        raise ValueError("unknown variant %s" % variant)
    return case
