# =============================================================================
# sharing.py : rings, regions and queue order shared between jobs
# =============================================================================

from vzmodel import Case
from vzmodel import emit
from vzmodel import spec
from vzmodel import vmu
from vzmodel.engine import Abort

LOG_N = 12
N = 1 << LOG_N

# whole reduced scratchpad in slots of N words
WHOLE = spec.spad_words(spec.SIM_SPAD_ROWS) // N

# late read of the faulting job, and the hold of its completion record's B
EARLY_HOLD = 2500
RECORD_HOLD = 6000
OTHER_WAIT = 5000

# late read past the drain timeout, and the later owner's own held read
DRAIN_TIMEOUT = 1000
LATE_READ = 5000
OWNER_HOLD = 7000
OWNER_BUDGET = 0x40000

# read of the long job ahead of a WAIT_PREV job
LONG_HOLD = 5000


# -----------------------------------------------------------------------------
# Jobs
# -----------------------------------------------------------------------------

def transfer_job(queue, src, dst, sync_whole=False, **kwargs):
    job = queue.job(log_n=LOG_N, region_slots=src.count, window=Case.window_of(dst), **kwargs)
    load = job.load(src, slot=0)
    job.store(dst, slot=0, producer=load, sync_whole=sync_whole)
    return job


def faulting_job(case, queue, src):
    """LOAD of every limb into a region of the whole scratchpad and a STORE that
    waits for all of them, so the job writes nothing before its fault. The
    trailer of the last limb answers SLVERR."""
    job = transfer_job(queue, src, case.out_limbs(LOG_N, src.mods), sync_whole=True)
    job.region_slots = WHOLE
    case.read_error(src.limb_addr(src.count - 1) + 4 * N, spec.RESP_SLVERR, 1)
    return job


# -----------------------------------------------------------------------------
# Host programs
# -----------------------------------------------------------------------------

def start_in_order(script, first_read):
    """Queue 1 is rung once the job of queue 0 reads, so that job holds the
    whole scratchpad first."""
    script.add("doorbell", 0, 1, 0)
    script.add("wait_r", first_read)
    script.add("doorbell", 1, 1, 1)


def early_free_program(src, late, record, other_dst):
    """The job of queue 1 starts only after the faulted job's late burst has
    returned. The fault record is in its queue while the B of the faulted
    job's completion record is withheld, and the job of queue 1 runs to
    retirement meanwhile."""

    def program(script, case, out):
        emit.setup(script, case)
        start_in_order(script, src.limb_addr(0))
        script.add("wait_r", late)
        script.add("aw_absent", other_dst.limb_addr(0))
        script.add("wait_held", record)
        script.rd(spec.REG_FAULT_COUNT, 1, 0x3F)
        script.add("pollt", spec.queue_reg(1, spec.Q_CR_TAIL), 1, 0xFFFF, OTHER_WAIT)
        script.add("bheld", record)
        script.rd(spec.queue_reg(0, spec.Q_CR_TAIL), 0, 0xFFFF)
        emit.finish(script, case, out)

    return program


def late_read_program(src, late, owner_src, owner_dst):
    """The later owner has loaded its limbs before the faulted job's withheld
    burst returns, and stores them only after it has returned."""

    def program(script, case, out):
        emit.setup(script, case)
        start_in_order(script, src.limb_addr(0))
        script.poll(spec.queue_reg(0, spec.Q_CR_TAIL), 1, 0xFFFF)
        script.rd(spec.REG_STATUS, 1 << 16, 0x3F << 16)
        script.add("wait_r", owner_src.limb_addr(owner_src.count - 1) + 4 * N)
        script.add("idle", 400)
        script.add("r_held", late)
        script.add("wait_r", late)
        script.add("aw_absent", owner_dst.limb_addr(0))
        emit.finish(script, case, out)

    return program


def held_back_program(long_queue, other_queue, short_dst):
    """When the long job retires, the short job behind the WAIT_PREV job has not
    stored yet, and the other queue has retired its job first."""

    def program(script, case, out):
        emit.setup(script, case)
        emit.doorbells(script, case)
        script.add("wait_cpl", long_queue, 0)
        script.add("aw_absent", short_dst.limb_addr(0))
        script.add("cpl_first", other_queue, 0, long_queue, 0)
        script.add("cpl_first", other_queue, 0, long_queue, 2)
        script.add("cpl_first", long_queue, 1, long_queue, 2)
        emit.finish(script, case, out)

    return program


# -----------------------------------------------------------------------------
# Cases
# -----------------------------------------------------------------------------

