# =============================================================================
# queues.py : several queues, WAIT_PREV chains and completion ring wrap
# =============================================================================

from vzmodel import Case
from vzmodel import emit
from vzmodel import spec
from vzmodel.arith import ntt_primes


def ring_full_program(script, case, out):
    emit.setup(script, case)
    emit.doorbells(script, case)
    reg = lambda offset: spec.queue_reg(4, offset)
    script.poll(reg(spec.Q_CR_TAIL), 2, 0xFFFF)
    # the other three jobs complete but may not retire
    script.add("idle", 12000)
    script.rd(reg(spec.Q_CR_TAIL), 2, 0xFFFF)
    script.rd(reg(spec.Q_DR_HEAD), 2, 0xFFFF)
    script.rd(reg(spec.Q_STATUS), 3 << 16, 0x1F0001)
    emit.finish(script, case, out)


def others_go_on_program(script, case, out):
    """DR-8: queue 4 keeps its completion ring full while queues 1 and 2 run
    every job to retirement."""
    emit.setup(script, case)
    emit.doorbells(script, case)
    reg = lambda offset: spec.queue_reg(4, offset)
    script.poll(reg(spec.Q_CR_TAIL), 2, 0xFFFF)
    for qid in (1, 2):
        script.add("pollt", spec.queue_reg(qid, spec.Q_CR_TAIL), case.queues[qid].tail, 0xFFFF,
                   80000)
    script.rd(reg(spec.Q_CR_TAIL), 2, 0xFFFF)
    script.rd(reg(spec.Q_DR_HEAD), 2, 0xFFFF)
    emit.finish(script, case, out)


def queued_behind_program(long_src):
    """DR-10: the small job starts once the long job's transform has begun."""

    def program(script, case, out):
        emit.setup(script, case)
        script.add("doorbell", 0, 1, 0)
        script.add("wait_r", long_src.limb_addr(0) + 4 * long_src.n)
        script.add("wait_bfly")
        script.add("doorbell", 1, 1, 1)
        emit.finish(script, case, out)

    return program


def dependency_program(script, case, out):
    """Two WAIT_PREV jobs retire DEPENDENCY behind an INVALID one; after
    software clears QUEUE_FAILED the next ones run."""
    emit.setup(script, case)
    script.add("doorbell", 0, 3, 0)
    script.poll(spec.queue_reg(0, spec.Q_CR_TAIL), 3, 0xFFFF)
    script.rd(spec.REG_QUEUE_FAILED, 1, 0xFFFF)
    script.wr(spec.REG_QUEUE_FAILED, 1)
    script.rd(spec.REG_QUEUE_FAILED, 0, 0xFFFF)
    script.add("doorbell", 0, case.queues[0].tail, 0)
    emit.finish(script, case, out)



def disabled_program(held):
    """Descriptors of a disabled queue are not fetched. A job fetched before
    ENABLE is cleared still runs and retires, and while it holds its entry the
    ring registers refuse writes."""

    def program(script, case, out):
        reg = lambda offset: spec.queue_reg(2, offset)
        ring_base = case.queues[2].dr_base & 0xFFFF_FC00
        emit.setup(script, case)

        # disabled: the pending descriptor stays in memory
        script.wr(reg(spec.Q_CTRL), 0)
        script.wr(reg(spec.Q_DR_TAIL), 1)
        script.add("idle", 3000)
        script.rd(reg(spec.Q_DR_HEAD), 0, 0xFFFF)
        script.rd(reg(spec.Q_CR_TAIL), 0, 0xFFFF)
        script.rd(reg(spec.Q_STATUS), 0, 0x1F0001)
        script.rd(spec.REG_STATUS, spec.STATUS_IDLE, spec.STATUS_IDLE | spec.STATUS_JOBS_MASK)

        # enabled until the job holds its entry, then disabled again
        script.wr(reg(spec.Q_CTRL), spec.Q_CTRL_ENABLE)
        script.add("wait_held", held)
        script.wr(reg(spec.Q_CTRL), 0)
        script.wr(reg(spec.Q_DR_TAIL), 2)
        script.rd(reg(spec.Q_STATUS), 1 << 16, 0x1F0001)
        script.rd(spec.REG_STATUS, 1 << 8, spec.STATUS_IDLE | spec.STATUS_JOBS_MASK)
        script.add("wre", reg(spec.Q_DR_BASE_LO), 0)
        script.add("wre", reg(spec.Q_CR_SIZE_LOG), 0)
        script.rd(reg(spec.Q_DR_BASE_LO), ring_base)
        script.rd(reg(spec.Q_CR_SIZE_LOG), case.queues[2].cr_size_log, 0xF)

        # the fetched job retires, the second descriptor waits for ENABLE
        script.add("pollt", reg(spec.Q_CR_TAIL), 1, 0xFFFF, 40000)
        script.add("idle", 3000)
        script.rd(reg(spec.Q_DR_HEAD), 1, 0xFFFF)
        script.rd(reg(spec.Q_CR_TAIL), 1, 0xFFFF)
        script.rd(reg(spec.Q_STATUS), 0, 0x1F0001)
        script.wr(reg(spec.Q_CTRL), spec.Q_CTRL_ENABLE)
        emit.finish(script, case, out)

    return program


