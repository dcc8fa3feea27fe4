# =============================================================================
# ntt.py : forward and inverse NTT cases at several sizes
# =============================================================================

import numpy as np

from vzmodel import Case
from vzmodel import spec
from vzmodel.arith import Quad, ntt_primes

LARGEST_Q_2_17 = 0xFFF00001


def chain_job(queue, src, dst, log_n, inverse=False, slots=(0, None, None), **kwargs):
    """LOAD, one NTT and STORE of every limb of src, chained limb by limb."""
    count = src.count
    slot_in = slots[0]
    slot_out = slots[1] if slots[1] is not None else slot_in + count
    slot_tmp = slots[2] if slots[2] is not None else slot_out + count
    region = max(slot_in, slot_out, slot_tmp) + count
    job = queue.job(log_n=log_n, region_slots=region, window=Case.window_of(dst), **kwargs)
    load = job.load(src, slot=slot_in)
    transform = job.ntt(count, src.mods[0], slot_in, slot_out, slot_tmp, inverse=inverse,
                        producer=load)
    job.store(dst, slot=slot_out, producer=transform)
    return job


def build(variant, seed):
    case = Case("ntt:%s" % variant, seed)
    queue = case.queue(0, dr_size_log=2, cr_size_log=2)

    if variant == "fwd_4k":
        # four limbs over four moduli
        for index, q in enumerate(ntt_primes(12, 4)):
            case.modulus(index, q, choice=2 * index + 1)
        src = case.limbs(12, [0, 1, 2, 3])
        dst = case.out_limbs(12, [0, 1, 2, 3])
        chain_job(queue, src, dst, 12)

    elif variant == "roundtrip_8k":
        for index, q in enumerate(ntt_primes(13, 3, skip=2)):
            case.modulus(index + 10, q)
        mods = [10, 11, 12]
        src = case.limbs(13, mods)
        spectrum = case.out_limbs(13, mods)
        back = case.out_limbs(13, mods)
        job = queue.job(log_n=13, region_slots=15, window=Case.window_of(spectrum, back))
        load = job.load(src, slot=0)
        forward = job.ntt(3, 10, 0, 3, 6, producer=load)
        job.store(spectrum, slot=3, producer=forward)
        inverse = job.ntt(3, 10, 3, 9, 12, inverse=True, producer=forward)
        job.store(back, slot=9, producer=inverse)
        case.notes.append("second STORE area must equal the input limbs")

    elif variant == "single_mod_4k":
        case.modulus(59, ntt_primes(12, 1, skip=7)[0])
        src = case.limbs(12, [59])
        dst = case.out_limbs(12, [59])
        chain_job(queue, src, dst, 12)

    elif variant == "inplace_13":
        # odd pass count, so the first pass goes through SLOT_TMP2
        for index, q in enumerate(ntt_primes(13, 2, skip=5)):
            case.modulus(index + 20, q)
        mods = [20, 21]
        src = case.limbs(13, mods)
        spectrum = case.out_limbs(13, mods)
        back = case.out_limbs(13, mods)
        job = queue.job(log_n=13, region_slots=6, window=Case.window_of(spectrum, back))
        load = job.load(src, slot=0)
        forward = job.ntt(2, 20, 0, 0, 2, slot_tmp2=4, producer=load)
        stored = job.store(spectrum, slot=0, producer=forward)
        inverse = job.ntt(2, 20, 0, 0, 2, slot_tmp2=4, inverse=True, producer=stored,
                          sync_whole=True)
        job.store(back, slot=0, producer=inverse)

    elif variant == "big_prime":
        # largest 32-bit prime with q = 1 mod 2^17, every input q-1
        q = LARGEST_Q_2_17
        case.modulus(7, q)
        src = case.limbs(16, [7], fill="qm1")
        dst = case.out_limbs(16, [7])
        chain_job(queue, src, dst, 16)
        near = [case.rng.integers(q - (1 << 20), q, 1 << 16, dtype=np.uint64)]
        src2 = case.limbs(16, [7], fill=near)
        dst2 = case.out_limbs(16, [7])
        job = queue.job(log_n=16, region_slots=2, window=Case.window_of(dst2))
        load = job.load(src2, slot=0)
        forward = job.ntt(1, 7, 0, 0, 1, producer=load)
        inverse = job.ntt(1, 7, 0, 0, 1, inverse=True, producer=forward, sync_whole=True)
        job.store(dst2, slot=0, producer=inverse)
        case.timeout = 400_000

    elif variant == "region_unaligned":
        # a 3-page region ahead of a 2^14 job leaves the latter off an N boundary
        for index, q in enumerate(ntt_primes(14, 3)):
            case.modulus(index, q)
        small = case.limbs(12, [0])
        small_out = case.out_limbs(12, [0])
        chain_job(queue, small, small_out, 12)
        queue1 = case.queue(1, dr_size_log=2, cr_size_log=2)
        big = case.limbs(14, [1])
        big_out = case.out_limbs(14, [1])
        chain_job(queue1, big, big_out, 14)
        queue2 = case.queue(2, dr_size_log=2, cr_size_log=2)
        mid = case.limbs(13, [2])
        mid_out = case.out_limbs(13, [2])
        chain_job(queue2, mid, mid_out, 13, inverse=True)

    elif variant == "scrub":
        # forced scrub reads every four cycles while jobs use the scratchpad
        case.registers = [(spec.REG_SCRUB_INTERVAL, 4), (spec.REG_CTRL, 1)]
        for index, q in enumerate(ntt_primes(13, 3)):
            case.modulus(index, q)
        for number in range(3):
            src = case.limbs(13, [0, 1, 2])
            dst = case.out_limbs(13, [0, 1, 2])
            chain_job(queue, src, dst, 13, inverse=bool(number % 2))

    elif variant == "quad_modes":
        # reverse-carry memory order, modulo region order, burst granules
        for index, q in enumerate(ntt_primes(12, 4)):
            case.modulus(index, q)
        # step limb i reads memory slot rev2(i), so slot p holds modulus rev2(p)
        src = case.limbs(12, [0, 2, 1, 3], stride=32 * 1024)
        dst = case.out_limbs(12, [0, 1, 2, 3])
        job = queue.job(log_n=12, region_slots=12, window=Case.window_of(dst))
        mem = Quad(base=src.addr, index=0, incr=64, mode=spec.MODE_REVERSE, rc_bits=7,
                   mod_len=0xFFFFFFFF)
        reg = Quad(base=0, index=32, incr=16, mode=spec.MODE_MODULO, mod_len=64)
        load = job.load(src, mem=mem, reg=reg, first_mod=0, count=4)
        # region slots 0..3 now hold moduli 2, 3, 0, 1
        job.ntt(2, 2, 0, 4, 8, producer=load, sync_whole=True)
        job.ntt(2, 0, 2, 6, 10, producer=load, sync_whole=True)
        out_reg = Quad(base=64, index=32, incr=1, mode=spec.MODE_MODULO, mod_len=64)
        job.store(dst, reg=out_reg, granule=1, barrier=True)

    else:
        raise ValueError("unknown variant %s" % variant)
    return case
