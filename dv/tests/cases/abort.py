# =============================================================================
# abort.py : abort bound with ready held low and under an error flood
# =============================================================================

from vzmodel import Case
from vzmodel import emit
from vzmodel import spec
from vzmodel.arith import ntt_primes
from vzmodel.engine import Abort

def transfer_job(queue, src, dst, log_n=12):
    """LOAD of every limb of src and a STORE chained on it limb by limb."""
    job = queue.job(log_n=log_n, region_slots=src.count, window=Case.window_of(dst))
    load = job.load(src, slot=0)
    job.store(dst, slot=0, producer=load)
    return job


def ready_low_program(src, dst):
    """DR-12: the read error arrives while ARREADY and AWREADY are low."""

    def program(script, case, out):
        emit.setup(script, case)
        script.add("watch", 0, src.addr, src.end, dst.addr, dst.end)
        emit.doorbells(script, case)
        script.add("wait_err", 0)
        script.add("cpl")
        script.add("abort_check", 0)
        emit.finish(script, case, out)

    return program


def flood_program(flood_src, flood_dst, ntt_src, ntt_dst):
    """DR-13: queue 1's job transforms limb 0 while its LOAD still streams;
    queue 0 starts, and once its first DECERR is back the transforming job's
    butterfly is forced."""

    def program(script, case, out):
        emit.setup(script, case)
        script.add("watch", 0, flood_src.addr, flood_src.end, flood_dst.addr, flood_dst.end)
        script.add("watch", 1, ntt_src.addr, ntt_src.end, ntt_dst.addr, ntt_dst.end)
        script.add("doorbell", 1, 1, 1)
        script.add("wait_r", ntt_src.limb_addr(0) + 4 * ntt_src.n)
        script.add("wait_bfly")
        script.add("doorbell", 0, 1, 0)
        script.add("wait_err", 0)
        script.add("force_bfly", 20, 1)
        script.add("cpl")
        script.add("abort_check", 0)
        script.add("abort_check", 1)
        emit.finish(script, case, out)

    return program


def build(variant, seed):
    case = Case("abort:%s" % variant, seed)
    # every first abort is final, so no later attempt reads or writes again
    case.retry_limit = 0
    case.write_retry_limit = True

    if variant == "ready_low":
        for index, q in enumerate(ntt_primes(12, 8)):
            case.modulus(index, q)
        queue = case.queue(0, dr_size_log=2, cr_size_log=2)
        mods = list(range(8))
        src = case.limbs(12, mods)
        dst = case.out_limbs(12, mods)
        transfer_job(queue, src, dst)
        burst = src.limb_addr(5) + 3 * spec.BURST_BYTES
        case.ready_hold(burst, 1500)
        case.read_error(burst + 2 * spec.BEAT_BYTES, spec.RESP_SLVERR, 1)
        case.program = ready_low_program(src, dst)

    elif variant == "decerr_flood":
        for index, q in enumerate(ntt_primes(13, 16)):
            case.modulus(index, q)
        case.read_latency = (100, 200)
        flood_queue = case.queue(0, dr_size_log=2, cr_size_log=2)
        mods = list(range(8))
        flood_src = case.limbs(12, mods)
        flood_dst = case.out_limbs(12, mods)
        transfer_job(flood_queue, flood_src, flood_dst)
        case.read_error_range(flood_src.addr, flood_src.end, spec.RESP_DECERR, 0)

        # sixteen limbs loaded, the first four transformed and stored, so the
        # LOAD still presents reads when the transform is hit
        ntt_queue = case.queue(1, dr_size_log=2, cr_size_log=2)
        ntt_src = case.limbs(13, list(range(16)))
        ntt_dst = case.out_limbs(13, list(range(4)))
        victim = ntt_queue.job(log_n=13, region_slots=24, window=Case.window_of(ntt_dst))
        load = victim.load(ntt_src, slot=0)
        transform = victim.ntt(4, 0, 0, 16, 20, producer=load)
        victim.store(ntt_dst, slot=16, producer=transform)
        # the limb that the force hits depends on timing
        victim.forced_abort = Abort(spec.CAUSE_RESIDUE, 1, None, unit=spec.UNIT_NTT)
        case.program = flood_program(flood_src, flood_dst, ntt_src, ntt_dst)

    else:
        raise ValueError("unknown variant %s" % variant)
    return case
