# =============================================================================
# ordering.py : requests that meet on one address or resource
# =============================================================================

from vzmodel import Case
from vzmodel import bcu
from vzmodel import emit
from vzmodel import spec
from vzmodel import vmu
from vzmodel.arith import ntt_primes
from vzmodel.engine import Abort

LOG_N = 12
N = 1 << LOG_N

# cycles a B, R or W is withheld, or a write deferred to its B
RECORD_HOLD = 4000
W_HOLD = 8000
WRITE_DEFER = 1500
LATE_READ = 6000

# DRAIN_TIMEOUT of the late read, far below LATE_READ
DRAIN_TIMEOUT = 1000

# cycles a job of the whole scratchpad may take once its pages are free
FREE_WAIT = 30000

# R data held behind three STOREs, and the cycles the other queue may take
STORES_HOLD = 6000
OTHER_WAIT = 4000

# watchdog budget of a one-limb transfer, and the hold of the first record's B
SMALL_BUDGET = 2000
RECORD_B_HOLD = 6000


# -----------------------------------------------------------------------------
# Jobs
# -----------------------------------------------------------------------------

def moduli(case, count, log_n=LOG_N):
    for index, q in enumerate(ntt_primes(log_n, count)):
        case.modulus(index, q)
    return list(range(count))


def transfer_job(queue, src, dst, sync_whole=False, **kwargs):
    """LOAD of every limb of src and a STORE of them, chained limb by limb or whole."""
    job = queue.job(log_n=src.log_n, region_slots=src.count, window=Case.window_of(dst), **kwargs)
    load = job.load(src, slot=0)
    job.store(dst, slot=0, producer=load, sync_whole=sync_whole)
    return job


def chain_job(queue, src, dst, transforms):
    """LOAD, in-place transforms (forward, inverse, ...) each chained limb by
    limb on the one before, and a STORE of the last."""
    count = src.count
    job = queue.job(log_n=src.log_n, region_slots=2 * count, window=Case.window_of(dst))
    step = job.load(src, slot=0)
    for number in range(transforms):
        step = job.ntt(count, src.mods[0], 0, 0, count, inverse=bool(number % 2), producer=step)
    job.store(dst, slot=0, producer=step)
    return job