def build(variant, seed):
    case = Case("sharing:%s" % variant, seed)

    if variant == "ring_overlap":
        # The first job loads a limb that software placed in unused entries of
        # its own descriptor ring and stores it over the whole completion ring,
        # trailer just past it. The second and third jobs, rung later, are
        # fetched while that traffic runs and read a constant block and key
        # material from the descriptor ring. Every record lands inside the
        # first job's window.
        mods = case.ntt_moduli(LOG_N, 3)
        queue = case.queue(0, dr_size_log=6, cr_size_log=8)
        src = case.limbs(LOG_N, mods[:1], addr=queue.dr_base + 4 * spec.BURST_BYTES)
        dst = case.out_limbs(LOG_N, mods[:1], addr=queue.cr_base)
        transfer_job(queue, src, dst)

        block = vmu.const_block(case, mods[1:2], LOG_N,
                                addr=queue.dr_base + 24 * spec.BURST_BYTES)
        src = case.limbs(LOG_N, mods[1:2])
        dst = case.out_limbs(LOG_N, mods[1:2])
        job = queue.job(log_n=LOG_N, region_slots=2, window=Case.window_of(dst))
        load = job.load(src, slot=0)
        step = vmu.mulc(job, block, 0, 1, producer=load)
        job.store(dst, slot=1, producer=step)

        keys = vmu.key_material(case, LOG_N, mods[2:], 1,
                                addr=queue.dr_base + 28 * spec.BURST_BYTES)
        src = case.limbs(LOG_N, mods[2:])
        out = case.out_limbs(LOG_N, mods[2:])
        out2 = case.out_limbs(LOG_N, mods[2:])
        job = queue.job(log_n=LOG_N, region_slots=4, window=Case.window_of(out, out2))
        job.load(src, slot=0)
        vmu.mac_key(job, keys, 0, 1, 2, 3, 1, barrier=True)
        job.store(out, slot=1, barrier=True)
        job.store(out2, slot=2, barrier=True)
        queue.doorbells = [(1, 0), (3, 300)]

    elif variant == "fault_free_early":
        # RETRY_LIMIT 0: the first job faults on a trailer SLVERR once a
        # withheld burst of it has returned. Its region is the whole
        # scratchpad, so the job of queue 1 runs only once that region is free.
        case.retry_limit = 0
        case.write_retry_limit = True
        mods = case.ntt_moduli(LOG_N, 4)
        src = case.limbs(LOG_N, mods)
        queue = case.queue(0, dr_size_log=2, cr_size_log=2)
        faulting_job(case, queue, src)
        case.hold_r(src.limb_addr(2), EARLY_HOLD)
        case.hold_b(queue.cr_base, RECORD_HOLD)
        other_dst = case.out_limbs(LOG_N, mods)
        later = transfer_job(case.queue(1, dr_size_log=2, cr_size_log=2), case.limbs(LOG_N, mods),
                             other_dst, sync_whole=True)
        later.region_slots = WHOLE
        case.program = early_free_program(src, src.limb_addr(2), queue.cr_base, other_dst)
        case.timeout = 300_000

    elif variant == "fault_late_read":
        # The first job faults on the drain timeout with the first burst of
        # limb 1 withheld. The job of queue 1 takes the same whole-scratchpad
        # region, loads slots 0 to 3, and stores them only after its own held
        # LOAD of slot 4 has finished, which is after the late burst returned.
        case.registers = [(spec.REG_DRAIN_TIMEOUT, DRAIN_TIMEOUT)]
        case.retry_limit = 0
        case.write_retry_limit = True
        mods = case.ntt_moduli(LOG_N, 5)
        src = case.limbs(LOG_N, mods[:4])
        victim = faulting_job(case, case.queue(0, dr_size_log=2, cr_size_log=2), src)
        late = src.limb_addr(1)
        case.hold_r(late, LATE_READ)
        victim.forced_abort = Abort(spec.CAUSE_DRAIN_TIMEOUT, final=True,
                                    reason=spec.CAUSE_READ_SLVERR)

        owner_src = case.limbs(LOG_N, mods[:4])
        held_src = case.limbs(LOG_N, mods[4:])
        owner_dst = case.out_limbs(LOG_N, mods[:4])
        held_dst = case.out_limbs(LOG_N, mods[4:])
        owner = case.queue(1, dr_size_log=2, cr_size_log=2).job(
            log_n=LOG_N, region_slots=WHOLE, wdog_budget=OWNER_BUDGET,
            window=Case.window_of(owner_dst, held_dst))
        owner.load(owner_src, slot=0)
        held = owner.load(held_src, slot=4)
        owner.store(owner_dst, slot=0, barrier=True)
        owner.store(held_dst, slot=4, producer=held)
        case.hold_r(held_src.limb_addr(0), OWNER_HOLD)
        case.program = late_read_program(src, late, owner_src, owner_dst)
        case.idle_wait = 20000
        case.timeout = 300_000

    elif variant == "wait_prev_holds":
        # Queue 3 holds a long job whose LOAD burst is withheld, a WAIT_PREV
        # job and a short job, and queue 9 holds another short job.
        mods = case.ntt_moduli(LOG_N, 4)
        queue = case.queue(3, dr_size_log=2, cr_size_log=2)
        long_src = case.limbs(LOG_N, mods[:1])
        transfer_job(queue, long_src, case.out_limbs(LOG_N, mods[:1]))
        case.hold_r(long_src.limb_addr(0), LONG_HOLD)
        transfer_job(queue, case.limbs(LOG_N, mods[1:2]), case.out_limbs(LOG_N, mods[1:2]),
                     wait_prev=True)
        short_dst = case.out_limbs(LOG_N, mods[2:3])
        transfer_job(queue, case.limbs(LOG_N, mods[2:3]), short_dst)
        transfer_job(case.queue(9, dr_size_log=2, cr_size_log=2), case.limbs(LOG_N, mods[3:]),
                     case.out_limbs(LOG_N, mods[3:]))
        case.program = held_back_program(3, 9, short_dst)
        case.timeout = 300_000

    else:
        raise ValueError("unknown variant %s" % variant)
    return case
