# =============================================================================
# validation.py : one rejected descriptor per validation rule
# =============================================================================

from vzmodel import Case
from vzmodel import spec
from vzmodel.arith import ntt_primes


def base_job(queue, case, src, dst, log_n=12, **kwargs):
    """LOAD, forward NTT and STORE of one limb; the variants break one field."""
    job = queue.job(log_n=log_n, region_slots=3, window=Case.window_of(dst), **kwargs)
    load = job.load(src, slot=0)
    forward = job.ntt(1, src.mods[0], 0, 1, 2, producer=load)
    job.store(dst, slot=1, producer=forward)
    return job


def break_rule(rule, job, case, src, dst):
    if rule == "01":
        job.log_n = 11
    elif rule == "02":
        job.pokes[1] = job.log_n
    elif rule == "03":
        # 65 slots of 4,096 words overflow the 1 MiB simulation scratchpad
        job.region_slots = 65
    elif rule == "03b":
        job.region_slots = 0
    elif rule == "04":
        job.pokes[9] = 0x100
    elif rule == "05":
        job.window = (job.window[0] + 64, job.window[1])
    elif rule == "05b":
        job.window = ((1 << 48) - 4096, 8)
    elif rule == "06":
        # 0x26 follows the vector opcodes and names no operation
        job.steps[1][0] = (job.steps[1][0] & ~0xFF) | 0x26
    elif rule == "06b":
        # opcode 0 is not in the opcode table
        job.steps[2][0] &= ~0xFF
    elif rule == "06c":
        # 0x31 follows the automorphism opcode and names no operation
        job.steps[1][0] = (job.steps[1][0] & ~0xFF) | 0x31
    elif rule == "06d":
        # 0x43 follows the basis conversion opcodes
        job.steps[1][0] = (job.steps[1][0] & ~0xFF) | 0x43
    elif rule == "07":
        job.steps[1][1] = (job.steps[1][1] & ~0x7F) | 65
    elif rule == "08":
        # modulus 5 is never written, so its VALID bit stays clear
        job.steps[1][1] = (job.steps[1][1] & ~0x3F00) | (5 << 8)
    elif rule == "08b":
        # modulus 6 supports log N 12 only
        job.steps[1][1] = (job.steps[1][1] & ~0x3F00) | (6 << 8)
    elif rule == "09":
        job.steps[2][0] = (job.steps[2][0] & ~0xF00) | (2 << 8) | (1 << 12)
    elif rule == "10":
        job.steps[1][2] = 0 | (1 << 8) | (3 << 16)
    elif rule == "11":
        job.steps[1][2] = 0 | (1 << 8) | (0 << 16)
    elif rule == "11b":
        # in place at log N 13 has seven passes; SLOT_TMP2 on top of SLOT_TMP
        job.steps[1][2] = 0 | (0 << 8) | (1 << 16) | (1 << 24)
    elif rule == "12":
        job.steps[0][2] |= 3 << 1
    elif rule == "12b":
        # modulo region quad whose index is not below its modulo length
        job.steps[0][2] |= spec.MODE_MODULO << 3
        job.steps[0][9] = 16
        job.steps[0][11] = 16
    elif rule == "12c":
        job.steps[2][2] |= spec.MODE_REVERSE << 1
    elif rule == "13":
        job.steps[0][3] += 64
    elif rule == "13b":
        job.steps[1][7] = 1
    elif rule == "14":
        job.steps[0][12] = dst.addr & 0xFFFFFFFF
        job.steps[0][13] = dst.addr >> 32
    elif rule == "order":
        # rule 12 in step 0 and rule 7 in step 1: the lower rule number wins
        job.steps[0][2] |= 3 << 1
        job.steps[1][1] = (job.steps[1][1] & ~0x7F) | 65
    else:
        raise ValueError("unknown rule %s" % rule)


def build(variant, seed):
    rule = variant.split("_", 1)[1]
    case = Case("validation:%s" % variant, seed)
    for index, q in enumerate(ntt_primes(13, 2)):
        case.modulus(index, q)
    short = next(q for q in ntt_primes(12, 40) if (q - 1) % (1 << 14))
    case.modulus(6, short)
    log_n = 13 if rule == "11b" or rule == "08b" else 12
    queue = case.queue(0, dr_size_log=2, cr_size_log=2)

    # the rejected job, then a good job, then one that depends on both
    srcs = [case.limbs(log_n, [0]) for _ in range(3)]
    dsts = [case.out_limbs(log_n, [0]) for _ in range(3)]
    bad = base_job(queue, case, srcs[0], dsts[0], log_n=log_n)
    break_rule(rule, bad, case, srcs[0], dsts[0])
    base_job(queue, case, srcs[1], dsts[1], log_n=log_n)
    base_job(queue, case, srcs[2], dsts[2], log_n=log_n, wait_prev=True)
    return case
