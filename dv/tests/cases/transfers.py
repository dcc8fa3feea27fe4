# =============================================================================
# transfers.py : LOAD and STORE bursts of packed limbs at every ring degree
# =============================================================================

from vzmodel import Case
from vzmodel import emit
from vzmodel import spec
from vzmodel.arith import ntt_primes

# limbs start 3 KiB into a 4 KiB page, so their trailers and the limbs that
# follow sit at every offset a packed stride of 4N + 1024 bytes gives
PAGE_OFFSET = 3072


def packed(case, log_n, mods, output=False):
    n = 1 << log_n
    stride = 4 * n + spec.BURST_BYTES
    addr = case.alloc(stride * len(mods) + 4096, fill=None) + PAGE_OFFSET
    if output:
        return case.out_limbs(log_n, mods, addr=addr)
    return case.limbs(log_n, mods, addr=addr)


def bursts_program(expected):
    def program(script, case, out):
        emit.setup(script, case)
        emit.doorbells(script, case)
        script.add("cpl")
        script.add("expect_bursts", expected)
        emit.finish(script, case, out)

    return program


def entries_full(case):
    """One STORE of more limbs than the store engine has limb entries. The B of
    its first burst is held, and limbs report in order, so every entry stays
    in use and the first burst of a later limb waits for one to free."""
    count = 36
    for index, q in enumerate(ntt_primes(16, count)):
        case.modulus(index, q)
    queue = case.queue(0, dr_size_log=1, cr_size_log=1)
    mods = list(range(count))
    src = case.limbs(12, mods)
    dst = case.out_limbs(12, mods)
    job = queue.job(log_n=12, region_slots=count, window=Case.window_of(dst),
                    wdog_budget=60000)
    load = job.load(src, slot=0)
    job.store(dst, slot=0, producer=load)
    case.hold_b(dst.addr, 12000)
    case.timeout = 600_000


def build(variant, seed):
    case = Case("transfers:%s" % variant, seed)
    if variant == "entries_full":
        entries_full(case)
        return case
    if variant != "packed_4k":
        raise ValueError("unknown variant %s" % variant)
    for index, q in enumerate(ntt_primes(16, 2)):
        case.modulus(index, q)

    # one queue per ring degree, limb granules at even degrees, burst granules at odd
    expected = 0
    for qid, log_n in enumerate(range(12, 17)):
        queue = case.queue(qid, dr_size_log=1, cr_size_log=1)
        src = packed(case, log_n, [0, 1])
        dst = packed(case, log_n, [0, 1], output=True)
        granule = log_n % 2
        job = queue.job(log_n=log_n, region_slots=2, window=Case.window_of(dst))
        load = job.load(src, slot=0, granule=granule)
        job.store(dst, slot=0, producer=load, granule=granule)
        expected += 2 * 2 * ((1 << log_n) // spec.BURST_WORDS + 1)
    case.timeout = 400_000
    case.program = bursts_program(expected)
    return case
