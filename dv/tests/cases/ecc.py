# =============================================================================
# ecc.py : scratchpad and seed-table errors injected into the RAMs
# =============================================================================

from vzmodel import Case
from vzmodel import emit
from vzmodel import spec
from vzmodel.arith import ntt_primes

# region word flipped and the bits used, data bits only
FLIP_WORD = 1234
ONE_BIT = 1 << 9
TWO_BITS = (1 << 9) | (1 << 22)

# seed word 19 is P(3, 0), used by every forward NTT from stage 2 on
SEED_MOD = 5
SEED_WORD = 19

# modulus whose table entry goes bad
BAD_MOD = 3

# scrubbed word in the last page, which no job of these cases reaches, and a
# forced scrub read every 16 cycles
SCRUB_PAGE = 63
SCRUB_WORD = 1234
SCRUB_INTERVAL = 16


def ntt_job(queue, src, dst, log_n=12):
    count = src.count
    job = queue.job(log_n=log_n, region_slots=3 * count, window=Case.window_of(dst))
    load = job.load(src, slot=0)
    transform = job.ntt(count, src.mods[0], 0, count, 2 * count, producer=load)
    job.store(dst, slot=count, producer=transform)
    return job


def spad_program(src, mask):
    """The job is alone, so its region starts at page 0. The word is flipped once
    limb 0 is in the scratchpad, while the STORE still waits for the LOAD."""

    def program(script, case, out):
        emit.setup(script, case)
        emit.doorbells(script, case)
        beat = src.limb_addr(0) + 4 * FLIP_WORD
        script.add("wait_r", beat - beat % spec.BEAT_BYTES)
        script.add("wait_r", src.limb_addr(0) + 4 * src.n)
        script.add("idle", 50)
        script.add("spad_flip", 0, FLIP_WORD, mask)
        emit.finish(script, case, out)

    return program


def seed_program(retried_burst):
    """The seed word goes bad before any job runs; queue 1 starts once the job
    of queue 0 has taken its write error and retries, and its second job is
    rung after the first retired."""

    def program(script, case, out):
        emit.setup(script, case)
        script.add("seed_flip", SEED_MOD * spec.SEED_WORDS + SEED_WORD, TWO_BITS)
        script.add("doorbell", 0, 1, 0)
        script.add("wait_bdone", retried_burst, 1)
        script.add("doorbell", 1, 1, 1)
        script.poll(spec.queue_reg(1, spec.Q_CR_TAIL), 1, 0xFFFF)
        script.rd(spec.mod_reg(SEED_MOD, spec.MOD_CFG), 0, spec.MOD_CFG_VALID)
        script.add("doorbell", 1, 2, 1)
        emit.finish(script, case, out)

    return program


def mod_program(script, case, out):
    """The q word of the entry goes bad before the first job runs and is
    written again by software once that job has retired, before the second
    job is rung."""
    emit.setup(script, case)
    script.add("mod_flip", BAD_MOD, TWO_BITS)
    script.add("doorbell", 0, 1, 0)
    script.poll(spec.queue_reg(0, spec.Q_CR_TAIL), 1, 0xFFFF)
    script.wr(spec.mod_reg(BAD_MOD, spec.MOD_Q), case.moduli[BAD_MOD].q)
    script.add("doorbell", 0, 2, 1)
    emit.finish(script, case, out)


def scrub_program(script, case, out):
    """Scrubbing runs from before the job until the first fault record is
    seen. A whole scrub pass takes at least one cycle per row, far longer than
    the poll, so the word is reported exactly once."""
    emit.setup(script, case)
    script.add("spad_flip", SCRUB_PAGE, SCRUB_WORD, TWO_BITS)
    script.wr(spec.REG_SCRUB_INTERVAL, SCRUB_INTERVAL)
    script.wr(spec.REG_CTRL, 1)
    emit.doorbells(script, case)
    script.add("pollge", spec.REG_FAULT_COUNT, 1, 0x3F)
    script.wr(spec.REG_CTRL, 0)
    emit.finish(script, case, out)


def then_clear(program, counter):
    """After the case, a write of zero clears the counter."""

    def cleared(script, case, out):
        program(script, case, out)
        script.wr(counter, 0)
        script.rd(counter, 0)

    return cleared


def build(variant, seed):
    if variant.startswith("detail_"):
        # a case above whose fault records compare every field
        case = build(variant[len("detail_"):], seed)
        case.name = "ecc:%s" % variant
        case.check_detail = True
        return case

    case = Case("ecc:%s" % variant, seed)
    for index, q in enumerate(ntt_primes(12, 8)):
        case.modulus(index, q)
    queue = case.queue(0, dr_size_log=2, cr_size_log=2)

    if variant in ("spad_single", "spad_double", "corr_clear", "uncorr_clear"):
        # eight limbs loaded whole before the STORE reads them
        mods = list(range(8))
        src = case.limbs(12, mods)
        dst = case.out_limbs(12, mods)
        job = queue.job(log_n=12, region_slots=8, window=Case.window_of(dst))
        load = job.load(src, slot=0)
        job.store(dst, slot=0, producer=load, sync_whole=True)
        bits = 1 if variant in ("spad_single", "corr_clear") else 2
        job.spad_flip(load, FLIP_WORD, bits)
        case.program = spad_program(src, ONE_BIT if bits == 1 else TWO_BITS)
        if variant == "corr_clear":
            case.program = then_clear(case.program, spec.REG_ECC_CORR)
        elif variant == "uncorr_clear":
            case.program = then_clear(case.program, spec.REG_ECC_UNCORR)

    elif variant == "seed_double":
        # a job of queue 0 retries after a write error while queue 1 reads a
        # seed word with a double error
        dst = case.out_limbs(12, [0, 1])
        ntt_job(queue, case.limbs(12, [0, 1]), dst)
        case.write_error(dst.addr, spec.RESP_SLVERR, 1)
        other = case.queue(1, dr_size_log=2, cr_size_log=2)
        ntt_job(other, case.limbs(12, [SEED_MOD]), case.out_limbs(12, [SEED_MOD]))
        ntt_job(other, case.limbs(12, [SEED_MOD]), case.out_limbs(12, [SEED_MOD]))
        case.seed_faults = {SEED_MOD}
        case.program = seed_program(dst.addr)

    elif variant == "mod_double":
        # a double error in a modulus-table entry fails every attempt of the job
        # that uses it, and the next job runs once software wrote the entry again
        bad = ntt_job(queue, case.limbs(12, [BAD_MOD]), case.out_limbs(12, [BAD_MOD]))
        bad.bad_moduli = {BAD_MOD}
        ntt_job(queue, case.limbs(12, [BAD_MOD]), case.out_limbs(12, [BAD_MOD]))
        case.program = mod_program

    elif variant == "scrub_double":
        # a double error that only the scrubber reads, beside a job
        ntt_job(queue, case.limbs(12, [0, 1]), case.out_limbs(12, [0, 1]))
        case.scrub_faults = [(SCRUB_PAGE, SCRUB_WORD)]
        case.program = scrub_program

    else:
        raise ValueError("unknown variant %s" % variant)
    return case