def checksum_flip(case, src, limb, word_index):
    """Flip a low bit of a data word that stays below q, so only the checksum sees it."""
    q = case.moduli[src.mods[limb]].q
    value = int(src.data[limb][word_index])
    bit = next(bit for bit in range(4, 32) if value ^ (1 << bit) < q)
    addr = src.limb_addr(limb) + 4 * word_index
    case.flip(addr, (addr % 64) // 4, bit, 1)


def bursts_of(limbs, count):
    """Data bursts and trailers of count limbs."""
    return count * (limbs.n // spec.BURST_WORDS + 1)


# -----------------------------------------------------------------------------
# Host programs
# -----------------------------------------------------------------------------

def record_program(queue, held):
    """While the last B of the first job is withheld, neither completion
    record of the queue is presented, although the second job has finished."""

    def program(script, case, out):
        emit.setup(script, case)
        emit.doorbells(script, case)
        script.add("wait_held", held)
        script.add("idle", RECORD_HOLD // 2)
        script.add("aw_absent", queue.cr_base)
        script.add("aw_absent", queue.cr_base + spec.BEAT_BYTES)
        script.rd(spec.queue_reg(queue.qid, spec.Q_CR_TAIL), 0, 0xFFFF)
        script.add("bheld", held)
        emit.finish(script, case, out)

    return program


def rotation_program(outputs):
    """WREADY is held low until both LOADs have long finished, so both STOREs
    are ready when W moves again. Once each has sent its first limb, neither
    may have sent its last."""

    def program(script, case, out):
        emit.setup(script, case)
        emit.doorbells(script, case)
        script.add("whold", W_HOLD)
        for dst in outputs:
            script.add("wait_aw", dst.limb_addr(0))
        for dst in outputs:
            script.add("aw_absent", dst.limb_addr(dst.count - 1))
        emit.finish(script, case, out)

    return program


def seed_program(index, running_dst):
    """The seed table of modulus `index` is zeroed before any job runs and
    written again, with its modulus entry, while the other queue's transforms
    run. The job of queue 1 then transforms with that modulus."""

    def program(script, case, out):
        emit.setup(script, case)
        script.wr(spec.REG_SEED_ADDR, spec.SEED_WORDS * index)
        for _ in range(spec.SEED_WORDS):
            script.wr(spec.REG_SEED_DATA, 0)
        script.add("doorbell", 0, 1, 0)
        script.add("wait_bfly")

        mod = case.moduli[index]
        script.wr(spec.mod_reg(index, spec.MOD_Q), mod.q)
        script.wr(spec.mod_reg(index, spec.MOD_MU_LO), mod.mu & spec.WORD_MASK)
        script.wr(spec.mod_reg(index, spec.MOD_MU_HI), mod.mu >> 32)
        cfg = (mod.k & 0x3F) | ((mod.max_log_n & 0x1F) << 8) | spec.MOD_CFG_VALID
        script.wr(spec.mod_reg(index, spec.MOD_CFG), cfg)
        script.wr(spec.REG_SEED_ADDR, spec.SEED_WORDS * index)
        for word in mod.seeds():
            script.wr(spec.REG_SEED_DATA, word)

        # the transforms were still running when the last word went in
        script.add("aw_absent", running_dst.limb_addr(running_dst.count - 1))
        script.add("doorbell", 1, 1, 1)
        emit.finish(script, case, out)

    return program


def late_read_program(held, next_src):
    """The first job retires FAULT on the drain timeout with a read still
    withheld. The next job, rung while that read is out, needs the whole
    scratchpad, so it starts only once the first job's pages are free. The
    log shows whether it loads before the withheld data comes back."""

    def program(script, case, out):
        emit.setup(script, case)
        script.add("doorbell", 0, 1, 0)
        script.poll(spec.queue_reg(0, spec.Q_CR_TAIL), 1, 0xFFFF)
        script.rd(spec.REG_STATUS, 1 << 16, 0x3F << 16)
        script.add("r_held", held)
        script.add("doorbell", 1, 1, 1)
        script.add("wait_r", next_src.addr)
        emit.finish(script, case, out)

    return program


def free_at_completion_program(last_write):
    """The queue 0 ring is full with the third job complete and not retired.
    The queue 1 job needs every page, so it runs only if that job's pages were
    freed at completion."""

    def program(script, case, out):
        emit.setup(script, case)
        script.add("doorbell", 0, case.queues[0].tail, 0)
        script.poll(spec.queue_reg(0, spec.Q_CR_TAIL), 2, 0xFFFF)
        script.add("wait_bdone", last_write, 1)
        script.add("idle", 200)
        script.add("doorbell", 1, 1, 1)
        script.add("pollt", spec.queue_reg(1, spec.Q_CR_TAIL), 1, 0xFFFF, FREE_WAIT)
        script.rd(spec.queue_reg(0, spec.Q_CR_TAIL), 2, 0xFFFF)
        emit.finish(script, case, out)

    return program


def third_store_program(first_out, held):
    """Three STOREs of the queue 0 job wait for a held LOAD limb, the third
    outside the store engine's records. The queue 1 job is rung once the
    first two have sent their first limb, and completes while the R data is
    still held."""

    def program(script, case, out):
        emit.setup(script, case)
        script.add("doorbell", 0, 1, 0)
        for dst in first_out:
            script.add("wait_aw", dst.limb_addr(0))
        script.add("doorbell", 1, 1, 1)
        script.add("pollt", spec.queue_reg(1, spec.Q_CR_TAIL), 1, 0xFFFF, OTHER_WAIT)
        script.add("r_held", held)
        emit.finish(script, case, out)

    return program


def rejected_limb_program(dst, first):
    """The limbs from `first` on are written by the retry only."""

    def program(script, case, out):
        emit.setup(script, case)
        emit.doorbells(script, case)
        script.add("cpl")
        script.add("write_once", dst.limb_addr(first), dst.end, bursts_of(dst, dst.count - first))
        emit.finish(script, case, out)

    return program


# -----------------------------------------------------------------------------
# Cases
# -----------------------------------------------------------------------------

def build(variant, seed):
    case = Case("ordering:%s" % variant, seed)

    if variant == "cpl_after_writes":
        # the B of the first job's last trailer is withheld; the second job of
        # the queue, a single limb, finishes meanwhile
        mods = moduli(case, 3)
        queue = case.queue(0, dr_size_log=2, cr_size_log=2)
        dst = case.out_limbs(LOG_N, mods[:2])
        transfer_job(queue, case.limbs(LOG_N, mods[:2]), dst)
        transfer_job(queue, case.limbs(LOG_N, mods[2:]), case.out_limbs(LOG_N, mods[2:]))
        held = dst.limb_addr(1) + 4 * N
        case.hold_b(held, RECORD_HOLD)
        case.program = record_program(queue, held)

    elif variant == "store_rotation":
        # two queues' STOREs of eight limbs at 2^13, each waiting for its whole
        # LOAD, both ready while W is held
        log_n = 13
        mods = moduli(case, 8, log_n)
        outputs = []
        for qid in (0, 1):
            src = case.limbs(log_n, mods)
            dst = case.out_limbs(log_n, mods)
            transfer_job(case.queue(qid, dr_size_log=2, cr_size_log=2), src, dst, sync_whole=True)
            outputs.append(dst)
        case.program = rotation_program(outputs)
        case.timeout = 300_000

    elif variant == "seed_write_beside":
        # queue 0 runs six transforms of moduli 0 to 3 while software writes
        # the entry of modulus 4, which the job of queue 1 uses afterwards
        mods = moduli(case, 5)
        running_dst = case.out_limbs(LOG_N, mods[:4])
        chain_job(case.queue(0, dr_size_log=2, cr_size_log=2), case.limbs(LOG_N, mods[:4]),
                  running_dst, 6)
        chain_job(case.queue(1, dr_size_log=2, cr_size_log=2), case.limbs(LOG_N, mods[4:]),
                  case.out_limbs(LOG_N, mods[4:]), 1)
        case.program = seed_program(4, running_dst)
        case.timeout = 300_000

    elif variant == "abort_read_late":
        # a read error on the trailer of limb 3 aborts the first job while the
        # first burst of that limb is withheld past DRAIN_TIMEOUT; the job of
        # queue 1, with a region of the whole scratchpad, transforms four limbs
        # while the withheld data comes back
        case.registers = [(spec.REG_DRAIN_TIMEOUT, DRAIN_TIMEOUT)]
        mods = moduli(case, 4)
        src = case.limbs(LOG_N, mods)
        victim = transfer_job(case.queue(0, dr_size_log=2, cr_size_log=2), src,
                              case.out_limbs(LOG_N, mods))
        held = src.limb_addr(3)
        case.hold_r(held, LATE_READ)
        case.read_error(src.limb_addr(3) + 4 * N, spec.RESP_SLVERR, 1)
        victim.forced_abort = Abort(spec.CAUSE_DRAIN_TIMEOUT, final=True,
                                    reason=spec.CAUSE_READ_SLVERR)
        next_src = case.limbs(LOG_N, mods)
        later = chain_job(case.queue(1, dr_size_log=2, cr_size_log=2), next_src,
                          case.out_limbs(LOG_N, mods), 6)
        later.region_slots = spec.spad_words(case.spad_rows) // N
        case.program = late_read_program(held, next_src)
        case.idle_wait = 20000
        case.timeout = 300_000

    elif variant == "store_after_check":
        # the checksum of limb 1 fails once; the STORE chained on the LOAD
        # must not write limb 1 or 2 in the first attempt
        mods = moduli(case, 3)
        src = case.limbs(LOG_N, mods)
        dst = case.out_limbs(LOG_N, mods)
        transfer_job(case.queue(0, dr_size_log=2, cr_size_log=2), src, dst)
        checksum_flip(case, src, 1, 1234)
        case.program = rejected_limb_program(dst, 1)

    elif variant == "wait_prev_overwrite":
        # two jobs of one queue store to one output; the first job's write of
        # limb 1 lands only with its B, and the second job waits with WAIT_PREV
        mods = moduli(case, 2)
        queue = case.queue(0, dr_size_log=2, cr_size_log=2)
        dst = case.out_limbs(LOG_N, mods)
        transfer_job(queue, case.limbs(LOG_N, mods), dst)
        transfer_job(queue, case.limbs(LOG_N, mods), dst, wait_prev=True)
        case.defer_b(dst.limb_addr(1), WRITE_DEFER)

    elif variant == "free_at_completion":
        # three one-page jobs in a queue with a two-entry completion ring that
        # software leaves full, and a job of every page in queue 1
        mods = moduli(case, 3)
        queue = case.queue(0, dr_size_log=2, cr_size_log=1)
        for mod in mods:
            dst = case.out_limbs(LOG_N, [mod])
            transfer_job(queue, case.limbs(LOG_N, [mod]), dst)
        later = chain_job(case.queue(1, dr_size_log=2, cr_size_log=2), case.limbs(LOG_N, mods),
                          case.out_limbs(LOG_N, mods), 2)
        later.region_slots = spec.spad_words(case.spad_rows) // N
        case.program = free_at_completion_program(dst.limb_addr(0) + 4 * N)
        case.timeout = 300_000

    elif variant == "third_store":
        # a job with three STOREs chained limb by limb on a LOAD whose last
        # trailer is held, beside a LOAD and STORE job of another queue
        mods = moduli(case, 4)
        src = case.limbs(LOG_N, mods)
        outs = [case.out_limbs(LOG_N, mods) for _ in range(3)]
        job = case.queue(0, dr_size_log=2, cr_size_log=2).job(
            log_n=LOG_N, region_slots=4, window=Case.window_of(*outs))
        load = job.load(src, slot=0)
        for dst in outs:
            job.store(dst, slot=0, producer=load)
        held = src.limb_addr(3) + 4 * N
        case.hold_r(held, STORES_HOLD)
        transfer_job(case.queue(1, dr_size_log=2, cr_size_log=2), case.limbs(LOG_N, mods[:2]),
                     case.out_limbs(LOG_N, mods[:2]))
        case.program = third_store_program(outs[:2], held)
        case.timeout = 300_000

    elif variant == "retire_wait_wdog":
        # the B of the first completion record is held three budgets long, so
        # the second and third jobs wait to retire long after they completed
        mods = moduli(case, 3)
        queue = case.queue(0, dr_size_log=2, cr_size_log=2)
        for mod in mods:
            transfer_job(queue, case.limbs(LOG_N, [mod]), case.out_limbs(LOG_N, [mod]),
                         wdog_budget=SMALL_BUDGET)
        case.hold_b(queue.cr_base, RECORD_B_HOLD)

    elif variant == "const_shared":
        # three jobs in each of two queues, one with a VMU_MULC step and one
        # with a BCU_RESCALE step, whose constant blocks share the context
        mods = moduli(case, 4)
        vector = case.queue(0, dr_size_log=2, cr_size_log=2)
        conversion = case.queue(1, dr_size_log=2, cr_size_log=2)
        for number in range(3):
            pair = mods[number:number + 2]
            src = case.limbs(LOG_N, pair)
            block = vmu.const_block(case, pair, LOG_N)
            dst = case.out_limbs(LOG_N, pair)
            job = vector.job(log_n=LOG_N, region_slots=4, window=Case.window_of(dst))
            load = job.load(src, slot=0)
            step = vmu.mulc(job, block, 0, 2, producer=load)
            job.store(dst, slot=2, producer=step)

            src = case.limbs(LOG_N, pair)
            qs = [case.moduli[index].q for index in pair]
            addr = bcu.place_block(case, bcu.rescale_constants(qs), pair[0], LOG_N)
            dst = case.out_limbs(LOG_N, pair[:1])
            job = conversion.job(log_n=LOG_N, region_slots=3, window=Case.window_of(dst))
            load = job.load(src, slot=0)
            step = bcu.add(job, spec.OP_BCU_RESCALE, 2, pair[0], 0, 2, addr, producer=load,
                           sync_whole=True)
            job.store(dst, slot=2, producer=step)

    else:
        raise ValueError("unknown variant %s" % variant)
    return case
