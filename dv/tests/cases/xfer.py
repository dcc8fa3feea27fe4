# =============================================================================
# xfer.py : transfer beat waits beside each compute unit
# =============================================================================

from vzmodel import Case
from vzmodel import aut
from vzmodel import bcu
from vzmodel import emit
from vzmodel import spec
from vzmodel import vmu
from vzmodel.arith import ntt_primes

LOG_N = 12
N = 1 << LOG_N

# the specification's smallest budget beside forms that fill both sides, for
# LOAD steps of at most four limbs
LONGEST_LATENCY      = 200
BUDGET_MARGIN        = 256
STORE_WORDS_OPEN     = 2048
TRAILER_WORDS        = 16
LOAD_WORDS_IN_FLIGHT = 65536
LOAD_STEP_LIMBS      = 4

# scratchpad compute clients and the testbench's unit probes
CLIENT_VMU = 1
CLIENT_AUT = 2
CLIENT_BCU = 3
PROBE_AUT  = 0
PROBE_BCU  = 1
NO_WATCH   = 0

# the compute step still reads rows when the last transfer job completes
ACTIVE_WITHIN = 64

# transfer queues beside the compute job, two LOAD and STORE jobs each, one
# after the other so that no more than two LOAD steps share the read ports
TRANSFER_QUEUES = (1, 2)
TRANSFER_JOBS   = 2
TRANSFER_LIMBS  = 3

# Longest wait of a transfer beat in unblocked cycles, from the arbitration
# rules of the scratchpad section of the architecture.
#
# Beside requests that fill their side (the AUT, the VMU reads) the side
# yields once a group has aged SpadYieldAfter (7) cycles, and every compute
# request on an aged group is then held, so the beat that aged the group
# takes it in the first yielded cycle. With only full-side forms a group
# cannot age during a yield, so the wait is 7 cycles, as the Interface
# Datasheet states for a full-side form.
#
# Beside requests that do not fill their side (the BCU, the VMU half-row
# writes) the group ages in the same way and the side yields at age 7, with
# the request on the aged group held. A group can reach age 7 in the last
# cycle of a yield that ran out after SpadYieldTurns (4) cycles, and a yield
# that ran out is followed by one unyielded cycle, in which the group is lost
# once more. The next cycle yields again, so the wait is at most
# SpadYieldAfter + 1 = 8 cycles.
YIELD_AFTER   = 7
FULL_SIDE     = YIELD_AFTER
PARTIAL_SIDE  = YIELD_AFTER + 1

# BCU_EXT of six sources into sixteen targets, 96 limb products
BCU_SOURCES = 6
BCU_TARGETS = 16

# sixteen limbs squared in place ten times by VMU_MUL
VMU_LIMBS = 16
VMU_STEPS = 10

# two jobs of twelve limbs, each permuted eleven times by AUT between two
# slot ranges, so that the unit outlasts the transfer jobs beside its yields
AUT_JOBS  = 2
AUT_LIMBS = 12
AUT_STEPS = 11


def stated_budget(log_n, load_limbs):
    n = 1 << log_n
    load_words = min(load_limbs * (n + TRAILER_WORDS), LOAD_WORDS_IN_FLIGHT)
    return max(n + STORE_WORDS_OPEN, load_words) // 16 + LONGEST_LATENCY + BUDGET_MARGIN


def moduli(case, count):
    for index, q in enumerate(ntt_primes(LOG_N, count, skip=1)):
        case.modulus(index, q, choice=2 * (index % 8) + 1)
    return list(range(count))


def load_in_steps(job, src, slot):
    """LOAD steps of at most four limbs each; returns the last step."""
    step = None
    for first in range(0, src.count, LOAD_STEP_LIMBS):
        count = min(LOAD_STEP_LIMBS, src.count - first)
        step = job.load(src, slot=slot + first, first=first, count=count)
    return step


# -----------------------------------------------------------------------------
# Compute jobs
# -----------------------------------------------------------------------------

def bcu_job(case, queue):
    """LOAD of the sources, BCU_EXT into the targets and STORE of the results.
    Sources use moduli 0..S-1 and targets S..S+T-1."""
    primes = [case.moduli[index].q for index in range(BCU_SOURCES + BCU_TARGETS)]
    src_mods = list(range(BCU_SOURCES))
    dst_mods = list(range(BCU_SOURCES, BCU_SOURCES + BCU_TARGETS))
    src = case.limbs(LOG_N, src_mods)
    dst = case.out_limbs(LOG_N, dst_mods)
    consts = bcu.ext_constants(primes[:BCU_SOURCES], primes[BCU_SOURCES:])
    addr = bcu.place_block(case, consts, BCU_SOURCES, LOG_N)
    job = queue.job(log_n=LOG_N, region_slots=2 * BCU_SOURCES + BCU_TARGETS,
                    window=Case.window_of(dst))
    load = load_in_steps(job, src, 0)
    ext = bcu.add(job, spec.OP_BCU_EXT, BCU_TARGETS, BCU_SOURCES, 0, BCU_SOURCES, addr,
                  slot_tmp=BCU_SOURCES + BCU_TARGETS, src_count=BCU_SOURCES, src_mod=0,
                  producer=load, sync_whole=True, barrier=True)
    job.store(dst, slot=BCU_SOURCES, producer=ext)
    return src


