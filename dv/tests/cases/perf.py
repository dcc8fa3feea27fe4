# =============================================================================
# perf.py : NTT throughput alone and beside transfers of another job
# =============================================================================

from vzmodel import Case
from vzmodel import emit
from vzmodel import spec
from vzmodel.arith import ntt_primes

LOG_N = 13
NTT_LIMBS = 4
GROUP = 10
MIN_PERCENT = 90
NTT_QUEUE = 0
OTHER_QUEUE = 1
HOLD_QUEUE = 2
OTHER_WATCH = 0
# pages of the other job's region, and of the placeholder that takes them
HELD_PAGES = 40


def ntt_only_job(queue, number):
    """Forward then inverse NTT of four limbs, with no transfer of its own.

    The region is never loaded, so the transforms run on the zeros of the clear
    sweep (pages no earlier job wrote, or that held zeros already)."""
    count = NTT_LIMBS
    job = queue.job(tag=0xB000_0000 | number, log_n=LOG_N, region_slots=3 * count)
    job.fresh_region = True
    forward = job.ntt(count, 0, 0, count, 2 * count)
    job.ntt(count, 0, count, 0, 2 * count, inverse=True, producer=forward, sync_whole=True)
    return job


def butterflies():
    n = 1 << LOG_N
    return 2 * NTT_LIMBS * (n // 2) * LOG_N


def load_store_job(queue, src, dst, pairs):
    """LOAD and chained STORE pairs on two alternating slot groups, so a LOAD
    and a STORE run at all times; a LOAD waits for the STORE that last read
    its slots."""
    job = queue.job(log_n=LOG_N, region_slots=2 * GROUP, window=Case.window_of(dst))
    stores = []
    for pair in range(pairs):
        slot = (pair % 2) * GROUP
        earlier = stores[pair - 2] if pair >= 2 else None
        load = job.load(src, slot=slot, producer=earlier, sync_whole=earlier is not None)
        stores.append(job.store(dst, slot=slot, producer=load))
    return job


def store_only_job(queue, src, dst, count):
    """One LOAD, then STOREs of the same slots, so only STOREs run later on.
    The region is as large as the LOAD and STORE job's, so the NTT job's
    region follows at the same page."""
    job = queue.job(log_n=LOG_N, region_slots=2 * GROUP, window=Case.window_of(dst))
    load = job.load(src, slot=0)
    for _ in range(count):
        job.store(dst, slot=0, producer=load, sync_whole=True)
    return job


def placeholder_job(case, queue):
    """A job that holds the first 40 pages with next to no traffic: its one
    STORE waits for a B that the testbench withholds until the NTT job's
    second run has completed."""
    src = case.limbs(12, [0])
    dst = case.out_limbs(12, [0])
    job = queue.job(log_n=12, region_slots=HELD_PAGES, window=Case.window_of(dst))
    load = job.load(src, slot=0)
    job.store(dst, slot=0, producer=load)
    trailer = dst.addr + 4 * (1 << 12)
    case.hold_b_until_cpl(trailer, NTT_QUEUE, 1, 10)
    return trailer


def rate_program(dst, need_reads, held):
    """Host program: the NTT job alone at page 0, alone again behind the
    placeholder (the pages it takes beside the other job), then beside the
    other job once that job's STORE runs."""

    def program(script, case, out):
        other = case.queues[OTHER_QUEUE]
        ring = case.queues[NTT_QUEUE].dr_base
        emit.setup(script, case)
        script.add("watch", OTHER_WATCH, *other_ranges(other), dst.addr, dst.end)

        script.comment("NTT job alone, region at page 0")
        script.add("doorbell", NTT_QUEUE, 1, 0)
        script.add("span", 0, NTT_QUEUE, 0, ring)

        script.comment("NTT job alone, region after the placeholder's")
        script.add("doorbell", HOLD_QUEUE, 1, 1)
        script.add("wait_held", held)
        script.add("doorbell", NTT_QUEUE, 2, 1)
        script.add("span", 1, NTT_QUEUE, 1, ring + spec.BURST_BYTES)
        script.add("wait_cpl", HOLD_QUEUE, 0)

        script.comment("the same NTT job beside the other job")
        script.add("doorbell", OTHER_QUEUE, 1, 2)
        script.add("wait_aw", dst.addr)
        script.add("idle", 100)
        script.add("watch_snap", OTHER_WATCH)
        script.add("ntt_arm", OTHER_WATCH)
        script.add("doorbell", NTT_QUEUE, 3, 2)
        script.add("span", 2, NTT_QUEUE, 2, ring + 2 * spec.BURST_BYTES)
        script.add("watch_show", OTHER_WATCH, 1 if need_reads else 0)
        script.add("ntt_waits")
        script.rd(spec.queue_reg(OTHER_QUEUE, spec.Q_CR_TAIL), 0, 0xFFFF)
        script.add("rate", 1, 2, MIN_PERCENT, butterflies())
        emit.finish(script, case, out)

    return program


def other_ranges(queue):
    """Read extent of the other job's LOADs."""
    record = queue.jobs[0].steps[0]
    base = record[12] | (record[13] << 32)
    return base, base + record[14] * 1024


# -----------------------------------------------------------------------------
# Resident limbs at 2^16
# -----------------------------------------------------------------------------

BIG_LOG_N = 16
BIG_LIMBS = 24
BIG_QUEUE = 0
SIDE_QUEUE = 1
SIDE_WATCH = 0
# the other job's LOAD and STORE pairs: limbs per slot group, pairs per job
SIDE_GROUP = 8
SIDE_PAIRS = 7


def resident_job(queue, src, back, spectrum=None):
    """LOAD of every limb, forward NTT in place, inverse NTT in place and
    STORE of the result. With a spectrum, the forward result is stored too,
    chained limb by limb. Without one, the last STORE waits for the whole
    inverse step, so no STORE of this job holds the store engine while the
    transforms run beside the other job."""
    count = src.count
    sets = [back] + ([spectrum] if spectrum else [])
    job = queue.job(log_n=src.log_n, region_slots=2 * count, window=Case.window_of(*sets),
                    wdog_budget=1 << 24)
    load = job.load(src, slot=0)
    forward = job.ntt(count, src.mods[0], 0, 0, count, producer=load)
    if spectrum:
        stored = job.store(spectrum, slot=0, producer=forward)
        inverse = job.ntt(count, src.mods[0], 0, 0, count, inverse=True, producer=stored)
        job.store(back, slot=0, producer=inverse)
    else:
        inverse = job.ntt(count, src.mods[0], 0, 0, count, inverse=True, producer=forward)
        job.store(back, slot=0, producer=inverse, sync_whole=True)
    return job


def resident_butterflies(log_n, count):
    return 2 * count * (1 << (log_n - 1)) * log_n


def resident_program(src, side_jobs, side_dst):
    """Host program: the other queue's jobs first, once its STORE runs the
    resident job, then the NTT rate over the window of its transforms."""

    def program(script, case, out):
        ring = case.queues[BIG_QUEUE].dr_base
        emit.setup(script, case)
        if side_jobs:
            side = case.queues[SIDE_QUEUE]
            script.add("watch", SIDE_WATCH, *other_ranges(side), side_dst.addr, side_dst.end)
            script.comment("the other job's LOADs and STOREs")
            script.add("doorbell", SIDE_QUEUE, side_jobs, 1)
            script.add("wait_aw", side_dst.addr)
        script.comment("%d resident limbs at 2^%d" % (src.count, src.log_n))
        script.add("ntt_arm", SIDE_WATCH)
        script.add("doorbell", BIG_QUEUE, 1, 0)
        script.add("span", 0, BIG_QUEUE, 0, ring)
        script.add("ntt_rate", resident_butterflies(src.log_n, src.count), MIN_PERCENT)
        emit.finish(script, case, out)

    return program


def build_resident(variant, seed):
    full = variant.startswith("ntt24")
    count = BIG_LIMBS if full else 2
    case = Case("perf:%s" % variant, seed,
                spad_rows=spec.FULL_SPAD_ROWS if full else spec.SIM_SPAD_ROWS)
    for index, q in enumerate(ntt_primes(BIG_LOG_N, count)):
        case.modulus(index, q)
    case.backpressure = (0, 0, 0, 0, 0)
    case.read_latency = (20, 80)
    case.write_latency = (10, 40)
    case.idle_wait = 20000

    mods = list(range(count))
    src = case.limbs(BIG_LOG_N, mods)
    spectrum = None if variant == "ntt24_load_store" else case.out_limbs(BIG_LOG_N, mods)
    back = case.out_limbs(BIG_LOG_N, mods)
    resident_job(case.queue(BIG_QUEUE, dr_size_log=1, cr_size_log=1), src, back, spectrum)
    case.notes.append("the last STORE area must equal the input limbs")

    side_jobs = 0
    side_dst = None
    if variant == "ntt24_load_store":
        # DR-14: another job's LOAD and STORE beside the transforms, in the
        # quarter of the scratchpad the resident job leaves
        side_jobs = 6
        side_mods = [index % count for index in range(SIDE_GROUP)]
        side_src = case.limbs(BIG_LOG_N, side_mods)
        side_dst = case.out_limbs(BIG_LOG_N, side_mods)
        side = case.queue(SIDE_QUEUE, dr_size_log=3, cr_size_log=3)
        for _ in range(side_jobs):
            side_job(side, side_src, side_dst)
        case.timeout = 3_000_000
    elif variant not in ("ntt24", "ntt16"):
        raise ValueError("unknown variant %s" % variant)
    else:
        case.timeout = 1_500_000 if full else 200_000
    case.program = resident_program(src, side_jobs, side_dst)
    return case


def side_job(queue, src, dst):
    """LOAD and chained STORE pairs on two alternating slot groups."""
    # one job at a time, so the resident job finds its region free
    job = queue.job(log_n=src.log_n, region_slots=2 * SIDE_GROUP, window=Case.window_of(dst),
                    wait_prev=bool(queue.jobs))
    stores = []
    for pair in range(SIDE_PAIRS):
        slot = (pair % 2) * SIDE_GROUP
        earlier = stores[pair - 2] if pair >= 2 else None
        load = job.load(src, slot=slot, producer=earlier, sync_whole=earlier is not None)
        stores.append(job.store(dst, slot=slot, producer=load))
    return job


def build(variant, seed):
    if variant.startswith("ntt24") or variant == "ntt16":
        return build_resident(variant, seed)
    case = Case("perf:%s" % variant, seed)
    for index, q in enumerate(ntt_primes(LOG_N, GROUP)):
        case.modulus(index, q)
    # transfers as fast as the stand-in allows
    case.backpressure = (0, 0, 0, 0, 0)
    case.read_latency = (20, 80)
    case.write_latency = (10, 40)
    case.timeout = 400_000

    ntt_queue = case.queue(NTT_QUEUE, dr_size_log=2, cr_size_log=2)
    for number in range(3):
        ntt_only_job(ntt_queue, number)
    held = placeholder_job(case, case.queue(HOLD_QUEUE, dr_size_log=1, cr_size_log=1))

    other = case.queue(OTHER_QUEUE, dr_size_log=2, cr_size_log=2)
    src = case.limbs(LOG_N, list(range(GROUP)))
    dst = case.out_limbs(LOG_N, list(range(GROUP)))

    if variant == "ntt_load_store":
        # DR-2: a LOAD and a STORE of another job beside the NTT
        load_store_job(other, src, dst, 7)
        case.program = rate_program(dst, True, held)

    elif variant == "ntt_store":
        # an NTT beside the STOREs of another job
        store_only_job(other, src, dst, 14)
        case.program = rate_program(dst, False, held)

    else:
        raise ValueError("unknown variant %s" % variant)
    return case