def failed_clear_program(held):
    """QUEUE_FAILED is set by the INVALID job and cleared while the WAIT_PREV
    job still waits for the job before it, whose B is withheld."""

    def program(script, case, out):
        emit.setup(script, case)
        emit.doorbells(script, case)
        script.add("wait_held", held)
        script.poll(spec.REG_QUEUE_FAILED, 1 << 6, 0xFFFF)
        script.wr(spec.REG_QUEUE_FAILED, 1 << 6)
        script.rd(spec.REG_QUEUE_FAILED, 0, 0xFFFF)
        script.rd(spec.queue_reg(6, spec.Q_CR_TAIL), 1, 0xFFFF)
        script.add("bheld", held)
        emit.finish(script, case, out)

    return program


def ntt_job(queue, src, dst, log_n, inverse=False, **kwargs):
    count = src.count
    job = queue.job(log_n=log_n, region_slots=3 * count, window=Case.window_of(dst), **kwargs)
    load = job.load(src, slot=0)
    transform = job.ntt(count, src.mods[0], 0, count, 2 * count, inverse=inverse, producer=load)
    job.store(dst, slot=count, producer=transform)
    return job


def build(variant, seed):
    case = Case("queues:%s" % variant, seed)
    for index, q in enumerate(ntt_primes(14, 6)):
        case.modulus(index, q, choice=3)

    if variant == "multi":
        case.irq = True

        # queue 0: independent jobs, two doorbells, four-entry completion ring
        queue = case.queue(0, dr_size_log=3, cr_size_log=2)
        for number in range(6):
            mods = [number % 4, number % 4 + 1]
            ntt_job(queue, case.limbs(12, mods), case.out_limbs(12, mods), 12)
        queue.doorbells = [(3, 0), (6, 400)]

        # queue 3: each job transforms the previous job's output
        queue = case.queue(3, dr_size_log=3, cr_size_log=1)
        src = case.limbs(12, [2])
        for number in range(5):
            dst = case.out_limbs(12, [2])
            ntt_job(queue, src, dst, 12, inverse=bool(number % 2), wait_prev=number > 0)
            src = dst

        # queue 7: a rejected job, then jobs with and without WAIT_PREV
        queue = case.queue(7, dr_size_log=2, cr_size_log=2)
        bad = ntt_job(queue, case.limbs(12, [3]), case.out_limbs(12, [3]), 12)
        bad.steps[1][1] = (bad.steps[1][1] & ~0x7F) | 70
        ntt_job(queue, case.limbs(12, [4]), case.out_limbs(12, [4]), 12)
        ntt_job(queue, case.limbs(12, [4]), case.out_limbs(12, [4]), 12, wait_prev=True)
        ntt_job(queue, case.limbs(12, [5]), case.out_limbs(12, [5]), 12)

        # queue 15: three ring degrees
        queue = case.queue(15, dr_size_log=2, cr_size_log=3)
        for log_n in (12, 13, 14):
            ntt_job(queue, case.limbs(log_n, [0]), case.out_limbs(log_n, [0]), log_n,
                    wdog_budget=0x0004_0000)

    elif variant == "wait_prev":
        # one queue without interrupts, every job WAIT_PREV, ring of two
        queue = case.queue(1, dr_size_log=3, cr_size_log=1)
        src = case.limbs(13, [0, 1])
        for number in range(6):
            dst = case.out_limbs(13, [0, 1])
            ntt_job(queue, src, dst, 13, inverse=bool(number % 2), wait_prev=number > 0)
            src = dst

    elif variant == "ring_full":
        # software leaves the two-entry completion ring full for a while
        queue = case.queue(4, dr_size_log=3, cr_size_log=1)
        for number in range(5):
            mods = [number % 3]
            ntt_job(queue, case.limbs(12, mods), case.out_limbs(12, mods), 12)
        case.program = ring_full_program

    elif variant == "stress":
        # heavy backpressure on every channel and long latencies
        case.backpressure = (60, 60, 60, 60, 60)
        case.read_latency = (100, 200)
        case.write_latency = (40, 120)
        case.timeout = 400_000
        for qid in (2, 5, 11):
            queue = case.queue(qid, dr_size_log=3, cr_size_log=1)
            for number in range(4):
                log_n = 12 + (number + qid) % 3
                mods = [number % 3, number % 3 + 1]
                ntt_job(queue, case.limbs(log_n, mods), case.out_limbs(log_n, mods), log_n,
                        inverse=bool(number % 2), wait_prev=number == 2)

    elif variant == "ring_full_others":
        # DR-8: queue 4 leaves a WAIT_PREV job with a 40-page region behind
        # a job that cannot retire; with that region held, the 30-page jobs
        # of queue 1 would starve and the freeze would stop every queue
        case.registers = [(spec.REG_STARVE_LIMIT, 0x800)]
        queue = case.queue(4, dr_size_log=3, cr_size_log=1)
        for number in range(3):
            ntt_job(queue, case.limbs(12, [number]), case.out_limbs(12, [number]), 12)
        big = ntt_job(queue, case.limbs(12, [3]), case.out_limbs(12, [3]), 12, wait_prev=True)
        big.region_slots = 40
        ntt_job(queue, case.limbs(12, [4]), case.out_limbs(12, [4]), 12)
        queue = case.queue(1, dr_size_log=2, cr_size_log=2)
        for number in range(3):
            mods = list(range(number, number + 10))
            for index in mods:
                if index not in case.moduli:
                    case.modulus(index, ntt_primes(14, 1, skip=index)[0], choice=3)
            ntt_job(queue, case.limbs(12, mods), case.out_limbs(12, mods), 12)
        queue = case.queue(2, dr_size_log=2, cr_size_log=2)
        for number in range(3):
            mods = [number]
            ntt_job(queue, case.limbs(12, mods), case.out_limbs(12, mods), 12,
                    wait_prev=number == 2)
        case.timeout = 400_000
        case.program = others_go_on_program

    elif variant == "wdog_queued":
        # DR-10: a small job with a short watchdog budget waits behind a long
        # 2^14 transform; only cycles with a running step count
        queue = case.queue(0, dr_size_log=2, cr_size_log=2)
        mods = [0, 1, 2, 3, 4]
        long_src = case.limbs(14, mods)
        ntt_job(queue, long_src, case.out_limbs(14, mods), 14)
        small = case.queue(1, dr_size_log=2, cr_size_log=2)
        job = small.job(log_n=12, region_slots=3, wdog_budget=3000)
        src = case.limbs(12, [5])
        dst = case.out_limbs(12, [5])
        job.window = Case.window_of(dst)
        load = job.load(src, slot=0)
        transform = job.ntt(1, 5, 0, 1, 2, producer=load, sync_whole=True)
        job.store(dst, slot=1, producer=transform, sync_whole=True)
        case.timeout = 400_000
        case.program = queued_behind_program(long_src)

    elif variant == "dependency_chain":
        # an INVALID job, two WAIT_PREV jobs retiring DEPENDENCY, then a clear
        queue = case.queue(0, dr_size_log=3, cr_size_log=3)
        bad = ntt_job(queue, case.limbs(12, [0]), case.out_limbs(12, [0]), 12)
        bad.steps[1][1] = (bad.steps[1][1] & ~0x7F) | 70
        for number in range(4):
            mods = [number % 3 + 1]
            ntt_job(queue, case.limbs(12, mods), case.out_limbs(12, mods), 12, wait_prev=True)
        queue.failed_clears = {3}
        case.program = dependency_program

    elif variant == "big_region":
        # 2^16 with five or 65 slots exceeds the 1 MiB scratchpad (rule 3),
        # four slots fill it exactly; the other queues go on
        case.modulus(10, 0xFFF00001)
        queue = case.queue(0, dr_size_log=2, cr_size_log=2)
        src = case.limbs(16, [10])
        for slots in (5, 65):
            over = ntt_job(queue, src, case.out_limbs(16, [10]), 16)
            over.region_slots = slots
        full = ntt_job(queue, case.limbs(16, [10]), case.out_limbs(16, [10]), 16)
        full.region_slots = 4
        for qid in (1, 2):
            other = case.queue(qid, dr_size_log=2, cr_size_log=2)
            for number in range(3):
                mods = [number + qid]
                ntt_job(other, case.limbs(12, mods), case.out_limbs(12, mods), 12)
        case.timeout = 400_000

    elif variant == "disabled":
        # two jobs in queue 2: the first is run with ENABLE set only until its
        # STORE holds a B, the second is rung while ENABLE is clear
        queue = case.queue(2, dr_size_log=2, cr_size_log=2)
        dst = case.out_limbs(12, [0])
        ntt_job(queue, case.limbs(12, [0]), dst, 12)
        ntt_job(queue, case.limbs(12, [1]), case.out_limbs(12, [1]), 12)
        case.hold_b(dst.limb_addr(0), 3000)
        case.timeout = 300_000
        case.program = disabled_program(dst.limb_addr(0))

    elif variant == "failed_clear_early":
        # an INVALID job, an OK job whose first B is withheld, then a WAIT_PREV
        # job; QUEUE_FAILED is cleared before the OK job retires, so the
        # WAIT_PREV job samples it clear and runs
        queue = case.queue(6, dr_size_log=2, cr_size_log=2)
        bad = ntt_job(queue, case.limbs(12, [0]), case.out_limbs(12, [0]), 12)
        bad.steps[1][1] = (bad.steps[1][1] & ~0x7F) | 70
        dst = case.out_limbs(12, [1])
        ntt_job(queue, case.limbs(12, [1]), dst, 12)
        ntt_job(queue, case.limbs(12, [2]), case.out_limbs(12, [2]), 12, wait_prev=True)
        case.hold_b(dst.limb_addr(0), 4000)
        queue.failed_clears = {2}
        case.program = failed_clear_program(dst.limb_addr(0))

    else:
        raise ValueError("unknown variant %s" % variant)
    return case