def vmu_job(case, queue):
    """LOAD of sixteen limbs, VMU_MUL of them by themselves into a second range,
    then in place, and STORE of the result."""
    mods = list(range(VMU_LIMBS))
    src = case.limbs(LOG_N, mods)
    dst = case.out_limbs(LOG_N, mods)
    job = queue.job(log_n=LOG_N, region_slots=2 * VMU_LIMBS, window=Case.window_of(dst))
    load_in_steps(job, src, 0)
    step = vmu.mul(job, VMU_LIMBS, 0, 0, 0, VMU_LIMBS, barrier=True)
    for _ in range(VMU_STEPS - 1):
        step = vmu.mul(job, VMU_LIMBS, 0, VMU_LIMBS, VMU_LIMBS, VMU_LIMBS, producer=step)
    job.store(dst, slot=VMU_LIMBS, producer=step)
    return src


def aut_job(case, queue):
    """LOAD of sixteen limbs, AUT steps back and forth between two slot ranges
    with K = 2N - 1, and STORE of the last result."""
    mods = list(range(AUT_LIMBS))
    src = case.limbs(LOG_N, mods)
    dst = case.out_limbs(LOG_N, mods)
    job = queue.job(log_n=LOG_N, region_slots=2 * AUT_LIMBS, window=Case.window_of(dst))
    load_in_steps(job, src, 0)
    step = None
    for number in range(AUT_STEPS):
        slot_in, slot_out = (0, AUT_LIMBS) if number % 2 == 0 else (AUT_LIMBS, 0)
        if step is None:
            step = aut.add(job, AUT_LIMBS, 0, slot_in, slot_out, 2 * N - 1, barrier=True)
        else:
            step = aut.add(job, AUT_LIMBS, 0, slot_in, slot_out, 2 * N - 1, producer=step)
    job.store(dst, slot=0 if AUT_STEPS % 2 == 0 else AUT_LIMBS, producer=step)
    return src


def aut_jobs(case, queue):
    """Several AUT jobs in one queue; returns the sources of the first."""
    sources = [aut_job(case, queue) for _ in range(AUT_JOBS)]
    return sources[0]


# -----------------------------------------------------------------------------
# Host program
# -----------------------------------------------------------------------------

def beside_program(src, client, probe, bounds):
    """The transfer queues are rung once the compute unit runs. Their jobs
    complete ahead of the last compute job, and the longest beat waits seen
    while it ran are checked against the bounds."""

    def program(script, case, out):
        last = case.queues[0].tail - 1
        emit.setup(script, case)
        script.add("doorbell", 0, case.queues[0].tail, 0)
        script.add("wait_r", src.limb_addr(src.count - 1) + 4 * src.n)
        if probe is None:
            script.add("wait_lanes")
        else:
            script.add("unit_wait", probe)
        script.add("unit_arm", client, NO_WATCH)
        for qid in TRANSFER_QUEUES:
            script.add("doorbell", qid, TRANSFER_JOBS, qid)
        for qid in TRANSFER_QUEUES:
            script.add("span", qid, qid, TRANSFER_JOBS - 1, case.queues[qid].dr_base)
        if probe is not None:
            script.add("unit_active", probe, ACTIVE_WITHIN)
        for qid in TRANSFER_QUEUES:
            script.add("cpl_first", qid, TRANSFER_JOBS - 1, 0, last)
        script.add("cpl")
        script.add("waits_max", *bounds)
        emit.finish(script, case, out)

    return program


# -----------------------------------------------------------------------------
# Cases
# -----------------------------------------------------------------------------

def build(variant, seed):
    case = Case("xfer:%s" % variant, seed)
    queue = case.queue(0, dr_size_log=1, cr_size_log=1)

    if variant == "group_hold_bcu":
        # the BCU reads and writes 64 banks, never a whole side
        moduli(case, BCU_SOURCES + BCU_TARGETS)
        src = bcu_job(case, queue)
        client, probe, bounds = CLIENT_BCU, PROBE_BCU, (PARTIAL_SIDE, PARTIAL_SIDE)
    elif variant == "group_hold_vmu":
        # VMU_MUL reads whole rows and writes half rows of 64 banks
        moduli(case, VMU_LIMBS)
        src = vmu_job(case, queue)
        client, probe, bounds = CLIENT_VMU, None, (FULL_SIDE, PARTIAL_SIDE)
    elif variant == "group_hold_aut":
        # the AUT reads and writes whole rows on both sides
        moduli(case, AUT_LIMBS)
        src = aut_jobs(case, queue)
        client, probe, bounds = CLIENT_AUT, PROBE_AUT, (FULL_SIDE, FULL_SIDE)
    else:
        raise ValueError("unknown variant %s" % variant)

    budget = stated_budget(LOG_N, LOAD_STEP_LIMBS)
    case.registers.append((spec.REG_WDOG_DEFAULT, budget))
    mods = list(range(TRANSFER_LIMBS))
    for qid in TRANSFER_QUEUES:
        other = case.queue(qid, dr_size_log=2, cr_size_log=2)
        for number in range(TRANSFER_JOBS):
            limbs = case.limbs(LOG_N, mods)
            dst = case.out_limbs(LOG_N, mods)
            job = other.job(log_n=LOG_N, region_slots=TRANSFER_LIMBS, window=Case.window_of(dst),
                            wait_prev=number > 0)
            load = job.load(limbs, slot=0)
            job.store(dst, slot=0, producer=load)
    case.program = beside_program(src, client, probe, bounds)
    case.timeout = 400_000
    case.notes.append("default budget %d cycles, wait bounds %d and %d cycles"
                      % (budget, bounds[0], bounds[1]))
    return case
