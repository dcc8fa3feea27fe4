# =============================================================================
# reset.py : resets in mid-traffic and APB accesses around them
# =============================================================================

from vzmodel import Case
from vzmodel import emit
from vzmodel import spec
from vzmodel.arith import ntt_primes


def ntt_job(queue, src, dst, log_n=12):
    count = src.count
    job = queue.job(log_n=log_n, region_slots=3 * count, window=Case.window_of(dst))
    load = job.load(src, slot=0)
    transform = job.ntt(count, src.mods[0], 0, count, 2 * count, producer=load)
    job.store(dst, slot=count, producer=transform)
    return job


def reset_program(script, case, out):
    # an APB read that starts while the internal reset is asserted
    script.add("rd_in_reset", 8, spec.REG_ID, spec.ID_VALUE, spec.WORD_MASK)

    # first pass, cut by a reset with reads outstanding
    emit.setup(script, case)
    emit.doorbells(script, case)
    script.add("reset_reads", 6, 5)
    emit.after_reset(script, case, 0x3F00)

    # second pass runs every job to the end
    emit.setup(script, case)
    emit.doorbells(script, case)
    emit.finish(script, case, out)


def build(variant, seed):
    case = Case("reset:%s" % variant, seed)
    for index, q in enumerate(ntt_primes(12, 4)):
        case.modulus(index, q)
    if variant == "mid_traffic":
        queue = case.queue(0, dr_size_log=2, cr_size_log=2)
        for index, q in enumerate(ntt_primes(12, 4, skip=4)):
            case.modulus(index + 4, q)
        mods = list(range(8))
        ntt_job(queue, case.limbs(12, mods), case.out_limbs(12, mods))
        queue2 = case.queue(6, dr_size_log=2, cr_size_log=2)
        ntt_job(queue2, case.limbs(12, [1, 2]), case.out_limbs(12, [1, 2]))
        ntt_job(queue2, case.limbs(12, [3]), case.out_limbs(12, [3]))
        case.program = reset_program
    else:
        raise ValueError("unknown variant %s" % variant)
    return case
